// PIO voter

module qtm_pio_voter
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the enable, the policy and two timers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input cfg_parity_t cfg_parity_i,
    input logic halt_i,
    input logic halt_b_i,
    input logic join_hold_i,
    input logic join_hold_b_i,
    output logic decided_o,
    output pio_op_t decided_op_o,
    output logic decided_b_o,
    output logic decided_parity_o,
    output logic phase_o,
    output logic phase_n_o,
    qtm_pio_op_if.dst slice0_op,
    qtm_pio_op_if.dst slice1_op,
    qtm_pio_op_if.dst slice2_op,
    qtm_tx_req_if.src tx_req,
    output logic tx_valid_b_o,
    output logic tx_parity_o,
    qtm_local_if.mgr local_reg,
    output logic local_valid_b_o,
    output logic local_parity_o,
    output logic [NumSlices-1:0] local_slice_parity_o,
    qtm_inb_op_if.src rdval_op,
    output logic rdval_valid_b_o,
    output logic rdval_parity_o,
    qtm_rdrsp_if.dst fabric_rsp,
    qtm_rdrsp_if.dst fail0,
    qtm_rdrsp_if.dst fail1,
    qtm_rdrsp_if.dst fail2,
    input logic tx_ready_b_i,
    input logic tx_done_parity_i,
    input logic local_ready_b_i,
    input logic rdval_ready_b_i,
    qtm_member_if.view member,
    qtm_voteout_if.src voteout,
    qtm_voteout_if.src voteout_b,
    qtm_evt_if.src evt,
    output evt_t evt_b_o,
    output logic [NumSlices-1:0] op_ready_b_o,
    qtm_check_if.src check
);

  localparam int unsigned OpWidth = $bits(pio_op_t);
  localparam int unsigned CompareBits = 6 * NumSlices;
  localparam int unsigned ReasonWidth = $bits(vo_reason_e);
  localparam int unsigned EventWidth = $bits(evt_t);
  localparam int unsigned ExecEventWidth = $bits(evt_code_e) + 24;
  localparam int unsigned HeldEventWidth = $bits(held_evt_t);
  localparam int unsigned OutputPairs = 3 * NumSlices + NumSlices * ReasonWidth + EventWidth +
      HeldEventWidth + 3;
  localparam int unsigned ExecControlWidth = $bits(exec_control_t);
  localparam int unsigned TxReqWidth = $bits(tx_req_t);
  localparam int unsigned LocalWidth = 1 + PioLocalWidth + (NumSlices + 1) * PioDataWidth +
      PioStrbWidth;
  localparam int unsigned InbOpWidth = $bits(inb_op_t);
  localparam int unsigned ExecPairs = ExecControlWidth + TxReqWidth + LocalWidth + InbOpWidth +
      ExecEventWidth + 6;
  localparam int unsigned StagePairs = 4 * NumSlices + 2 * TimerWidth;
  localparam int unsigned DecidedPairs = 3;
  localparam int unsigned CfgChecks = $bits(cfg_parity_t);
  localparam int unsigned ExecReadies = 3;
  localparam int unsigned InputPairs = 3 * NumSlices + 2 + CfgChecks + ExecReadies;
  localparam int unsigned StatePairs = StateWidth + DriveWidth + 2 * NumSlices + 2 + OutputPairs +
      ExecPairs + StagePairs + DecidedPairs + InputPairs;
  localparam int unsigned StateTreePairs = StatePairs + 1 + (StatePairs % 2);
  localparam int unsigned ReadTagWidth = OpNumWidth + 1;
  localparam logic [1:0] RailGood = 2'b01;

  // Each tree takes an odd number of pairs that follow the phase, adding one
  // or two pairs from the phase registers, so that its output changes with
  // the phase while its data is steady
  localparam int unsigned PhasePairs = 2;

  // The state and request trees follow a slow phase, which toggles every
  // 2^SlowPhaseWidth cycles, to keep their thousands of pairs from switching
  // in every cycle
  localparam int unsigned SlowPhaseWidth = 6;
  localparam int unsigned StoredChecks = 3 * NumSlices + 1;
  localparam int unsigned CompareTreeData = CompareBits + StoredChecks;
  localparam int unsigned CompareTreePairs = CompareTreeData + 1 + (CompareTreeData % 2);
  localparam int unsigned DecisionTreePairs = DecisionWidth + 1 + (DecisionWidth % 2);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [ReadTagWidth-1:0] tag_t;

  // Slice ports
  logic [NumSlices-1:0] port_valid;
  logic [NumSlices-1:0] port_valid_b;
  logic [NumSlices-1:0] port_ready;
  logic [NumSlices-1:0] port_ready_b;
  logic [NumSlices-1:0][OpWidth:0] port_data;

  // Input stage, one per slice
  logic [NumSlices-1:0] stage_in_valid;
  logic [NumSlices-1:0] stage_in_ready;
  logic [NumSlices-1:0] stage_valid;
  logic [NumSlices-1:0] stage_ready;
  logic [NumSlices-1:0][OpWidth+1:0] stage_data;
  pio_op_t [NumSlices-1:0] stage_op;
  logic [NumSlices-1:0] stage_parity;
  logic [NumSlices-1:0] stage_toggle;
  logic [NumSlices-1:0] stage_toggle_q;

  // Second input stage, holding only the toggle and the parity of each op
  logic [NumSlices-1:0] stage_in_valid_b;
  logic [NumSlices-1:0] stage_in_ready_b;
  logic [NumSlices-1:0] stage_valid_b;
  logic [NumSlices-1:0] stage_ready_b;
  logic [NumSlices-1:0][1:0] stage_check_b;
  logic [StagePairs-1:0][1:0] stage_pairs;

  // Leader FIFO, each entry tagged with its op number
  pio_op_t entry_op_q[VoterDepth];
  logic [VoterDepth-1:0] entry_parity_q;
  op_num_t entry_num_q[VoterDepth];
  time_t entry_deadline_q[VoterDepth];
  logic [VoterDepth-1:0] entry_deadline_parity_q;
  logic [VoterDepth-1:0] entry_phase_q;
  index_t [NumSlices-1:0] entry_index;

  // Dissent copy
  pio_op_t dissent_op_q;
  logic dissent_parity_q;
  op_num_t dissent_tag_q;
  logic dissent_phase_q;

  // Rendezvous data with its parity
  logic [NumSlices-1:0][PioDataWidth-1:0] rdv_data_q;
  logic [NumSlices-1:0] rdv_parity_q;

  // Both copies of the control core
  vote_state_t state_a;
  vote_state_t state_b;
  vote_state_t state_d_a;
  logic [NumSlices-1:0] live;
  logic [NumSlices-1:0] live_b;
  logic accept;
  logic accept_b;
  op_num_t held;
  op_num_t [NumSlices-1:0] distance;
  logic [NumSlices-1:0] compare_valid;
  logic [NumSlices-1:0] compare_valid_b;
  logic [NumSlices-1:0] dissent_here;
  logic [NumSlices-1:0] dissent_here_b;
  logic [NumSlices-1:0] lead;
  logic [NumSlices-1:0] lead_b;
  logic [NumSlices-1:0] follow_stage;
  logic [NumSlices-1:0] follow_stage_b;
  logic [NumSlices-1:0] capture_a;
  logic [NumSlices-1:0] capture_b;
  logic [NumSlices-1:0] record;
  logic [NumSlices-1:0] record_b;
  logic [NumSlices-1:0] agree_early;
  logic [NumSlices-1:0] join_early;
  logic [NumSlices-1:0] other_early;
  logic [NumSlices-1:0] allocate_early;
  logic [NumSlices-1:0] agree_check;
  logic [NumSlices-1:0] join_check;
  logic [NumSlices-1:0] other_check;
  logic [NumSlices-1:0] allocate_check;
  decision_t decision_a;
  decision_t decision_b;

  // First copy's state under the names the checker uses
  op_num_t head_q;
  op_num_t [NumSlices-1:0] done_q;
  logic [NumSlices-1:0] live_prev_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  op_num_t tail_q;
  logic [NumSlices-1:0] bad_q;
  logic [NumSlices-1:0] expired_q;
  logic live_changed_q;
  logic go;
  logic flush;
  /* verilator lint_on UNUSEDSIGNAL */
  logic control_parity_q;

  // Timers, one copy for each core
  time_t now_q;
  time_t deadline_base_q;
  time_t now_b_q;
  time_t deadline_base_b_q;
  logic [2*TimerWidth-1:0] timers_a;
  logic [2*TimerWidth-1:0] timers_b;
  logic [NumSlices-1:0] passed;
  logic [NumSlices-1:0] passed_b;

  // Comparison
  pio_op_t [NumSlices-1:0] reference_op;
  logic [NumSlices-1:0] reference_parity;
  tag_t [NumSlices-1:0] reference_tag;
  pio_op_t leader_op;
  logic leader_parity;
  op_num_t leader_num;
  logic [NumSlices-1:0] agree_entry_a;
  logic [NumSlices-1:0] agree_dissent_a;
  logic [NumSlices-1:0] agree_entry_b;
  logic [NumSlices-1:0] agree_dissent_b;
  logic [CompareBits-1:0][1:0] compare_pairs_d;
  logic [CompareBits-1:0][1:0] compare_pairs_q;
  logic [1:0] compare_z;

  // Stored parity checks, each against the phase of its write
  logic [NumSlices-1:0] reference_phase;
  logic head_phase;
  logic head_plain_parity;
  logic [StoredChecks-1:0][1:0] stored_pairs_d;
  logic [StoredChecks-1:0][1:0] stored_pairs_q;

  // Op numbers of the second core, folded into the FIFO parity checks
  logic [NumSlices-1:0] done_fold_b;
  logic head_fold_b;
  logic dissent_fold_b;

  // Checks
  decision_t decision_a_q;
  decision_t decision_b_q;
  logic [DecisionWidth-1:0][1:0] decision_pairs;
  logic [1:0] decision_z;
  logic [StatePairs-1:0][1:0] state_pairs;
  logic [1:0] state_z;
  logic [VoterRails-1:0][1:0] check_rails;

  // Execution
  typedef struct packed {
    logic parity;
    pio_op_t op;
    logic [NumSlices-1:0] slice_parity;
    logic [NumSlices-1:0][PioDataWidth-1:0] slice_data;
  } exec_entry_t;

  exec_entry_t exec_in;
  exec_entry_t exec_out;
  logic exec_in_ready;
  logic vote_ready;
  logic op_valid_q;
  logic decided_toggle_q;
  logic exec_out_toggle;
  logic exec_in_ready_b;
  logic vote_ready_b;
  logic op_valid_b;
  logic exec_toggle_b;
  logic [DecidedPairs-1:0][1:0] decided_pairs;
  logic op_ready;
  logic exec_evt_valid;
  logic [23:0] exec_evt_info;
  logic exec_evt_ack;
  logic exec_fatal;
  logic exec_parity_error;
  logic head_rendezvous;
  logic [NumSlices-1:0] rdv_select_a;
  logic [NumSlices-1:0] rdv_select_b;
  logic [1:0] request_z;
  index_t head_index;
  pio_op_t head_op;

  // Second copy of the execution stage, which drives only the checks
  qtm_tx_req_if tx_req_b ();
  qtm_local_if local_b ();
  qtm_inb_op_if rdval_b ();
  exec_control_t exec_control_a;
  exec_control_t exec_control_b;
  logic exec_ready_b;
  logic exec_evt_valid_b;
  evt_code_e exec_evt_code_b;
  logic [23:0] exec_evt_info_b;
  logic exec_evt_ack_b;
  logic exec_fatal_b;
  logic exec_parity_error_b;
  logic [1:0] request_z_b;
  logic [LocalWidth-1:0] local_fields_a;
  logic [LocalWidth-1:0] local_fields_b;
  logic [ExecEventWidth-1:0] exec_evt_fields_a;
  logic [ExecEventWidth-1:0] exec_evt_fields_b;
  logic [ExecPairs-1:0][1:0] exec_pairs;
  logic head_parity;
  tag_t head_tag;

  // Outputs, with the second copies they are checked against
  logic [NumSlices-1:0] voteout_q;
  vo_reason_e [NumSlices-1:0] reason_q;
  logic voteout_halt_q;
  evt_t evt_q;
  evt_t evt_d;
  held_evt_t evt_held_q;
  logic [NumSlices-1:0] voteout_b_q;
  vo_reason_e [NumSlices-1:0] reason_b_q;
  logic voteout_halt_b_q;
  evt_t evt_b_q;
  evt_t evt_b_d;
  held_evt_t evt_held_b_q;
  logic [NumSlices*ReasonWidth-1:0] reason_bits;
  logic [NumSlices*ReasonWidth-1:0] reason_bits_b;
  logic [OutputPairs-1:0][1:0] output_pairs;
  logic fatal_d;
  logic fatal_q;
  logic fatal_clear_q;
  logic phase_q;
  logic phase_n_q;
  logic [PhasePairs-1:0][1:0] phase_pairs;
  logic [SlowPhaseWidth-1:0] slow_count_q;
  logic [SlowPhaseWidth-1:0] slow_count_n_q;
  logic slow_phase_q;
  logic slow_phase_n_q;
  logic [PhasePairs-1:0][1:0] slow_phase_pairs;
  logic [CompareTreePairs-1:0][1:0] compare_rails;
  logic [DecisionTreePairs-1:0][1:0] decision_rails;
  logic [StateTreePairs-1:0][1:0] state_rails;

  // Checked inputs
  cfg_parity_t cfg_error_a;
  cfg_parity_t cfg_error_b;
  cfg_parity_t cfg_error_a_q;
  cfg_parity_t cfg_error_b_q;
  logic [InputPairs-1:0][1:0] input_pairs;

  // Gather the slice ports
  assign port_valid[0] = slice0_op.valid;
  assign port_valid[1] = slice1_op.valid;
  assign port_valid[2] = slice2_op.valid;
  assign port_valid_b[0] = slice0_op.valid_b;
  assign port_valid_b[1] = slice1_op.valid_b;
  assign port_valid_b[2] = slice2_op.valid_b;
  assign port_data[0] = {slice0_op.parity, slice0_op.op};
  assign port_data[1] = {slice1_op.parity, slice1_op.op};
  assign port_data[2] = {slice2_op.parity, slice2_op.op};
  assign slice0_op.ready = port_ready[0];
  assign slice1_op.ready = port_ready[1];
  assign slice2_op.ready = port_ready[2];

  // Take ops of live slices while running and drop the others
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign stage_in_valid[s] = port_valid[s] && accept;
    assign port_ready[s] = rst_ni && (live[s] ? (accept && stage_in_ready[s]) : 1'b1);
    assign port_ready_b[s] = rst_ni && (live_b[s] ? (accept_b && stage_in_ready_b[s]) : 1'b1);

    // Toggle a bit with every op taken, so that a stage that shows the wrong
    // entry differs from the second stage
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        stage_toggle_q[s] <= 1'b0;
      end else if (stage_in_valid[s] && stage_in_ready[s]) begin
        stage_toggle_q[s] <= !stage_toggle_q[s];
      end
    end

    qtm_reg_slice #(
        .Width(OpWidth + 2)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (stage_in_valid[s]),
        .in_ready_o (stage_in_ready[s]),
        .in_data_i  ({stage_toggle_q[s], port_data[s]}),
        .out_valid_o(stage_valid[s]),
        .out_ready_i(stage_ready[s]),
        .out_data_o (stage_data[s])
    );

    assign stage_op[s] = pio_op_t'(stage_data[s][OpWidth-1:0]);
    assign stage_parity[s] = stage_data[s][OpWidth];
    assign stage_toggle[s] = stage_data[s][OpWidth+1];
    assign stage_ready[s] = !live_prev_q[s] || record[s];

    // Run the stage's control again for the second core
    assign stage_in_valid_b[s] = port_valid_b[s] && accept_b;
    assign stage_ready_b[s] = !state_b.live_prev[s] || record_b[s];

    qtm_reg_slice #(
        .Width(2)
    ) u_stage_b (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (stage_in_valid_b[s]),
        .in_ready_o (stage_in_ready_b[s]),
        .in_data_i  ({stage_toggle_q[s], port_data[s][OpWidth]}),
        .out_valid_o(stage_valid_b[s]),
        .out_ready_i(stage_ready_b[s]),
        .out_data_o (stage_check_b[s])
    );
    assign entry_index[s] = index_t'(done_q[s]);
    assign reference_op[s] = follow_stage[s] ? leader_op : entry_op_q[index_t'(done_q[s])];
    assign reference_parity[s] = follow_stage[s] ? leader_parity :
        entry_parity_q[index_t'(done_q[s])];
    assign reference_tag[s] = follow_stage[s] ? {1'b1, leader_num} :
        {1'b0, entry_num_q[index_t'(done_q[s])]};
    assign reference_phase[s] = !follow_stage[s] && entry_phase_q[index_t'(done_q[s])];
  end

  // Run the control core twice. The first copy drives the storage and the
  // execution, the second only feeds the checks.
  qtm_pio_vote_core u_core_a (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.enable && !halt_i),
      .allow_simplex_i (cfg_i.allow_simplex),
      .member_live_i   (member.live),
      .probation_i     (member.probation),
      .exec_ready_i    (vote_ready),
      .stage_valid_i   (stage_valid),
      .stage_op_i      (stage_op),
      .agree_entry_i   (agree_entry_a),
      .agree_dissent_i (agree_dissent_a),
      .passed_i        (passed),
      .state_o         (state_a),
      .state_d_o       (state_d_a),
      .live_o          (live),
      .accept_o        (accept),
      .go_o            (go),
      .flush_o         (flush),
      .held_o          (held),
      .distance_o      (distance),
      .compare_valid_o (compare_valid),
      .dissent_here_o  (dissent_here),
      .lead_o          (lead),
      .follow_stage_o  (follow_stage),
      .capture_o       (capture_a),
      .record_o        (record),
      .agree_early_o   (agree_early),
      .join_early_o    (join_early),
      .other_early_o   (other_early),
      .allocate_early_o(allocate_early),
      .decision_o      (decision_a)
  );

  qtm_pio_vote_core u_core_b (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.enable && !halt_b_i),
      .allow_simplex_i (cfg_i.allow_simplex),
      .member_live_i   (~member.live_n),
      .probation_i     (~member.probation_n),
      .exec_ready_i    (vote_ready_b),
      .stage_valid_i   (stage_valid_b),
      .stage_op_i      (stage_op),
      .agree_entry_i   (agree_entry_b),
      .agree_dissent_i (agree_dissent_b),
      .passed_i        (passed_b),
      .state_o         (state_b),
      // The next state, go, flush and distances are checked through the state
      /* verilator lint_off PINCONNECTEMPTY */
      .state_d_o       (),
      .live_o          (live_b),
      .accept_o        (accept_b),
      .go_o            (),
      .flush_o         (),
      .held_o          (),
      .distance_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .compare_valid_o (compare_valid_b),
      .dissent_here_o  (dissent_here_b),
      .lead_o          (lead_b),
      .follow_stage_o  (follow_stage_b),
      .capture_o       (capture_b),
      .record_o        (record_b),
      .agree_early_o   (agree_check),
      .join_early_o    (join_check),
      .other_early_o   (other_check),
      .allocate_early_o(allocate_check),
      .decision_o      (decision_b)
  );

  assign head_q         = state_a.head;
  assign tail_q         = state_a.tail;
  assign done_q         = state_a.done;
  assign bad_q          = state_a.bad;
  assign expired_q      = state_a.expired;
  assign live_prev_q    = state_a.live_prev;
  assign live_changed_q = state_a.live_changed;

  // Compare every waiting copy twice
  qtm_pio_vote_compare u_compare_a (
      .copy_i         (stage_op),
      .entry_i        (reference_op),
      .dissent_i      (dissent_op_q),
      .agree_entry_o  (agree_entry_a),
      .agree_dissent_o(agree_dissent_a)
  );

  qtm_pio_vote_compare u_compare_b (
      .copy_i         (stage_op),
      .entry_i        (reference_op),
      .dissent_i      (dissent_op_q),
      .agree_entry_o  (agree_entry_b),
      .agree_dissent_o(agree_dissent_b)
  );

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      compare_pairs_d[s] = compare_valid[s] ? {agree_entry_a[s], !agree_entry_b[s]} : RailGood;
      compare_pairs_d[NumSlices+s] = (compare_valid[s] && dissent_here[s]) ?
          {agree_dissent_a[s], !agree_dissent_b[s]} : RailGood;
      compare_pairs_d[2*NumSlices+s] = {agree_early[s], !agree_check[s]};
      compare_pairs_d[3*NumSlices+s] = {join_early[s], !join_check[s]};
      compare_pairs_d[4*NumSlices+s] = {other_early[s], !other_check[s]};
      compare_pairs_d[5*NumSlices+s] = {allocate_early[s], !allocate_check[s]};
    end
  end

  // Select the new leader's copy
  always_comb begin
    leader_op     = '0;
    leader_parity = 1'b0;
    leader_num    = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (lead[s]) begin
        leader_op     = stage_op[s];
        leader_parity = stage_parity[s];
        leader_num    = done_q[s];
      end
    end
  end

  // Write the leader's copy, its parity folded with the op number. A write
  // to the wrong entry, a lost write or a read of the wrong entry then fails
  // the parity check, because the op numbers differ in one bit. Both parities
  // are folded with the phase as well, which is kept beside them, so that the
  // check's output follows the phase of the write instead of resting at zero.
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      // Write even when held back, because the entry lies beyond the tail
      if (lead[s]) begin
        entry_op_q[entry_index[s]]              <= stage_op[s];
        entry_parity_q[entry_index[s]]          <= stage_parity[s] ^ (^done_q[s]) ^ phase_q;
        entry_num_q[index_t'(done_q[s])]        <= done_q[s];
        entry_deadline_q[entry_index[s]]        <= deadline_base_q;
        entry_deadline_parity_q[entry_index[s]] <= (^deadline_base_q) ^ (^done_q[s]) ^ phase_q;
        entry_phase_q[entry_index[s]]           <= phase_q;
      end
    end
  end

  // Keep the first disagreeing copy
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (allocate_early[s]) begin
        dissent_op_q     <= stage_op[s];
        dissent_parity_q <= stage_parity[s] ^ (^done_q[s]) ^ phase_q;
        dissent_tag_q    <= done_q[s];
        dissent_phase_q  <= phase_q;
      end
    end
  end

  // Keep each slice's rendezvous data
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (capture_a[s]) begin
        rdv_data_q[s]   <= stage_op[s].data;
        rdv_parity_q[s] <= ^stage_op[s].data;
      end
    end
  end

  // Time the absent slices against the leader's deadline
  qtm_pio_vote_deadline u_deadline_a (
      .now_i     (now_q),
      .deadline_i(entry_deadline_q),
      .done_i    (done_q),
      .passed_o  (passed)
  );

  // The second core reads the deadlines through its own comparison
  qtm_pio_vote_deadline u_deadline_b (
      .now_i     (now_b_q),
      .deadline_i(entry_deadline_q),
      .done_i    (state_b.done),
      .passed_o  (passed_b)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q           <= '0;
      deadline_base_q <= '0;
    end else begin
      now_q           <= now_q + time_t'(1);
      deadline_base_q <= now_q + time_t'(1) + cfg_i.skew_limit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_b_q           <= '0;
      deadline_base_b_q <= '0;
    end else begin
      now_b_q           <= now_b_q + time_t'(1);
      deadline_base_b_q <= now_b_q + time_t'(1) + cfg_i.skew_limit;
    end
  end

  // Pair both input stages and both timers
  assign timers_a = {now_q, deadline_base_q};
  assign timers_b = {now_b_q, deadline_base_b_q};

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      stage_pairs[s] = {stage_valid[s], !stage_valid_b[s]};
      stage_pairs[NumSlices+s] = {stage_in_ready[s], !stage_in_ready_b[s]};
      stage_pairs[2*NumSlices+s] = stage_valid[s] ?
          {stage_toggle[s], !stage_check_b[s][1]} : RailGood;
      stage_pairs[3*NumSlices+s] = stage_valid[s] ?
          {stage_parity[s], !stage_check_b[s][0]} : RailGood;
    end
    for (int unsigned i = 0; i < 2 * TimerWidth; i++) begin
      stage_pairs[4*NumSlices+i] = {timers_a[i], !timers_b[i]};
    end
  end

  // Fold the second core's op numbers into the checks of FIFO reads
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      done_fold_b[s] = ^state_b.done[s];
    end
  end

  assign head_fold_b = ^state_b.head;
  assign dissent_fold_b = ^state_b.dissent_num;

  // Read the head op with its tag
  assign head_index = index_t'(head_q);
  assign head_op = decision_a.use_dissent ? dissent_op_q : entry_op_q[head_index];
  assign head_parity = decision_a.use_dissent ? dissent_parity_q : entry_parity_q[head_index];
  assign head_tag = decision_a.use_dissent ? {1'b1, dissent_tag_q} : {1'b0, entry_num_q[head_index]};
  assign head_phase = decision_a.use_dissent ? dissent_phase_q : entry_phase_q[head_index];
  assign head_plain_parity = head_parity ^ head_fold_b ^ head_phase;

  // Pick each slice's register write data, with its parity
  assign head_rendezvous = is_rendezvous_write(head_op);

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      rdv_select_a[s] = live[s] && !decision_a.voteout[s] && state_a.rdv_valid[s] &&
          (state_a.rdv_num[s] == state_a.head);
      rdv_select_b[s] = live_b[s] && !decision_b.voteout[s] && state_b.rdv_valid[s] &&
          (state_b.rdv_num[s] == state_b.head);
    end
  end

  always_comb begin
    exec_in.parity = head_plain_parity;
    exec_in.op = head_op;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      exec_in.slice_data[s]   = head_op.data;
      exec_in.slice_parity[s] = ^head_op.data;
      if (head_rendezvous) begin
        exec_in.slice_data[s]   = rdv_select_a[s] ? rdv_data_q[s] : '0;
        exec_in.slice_parity[s] = rdv_select_a[s] && rdv_parity_q[s];
      end
    end
  end

  // Hold every decision while a committed join waits for its marker
  assign vote_ready = exec_in_ready && !join_hold_i;
  assign vote_ready_b = exec_in_ready_b && !join_hold_b_i;

  // Show executed ops to the join logic
  assign decided_o = decision_a.execute;
  assign decided_op_o = head_op;

  // Send the decided op with its parity, unfolded with the second core's
  // head number and the stored phase, and the second core's flag, for the
  // join logic to check
  assign decided_b_o = decision_b.execute;
  assign decided_parity_o = head_plain_parity;

  // Send the second core's request valid and parity for the destination
  // table to check
  assign tx_valid_b_o = tx_req_b.valid;
  assign tx_parity_o = ^tx_req_b.req;

  // Send the second copy's codes of the register access and read value
  assign local_valid_b_o = local_b.req_valid;
  assign local_parity_o =
      ^{local_b.req_write, local_b.req_addr, local_b.req_wdata, local_b.req_strb};
  for (genvar s = 0; s < NumSlices; s++) begin : g_local_parity
    assign local_slice_parity_o[s] = ^local_b.req_slice_wdata[s];
  end
  assign rdval_valid_b_o = rdval_b.valid;
  assign rdval_parity_o = ^{rdval_b.op.data, rdval_b.op.err, rdval_b.op.len};

  // Send the second core's op readies for the slice ports to compare
  assign op_ready_b_o = port_ready_b;

  // Toggle a bit with every decided op, so that a buffer that shows the
  // wrong entry differs from the second copy of its control
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      decided_toggle_q <= 1'b0;
    end else if (decision_a.execute && exec_in_ready) begin
      decided_toggle_q <= !decided_toggle_q;
    end
  end

  // Buffer two decided ops so that the decision never waits on a ready
  qtm_reg_slice #(
      .Width($bits(exec_entry_t) + 1)
  ) u_decided (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decision_a.execute),
      .in_ready_o (exec_in_ready),
      .in_data_i  ({decided_toggle_q, exec_in}),
      .out_valid_o(op_valid_q),
      .out_ready_i(op_ready),
      .out_data_o ({exec_out_toggle, exec_out})
  );

  // Run the buffer's control again for the second core and execution copy
  qtm_reg_slice #(
      .Width(1)
  ) u_decided_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decision_b.execute),
      .in_ready_o (exec_in_ready_b),
      .in_data_i  (decided_toggle_q),
      .out_valid_o(op_valid_b),
      .out_ready_i(exec_ready_b),
      .out_data_o (exec_toggle_b)
  );

  always_comb begin
    decided_pairs[0] = {op_valid_q, !op_valid_b};
    decided_pairs[1] = {exec_in_ready, !exec_in_ready_b};
    decided_pairs[2] = op_valid_q ? {exec_out_toggle, !exec_toggle_b} : RailGood;
  end

  evt_code_e exec_evt_code;

  qtm_pio_exec u_exec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (slow_phase_q),
      .phase_n_i     (slow_phase_n_q),
      .read_timeout_i(cfg_i.pio_read_timeout),
      .op_valid_i    (op_valid_q),
      .op_i          (exec_out.op),
      .slice_data_i  (exec_out.slice_data),
      .slice_parity_i(exec_out.slice_parity),
      .op_ready_o    (op_ready),
      .tx_req        (tx_req),
      .done_parity_i (tx_done_parity_i),
      .local_reg     (local_reg),
      .rdval_op      (rdval_op),
      .fabric_rsp    (fabric_rsp),
      .fail0         (fail0),
      .fail1         (fail1),
      .fail2         (fail2),
      .evt_valid_o   (exec_evt_valid),
      .evt_code_o    (exec_evt_code),
      .evt_info_o    (exec_evt_info),
      .evt_ack_i     (exec_evt_ack),
      .fatal_o       (exec_fatal),
      .parity_error_o(exec_parity_error),
      .request_z_o   (request_z),
      .control_o     (exec_control_a)
  );

  // Run the execution stage again on the same op and consumer inputs, each
  // ready from its second line
  assign tx_req_b.ready      = tx_ready_b_i;
  assign tx_req_b.done_valid = tx_req.done_valid;
  assign tx_req_b.done_seq   = tx_req.done_seq;
  assign tx_req_b.done_tag   = tx_req.done_tag;
  assign local_b.req_ready   = local_ready_b_i;
  assign local_b.rsp_valid   = local_reg.rsp_valid;
  assign local_b.rsp_rdata   = local_reg.rsp_rdata;
  assign local_b.rsp_err     = local_reg.rsp_err;
  assign rdval_b.ready       = rdval_ready_b_i;

  qtm_pio_exec u_exec_b (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (slow_phase_q),
      .phase_n_i     (slow_phase_n_q),
      .read_timeout_i(cfg_i.pio_read_timeout),
      .op_valid_i    (op_valid_b),
      .op_i          (exec_out.op),
      .slice_data_i  (exec_out.slice_data),
      .slice_parity_i(exec_out.slice_parity),
      .op_ready_o    (exec_ready_b),
      .tx_req        (tx_req_b),
      .done_parity_i (tx_done_parity_i),
      .local_reg     (local_b),
      .rdval_op      (rdval_b),
      .fabric_rsp    (fabric_rsp),
      .fail0         (fail0),
      .fail1         (fail1),
      .fail2         (fail2),
      .evt_valid_o   (exec_evt_valid_b),
      .evt_code_o    (exec_evt_code_b),
      .evt_info_o    (exec_evt_info_b),
      .evt_ack_i     (exec_evt_ack_b),
      .fatal_o       (exec_fatal_b),
      .parity_error_o(exec_parity_error_b),
      .request_z_o   (request_z_b),
      .control_o     (exec_control_b)
  );

  // Pair both execution copies, their registers always and each output
  // while it is offered. The outputs are read back from the ports.
  assign local_fields_a = {
    local_reg.req_write,
    local_reg.req_addr,
    local_reg.req_wdata,
    local_reg.req_slice_wdata,
    local_reg.req_strb
  };
  assign local_fields_b = {
    local_b.req_write,
    local_b.req_addr,
    local_b.req_wdata,
    local_b.req_slice_wdata,
    local_b.req_strb
  };
  assign exec_evt_fields_a = {exec_evt_code, exec_evt_info};
  assign exec_evt_fields_b = {exec_evt_code_b, exec_evt_info_b};

  always_comb begin
    for (int unsigned i = 0; i < ExecControlWidth; i++) begin
      exec_pairs[i] = {exec_control_a[i], !exec_control_b[i]};
    end
    for (int unsigned i = 0; i < TxReqWidth; i++) begin
      exec_pairs[ExecControlWidth+i] = tx_req.valid ? {tx_req.req[i], !tx_req_b.req[i]} : RailGood;
    end
    for (int unsigned i = 0; i < LocalWidth; i++) begin
      exec_pairs[ExecControlWidth+TxReqWidth+i] = local_reg.req_valid ?
          {local_fields_a[i], !local_fields_b[i]} : RailGood;
    end
    for (int unsigned i = 0; i < InbOpWidth; i++) begin
      exec_pairs[ExecControlWidth+TxReqWidth+LocalWidth+i] = rdval_op.valid ?
          {rdval_op.op[i], !rdval_b.op[i]} : RailGood;
    end
    for (int unsigned i = 0; i < ExecEventWidth; i++) begin
      exec_pairs[ExecControlWidth+TxReqWidth+LocalWidth+InbOpWidth+i] = exec_evt_valid ?
          {exec_evt_fields_a[i], !exec_evt_fields_b[i]} : RailGood;
    end
    exec_pairs[ExecPairs-6] = {tx_req.valid, !tx_req_b.valid};
    exec_pairs[ExecPairs-5] = {local_reg.req_valid, !local_b.req_valid};
    exec_pairs[ExecPairs-4] = {rdval_op.valid, !rdval_b.valid};
    exec_pairs[ExecPairs-3] = {op_ready, !exec_ready_b};
    exec_pairs[ExecPairs-2] = {exec_evt_valid, !exec_evt_valid_b};
    exec_pairs[ExecPairs-1] = request_z_b;
  end

  // Request vote-outs and halt, each slice with its own reason
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      voteout_q      <= '0;
      reason_q       <= '{default: VO_MISCOMPARE};
      voteout_halt_q <= 1'b0;
    end else begin
      voteout_q      <= decision_a.voteout;
      voteout_halt_q <= decision_a.halt;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        reason_q[s] <= decision_a.skew[s] ? VO_SKEW : VO_MISCOMPARE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      voteout_b_q      <= '0;
      reason_b_q       <= '{default: VO_MISCOMPARE};
      voteout_halt_b_q <= 1'b0;
    end else begin
      voteout_b_q      <= decision_b.voteout;
      voteout_halt_b_q <= decision_b.halt;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        reason_b_q[s] <= decision_b.skew[s] ? VO_SKEW : VO_MISCOMPARE;
      end
    end
  end

  assign voteout.req = rst_ni ? voteout_q : '0;
  assign voteout.reason = reason_q;
  assign voteout.halt = rst_ni && voteout_halt_q;

  // Send the second core's copy with them, for membership to compare
  assign voteout_b.req = rst_ni ? voteout_b_q : '0;
  assign voteout_b.reason = reason_b_q;
  assign voteout_b.halt = rst_ni && voteout_halt_b_q;

  // Report outcomes, then read failures and discarded responses when the slot
  // is free. An outcome with a skew timeout reports it first and holds its
  // miscompare for the next cycle, which no new outcome can take, because the
  // core decides nothing in the two cycles after a vote-out or after a halt.
  always_comb begin
    evt_d        = '0;
    exec_evt_ack = 1'b0;
    if (evt_held_q.valid) begin
      evt_d.valid = 1'b1;
      evt_d.code = EVT_MISCOMPARE;
      evt_d.info[NumSlices-1:0] = evt_held_q.slices;
      evt_d.info[4+:OpNumWidth] = evt_held_q.head;
      evt_d.info[13] = evt_held_q.halt;
    end else if (decision_a.voteout != '0 || decision_a.halt) begin
      evt_d.valid = 1'b1;
      evt_d.code = (decision_a.skew != '0) ? EVT_SKEW_TIMEOUT : EVT_MISCOMPARE;
      evt_d.info[NumSlices-1:0] = (decision_a.skew != '0) ?
          (decision_a.voteout & decision_a.skew) : decision_a.voteout;
      evt_d.info[4+:OpNumWidth] = head_q;
      evt_d.info[12] = decision_a.discard;
      evt_d.info[13] = decision_a.halt;
    end else if (exec_evt_valid) begin
      evt_d.valid  = 1'b1;
      evt_d.code   = exec_evt_code;
      evt_d.info   = exec_evt_info;
      exec_evt_ack = 1'b1;
    end
  end

  // Build the event again from the second core's decision
  always_comb begin
    evt_b_d        = '0;
    exec_evt_ack_b = 1'b0;
    if (evt_held_b_q.valid) begin
      evt_b_d.valid = 1'b1;
      evt_b_d.code = EVT_MISCOMPARE;
      evt_b_d.info[NumSlices-1:0] = evt_held_b_q.slices;
      evt_b_d.info[4+:OpNumWidth] = evt_held_b_q.head;
      evt_b_d.info[13] = evt_held_b_q.halt;
    end else if (decision_b.voteout != '0 || decision_b.halt) begin
      evt_b_d.valid = 1'b1;
      evt_b_d.code = (decision_b.skew != '0) ? EVT_SKEW_TIMEOUT : EVT_MISCOMPARE;
      evt_b_d.info[NumSlices-1:0] = (decision_b.skew != '0) ?
          (decision_b.voteout & decision_b.skew) : decision_b.voteout;
      evt_b_d.info[4+:OpNumWidth] = state_b.head;
      evt_b_d.info[12] = decision_b.discard;
      evt_b_d.info[13] = decision_b.halt;
    end else if (exec_evt_valid_b) begin
      evt_b_d.valid  = 1'b1;
      evt_b_d.code   = exec_evt_code_b;
      evt_b_d.info   = exec_evt_info_b;
      exec_evt_ack_b = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q        <= '0;
      evt_b_q      <= '0;
      evt_held_q   <= '0;
      evt_held_b_q <= '0;
    end else begin
      evt_q        <= evt_d;
      evt_b_q      <= evt_b_d;
      evt_held_q   <= '{
        valid: (decision_a.skew != '0) && decision_a.miscompare,
        slices: decision_a.voteout & ~decision_a.skew,
        head: head_q,
        halt: decision_a.halt
      };
      evt_held_b_q <= '{
        valid: (decision_b.skew != '0) && decision_b.miscompare,
        slices: decision_b.voteout & ~decision_b.skew,
        head: state_b.head,
        halt: decision_b.halt
      };
    end
  end

  assign evt.evt = rst_ni ? evt_q : '0;

  // Send the second core's event for the register block to compare
  assign evt_b_o = rst_ni ? evt_b_q : '0;

  // Check the parity of the stage copies and of the decided ops
  always_comb begin
    fatal_d = exec_fatal || exec_parity_error || exec_fatal_b || exec_parity_error_b;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (stage_valid[s] && live[s] && (^{stage_op[s], stage_parity[s]})) begin
        fatal_d = 1'b1;
      end
    end
    if (op_valid_q && (^{exec_out.op, exec_out.parity})) begin
      fatal_d = 1'b1;
    end
    if ((^state_a) != control_parity_q) begin
      fatal_d = 1'b1;
    end
    if (cfg_error_a_q != '0) begin
      fatal_d = 1'b1;
    end
  end

  // Check the configuration's parity twice and register both results. The
  // first copy raises the fatal flag, and the pair of both shows a copy that
  // is stuck.
  qtm_pio_cfg_check u_cfg_check_a (
      .enable_i          (cfg_i.enable),
      .allow_simplex_i   (cfg_i.allow_simplex),
      .skew_limit_i      (cfg_i.skew_limit),
      .pio_read_timeout_i(cfg_i.pio_read_timeout),
      .parity_i          (cfg_parity_i),
      .error_o           (cfg_error_a)
  );

  qtm_pio_cfg_check u_cfg_check_b (
      .enable_i          (cfg_i.enable),
      .allow_simplex_i   (cfg_i.allow_simplex),
      .skew_limit_i      (cfg_i.skew_limit),
      .pio_read_timeout_i(cfg_i.pio_read_timeout),
      .parity_i          (cfg_parity_i),
      .error_o           (cfg_error_b)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_error_a_q <= '0;
      cfg_error_b_q <= '0;
    end else begin
      cfg_error_a_q <= cfg_error_a;
      cfg_error_b_q <= cfg_error_b;
    end
  end

  // Pair the inputs that each core reads on its own line
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      input_pairs[s] = {port_valid[s], !port_valid_b[s]};
      input_pairs[NumSlices+s] = {member.live[s], member.live_n[s]};
      input_pairs[2*NumSlices+s] = {member.probation[s], member.probation_n[s]};
    end
    input_pairs[3*NumSlices]   = {halt_i, !halt_b_i};
    input_pairs[3*NumSlices+1] = {join_hold_i, !join_hold_b_i};
    for (int unsigned i = 0; i < CfgChecks; i++) begin
      input_pairs[3*NumSlices+2+i] = {cfg_error_a_q[i], !cfg_error_b_q[i]};
    end
    input_pairs[InputPairs-3] = {tx_req.ready, !tx_ready_b_i};
    input_pairs[InputPairs-2] = {local_reg.req_ready, !local_ready_b_i};
    input_pairs[InputPairs-1] = {rdval_op.ready, !rdval_ready_b_i};
  end

  // Pair every stored parity check with the phase stored beside it
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      // A follower compared with the leader's stage copy reads no entry
      stored_pairs_d[s] = compare_valid[s] ? {
        ^{reference_op[s], reference_parity[s], !follow_stage_b[s] && done_fold_b[s]},
        !reference_phase[s]
      } : RailGood;
      stored_pairs_d[NumSlices+s] = (compare_valid[s] && dissent_here[s]) ? {
        ^{dissent_op_q, dissent_parity_q, dissent_fold_b}, !dissent_phase_q
      } : RailGood;
      stored_pairs_d[2*NumSlices+s] = (live[s] && (distance[s] < held)) ? {
        ^{entry_deadline_q[index_t'(done_q[s])],
          entry_deadline_parity_q[index_t'(done_q[s])],
          done_fold_b[s]},
        !entry_phase_q[index_t'(done_q[s])]
      } : RailGood;
    end
    // Check the head again at the decision, because the join logic sees it then
    stored_pairs_d[3*NumSlices] = decision_a.execute ? {
      ^{head_op, head_parity, head_fold_b}, !head_phase
    } : RailGood;
  end

  // Register the rail pairs of both decisions
  always_comb begin
    for (int unsigned i = 0; i < DecisionWidth; i++) begin
      decision_pairs[i] = {decision_a_q[i], !decision_b_q[i]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      compare_pairs_q  <= '{default: RailGood};
      stored_pairs_q   <= '{default: RailGood};
      decision_a_q     <= '0;
      decision_b_q     <= '0;
      fatal_q          <= 1'b0;
      fatal_clear_q    <= 1'b1;
      phase_q          <= 1'b0;
      phase_n_q        <= 1'b1;
      control_parity_q <= 1'b1;
    end else begin
      compare_pairs_q  <= compare_pairs_d ^ {CompareBits{{2{phase_q}}}};
      stored_pairs_q   <= stored_pairs_d ^ {StoredChecks{{2{phase_q}}}};
      decision_a_q     <= decision_a ^ {DecisionWidth{phase_q}};
      decision_b_q     <= decision_b ^ {DecisionWidth{phase_q}};
      fatal_q          <= fatal_d;
      fatal_clear_q    <= !fatal_d;
      phase_q          <= !phase_q;
      phase_n_q        <= !phase_n_q;
      control_parity_q <= ^state_d_a;
    end
  end

  // Pair both copies of the state and of the storage writes, and check the
  // tags of the FIFO reads against the second copy. These pairs come from
  // flops or from short paths, so they go to self-check unregistered.
  always_comb begin
    for (int unsigned i = 0; i < StateWidth; i++) begin
      state_pairs[i] = {state_a[i], !state_b[i]};
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      state_pairs[StateWidth+s] = {lead[s], !lead_b[s]};
      state_pairs[StateWidth+NumSlices+s] = {record[s], !record_b[s]};
      state_pairs[StateWidth+2*NumSlices+s] = {capture_a[s], !capture_b[s]};
      state_pairs[StateWidth+3*NumSlices+s] = {live[s], !live_b[s]};
      state_pairs[StateWidth+4*NumSlices+s] = {compare_valid[s], !compare_valid_b[s]};
      state_pairs[StateWidth+5*NumSlices+s] = {dissent_here[s], !dissent_here_b[s]};
      state_pairs[StateWidth+6*NumSlices+s] = {follow_stage[s], !follow_stage_b[s]};
      state_pairs[StateWidth+DriveWidth+s] = {
        !compare_valid_b[s] || (reference_tag[s] == {follow_stage_b[s], state_b.done[s]}), 1'b0
      };
    end
    state_pairs[StateWidth+7*NumSlices] = {accept, !accept_b};
    for (int unsigned s = 0; s < NumSlices; s++) begin
      state_pairs[StateWidth+DriveWidth+NumSlices+2+s] = decision_b.execute ?
          {rdv_select_a[s], !rdv_select_b[s]} : RailGood;
    end
    state_pairs[StateWidth+DriveWidth+NumSlices] = {
      !decision_b.execute || (head_tag == {decision_b.use_dissent, state_b.head}), 1'b0
    };
    state_pairs[StateWidth+DriveWidth+NumSlices+1] = request_z;
    for (int unsigned i = 0; i < OutputPairs; i++) begin
      state_pairs[StateWidth+DriveWidth+2*NumSlices+2+i] = output_pairs[i];
    end
    for (int unsigned i = 0; i < ExecPairs; i++) begin
      state_pairs[StateWidth+DriveWidth+2*NumSlices+2+OutputPairs+i] = exec_pairs[i];
    end
    for (int unsigned i = 0; i < StagePairs; i++) begin
      state_pairs[StateWidth+DriveWidth+2*NumSlices+2+OutputPairs+ExecPairs+i] = stage_pairs[i];
    end
    for (int unsigned i = 0; i < DecidedPairs; i++) begin
      state_pairs[StatePairs-InputPairs-DecidedPairs+i] = decided_pairs[i];
    end
    for (int unsigned i = 0; i < InputPairs; i++) begin
      state_pairs[StatePairs-InputPairs+i] = input_pairs[i];
    end
  end

  // Pair every single-copy output with its second copy, read back from the port
  assign reason_bits   = voteout.reason;
  assign reason_bits_b = reason_b_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      output_pairs[s] = {voteout.req[s], !(rst_ni && voteout_b_q[s])};
    end
    for (int unsigned i = 0; i < NumSlices * ReasonWidth; i++) begin
      output_pairs[NumSlices+i] = {reason_bits[i], !reason_bits_b[i]};
    end
    output_pairs[NumSlices+NumSlices*ReasonWidth] = {
      voteout.halt, !(rst_ni && voteout_halt_b_q)
    };
    for (int unsigned i = 0; i < EventWidth; i++) begin
      output_pairs[NumSlices+NumSlices*ReasonWidth+1+i] = {evt.evt[i], !(rst_ni && evt_b_q[i])};
    end
    for (int unsigned i = 0; i < HeldEventWidth; i++) begin
      output_pairs[NumSlices+NumSlices*ReasonWidth+1+EventWidth+i] = {
        evt_held_q[i], !evt_held_b_q[i]
      };
    end
    // A fatal shows as a non-code word here as well as on the fatal line, so
    // either register alone still halts the hub.
    output_pairs[OutputPairs-2*NumSlices-2] = {1'b0, fatal_clear_q};
    output_pairs[OutputPairs-2*NumSlices-1] = {decided_o, !decision_b.execute};
    for (int unsigned s = 0; s < NumSlices; s++) begin
      output_pairs[OutputPairs-2*NumSlices+s] = {port_ready[s], !port_ready_b[s]};
      output_pairs[OutputPairs-NumSlices+s] = {
        stage_ready[s], state_b.live_prev[s] && !record_b[s]
      };
    end
  end

  // Add the phase pairs to every tree. The compare and decision pairs follow
  // the phase from their registers, and the state pairs are inverted here
  // while the slow phase is high.
  assign phase_pairs[0] = {phase_q, phase_n_q};
  assign phase_pairs[1] = {phase_n_q, phase_q};
  assign slow_phase_pairs[0] = {slow_phase_q, slow_phase_n_q};
  assign slow_phase_pairs[1] = {slow_phase_n_q, slow_phase_q};

  // Count the slow phase twice, so that a stuck counter shows on its pair
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slow_count_q   <= '0;
      slow_count_n_q <= '0;
      slow_phase_q   <= 1'b0;
      slow_phase_n_q <= 1'b1;
    end else begin
      slow_count_q   <= slow_count_q + SlowPhaseWidth'(1);
      slow_count_n_q <= slow_count_n_q + SlowPhaseWidth'(1);
      if (slow_count_q == '1) begin
        slow_phase_q <= !slow_phase_q;
      end
      if (slow_count_n_q == '1) begin
        slow_phase_n_q <= !slow_phase_n_q;
      end
    end
  end

  always_comb begin
    compare_rails = '0;
    compare_rails[CompareBits-1:0] = compare_pairs_q;
    compare_rails[CompareTreeData-1:CompareBits] = stored_pairs_q;
    for (int unsigned i = CompareTreeData; i < CompareTreePairs; i++) begin
      compare_rails[i] = phase_pairs[i-CompareTreeData];
    end
    decision_rails = '0;
    decision_rails[DecisionWidth-1:0] = decision_pairs;
    for (int unsigned i = DecisionWidth; i < DecisionTreePairs; i++) begin
      decision_rails[i] = phase_pairs[i-DecisionWidth];
    end
    for (int unsigned i = 0; i < StatePairs; i++) begin
      state_rails[i] = state_pairs[i] ^ {2{slow_phase_q}};
    end
    for (int unsigned i = StatePairs; i < StateTreePairs; i++) begin
      state_rails[i] = slow_phase_pairs[i-StatePairs];
    end
  end

  qtm_tworail_tree #(
      .Num(CompareTreePairs)
  ) u_compare_tree (
      .rails_i(compare_rails),
      .z_o    (compare_z)
  );

  qtm_tworail_tree #(
      .Num(DecisionTreePairs)
  ) u_decision_tree (
      .rails_i(decision_rails),
      .z_o    (decision_z)
  );

  qtm_tworail_tree #(
      .Num(StateTreePairs)
  ) u_state_tree (
      .rails_i(state_rails),
      .z_o    (state_z)
  );

  always_comb begin
    check_rails[0] = compare_z;
    check_rails[1] = decision_z;
    check_rails[2] = state_z;
  end

  assign check.rails = check_rails;

  // Lend the phase to the checks of the voter's outputs
  assign phase_o = phase_q;
  assign phase_n_o = phase_n_q;
  assign check.fatal = fatal_q;

endmodule
