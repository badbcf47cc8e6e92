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
    input logic halt_i,
    input logic join_hold_i,
    output logic decided_o,
    output pio_op_t decided_op_o,
    qtm_pio_op_if.dst slice0_op,
    qtm_pio_op_if.dst slice1_op,
    qtm_pio_op_if.dst slice2_op,
    qtm_tx_req_if.src tx_req,
    qtm_local_if.mgr local_reg,
    qtm_inb_op_if.src rdval_op,
    qtm_rdrsp_if.dst fabric_rsp,
    qtm_rdrsp_if.dst fail0,
    qtm_rdrsp_if.dst fail1,
    qtm_rdrsp_if.dst fail2,
    qtm_member_if.view member,
    qtm_voteout_if.src voteout,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  localparam int unsigned OpWidth = $bits(pio_op_t);
  localparam int unsigned CompareBits = 6 * NumSlices;
  localparam op_num_t FullCount = op_num_t'(VoterDepth);
  localparam logic [1:0] RailGood = 2'b01;
  localparam int unsigned ControlWidth = 1 + OpNumWidth + NumSlices + 3 * OpNumWidth +
      NumSlices * OpNumWidth + 2 * NumSlices + NumSlices * OpNumWidth + NumSlices + 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [TimerWidth-1:0] time_t;

  // Slice ports
  logic [NumSlices-1:0] port_valid;
  logic [NumSlices-1:0] port_ready;
  logic [NumSlices-1:0][OpWidth:0] port_data;

  // Input stage, one per slice
  logic [NumSlices-1:0] stage_in_valid;
  logic [NumSlices-1:0] stage_in_ready;
  logic [NumSlices-1:0] stage_valid;
  logic [NumSlices-1:0] stage_ready;
  logic [NumSlices-1:0][OpWidth:0] stage_data;
  pio_op_t [NumSlices-1:0] stage_op;
  logic [NumSlices-1:0] stage_parity;

  // Leader FIFO
  pio_op_t entry_op_q[VoterDepth];
  logic [VoterDepth-1:0] entry_parity_q;
  time_t entry_deadline_q[VoterDepth];
  logic [VoterDepth-1:0] entry_deadline_parity_q;

  // Op numbers
  op_num_t head_q;
  op_num_t head_next_q;
  op_num_t tail_q;
  op_num_t held;
  op_num_t [NumSlices-1:0] done_q;
  op_num_t [NumSlices-1:0] distance;
  op_num_t live_max;
  op_num_t live_max_q;

  // Per-slice state
  logic [NumSlices-1:0] bad_q;
  logic [NumSlices-1:0] expired_q;
  logic [NumSlices-1:0] rdv_valid_q;
  op_num_t [NumSlices-1:0] rdv_num_q;
  logic [NumSlices-1:0][PioDataWidth-1:0] rdv_data_q;

  // Dissent register
  logic dissent_valid_q;
  op_num_t dissent_num_q;
  logic [NumSlices-1:0] dissent_mask_q;
  pio_op_t dissent_op_q;
  logic dissent_parity_q;

  // Membership view
  logic [NumSlices-1:0] sent_q;
  logic [NumSlices-1:0] live;
  logic [NumSlices-1:0] live_prev_q;
  logic live_changed;
  logic live_changed_q;
  logic flush;
  logic halted_q;
  logic accept;

  // Next state and its parity
  logic dissent_valid_d;
  op_num_t dissent_num_d;
  logic [NumSlices-1:0] dissent_mask_d;
  op_num_t head_d;
  op_num_t head_next_d;
  op_num_t tail_d;
  op_num_t [NumSlices-1:0] done_d;
  logic [NumSlices-1:0] bad_d;
  logic [NumSlices-1:0] rdv_valid_d;
  op_num_t [NumSlices-1:0] rdv_num_d;
  logic [NumSlices-1:0] sent_d;
  logic halted_d;
  logic [ControlWidth-1:0] control_d;
  logic [ControlWidth-1:0] control_q;
  logic control_parity_q;

  // Timers
  time_t now_q;
  time_t deadline_base_q;
  logic [NumSlices-1:0] passed;

  // Comparison
  pio_op_t [NumSlices-1:0] reference_op;
  logic [NumSlices-1:0] reference_parity;
  logic [NumSlices-1:0] agree_entry_a;
  logic [NumSlices-1:0] agree_dissent_a;
  logic [NumSlices-1:0] agree_entry_b;
  logic [NumSlices-1:0] agree_dissent_b;
  logic [NumSlices-1:0] compare_valid;
  logic [NumSlices-1:0] dissent_here;
  logic [CompareBits-1:0][1:0] compare_pairs_d;
  logic [CompareBits-1:0][1:0] compare_pairs_q;
  logic [1:0] compare_z;

  // Recording
  logic [NumSlices-1:0] candidate;
  logic [NumSlices-1:0] lead;
  logic [NumSlices-1:0] agree;
  logic [NumSlices-1:0] join_dissent;
  logic [NumSlices-1:0] other;
  logic [NumSlices-1:0] allocate;
  logic [NumSlices-1:0] follower;
  logic [NumSlices-1:0] below_tail;
  logic [NumSlices-1:0] agree_early;
  logic [NumSlices-1:0] join_early;
  logic [NumSlices-1:0] other_early;
  logic [NumSlices-1:0] allocate_early;
  logic [NumSlices-1:0] agree_check;
  logic [NumSlices-1:0] join_check;
  logic [NumSlices-1:0] other_check;
  logic [NumSlices-1:0] allocate_check;
  logic [NumSlices-1:0] record;
  logic [NumSlices-1:0] rendezvous;
  logic leader_taken;
  logic [NumSlices-1:0] follow_stage;
  pio_op_t leader_op;
  logic leader_parity;
  logic kill;

  // Decision
  logic go;
  decision_t decision_a;
  decision_t decision_b;
  decision_t decision_a_q;
  decision_t decision_b_q;
  logic [DecisionWidth-1:0][1:0] decision_pairs;
  logic [1:0] decision_z;
  logic [VoterRails-1:0][1:0] check_rails;
  logic settle;

  // Execution
  typedef struct packed {
    logic parity;
    pio_op_t op;
    logic [NumSlices-1:0][PioDataWidth-1:0] slice_data;
  } exec_entry_t;

  exec_entry_t exec_in;
  exec_entry_t exec_out;
  logic exec_in_ready;
  logic op_valid_q;
  logic op_ready;
  logic exec_evt_valid;
  logic [23:0] exec_evt_info;
  logic exec_evt_ack;
  logic exec_fatal;
  pio_op_t head_op;
  logic head_parity;

  // Outputs
  logic [NumSlices-1:0] voteout_q;
  vo_reason_e reason_q;
  logic voteout_halt_q;
  evt_t evt_q;
  evt_t evt_d;
  logic fatal_d;
  logic fatal_q;

  // Gather the slice ports
  assign port_valid[0] = slice0_op.valid;
  assign port_valid[1] = slice1_op.valid;
  assign port_valid[2] = slice2_op.valid;
  assign port_data[0] = {slice0_op.parity, slice0_op.op};
  assign port_data[1] = {slice1_op.parity, slice1_op.op};
  assign port_data[2] = {slice2_op.parity, slice2_op.op};
  assign slice0_op.ready = port_ready[0];
  assign slice1_op.ready = port_ready[1];
  assign slice2_op.ready = port_ready[2];

  // Take ops of live slices while running and drop the others
  assign live = member.live & ~sent_q;
  assign accept = cfg_i.enable && !halt_i && !halted_q;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign stage_in_valid[s] = port_valid[s] && accept;
    assign port_ready[s] = rst_ni && (live[s] ? (accept && stage_in_ready[s]) : 1'b1);

    qtm_reg_slice #(
        .Width(OpWidth + 1)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (stage_in_valid[s]),
        .in_ready_o (stage_in_ready[s]),
        .in_data_i  (port_data[s]),
        .out_valid_o(stage_valid[s]),
        .out_ready_i(stage_ready[s]),
        .out_data_o (stage_data[s])
    );

    assign stage_op[s] = pio_op_t'(stage_data[s][OpWidth-1:0]);
    assign stage_parity[s] = stage_data[s][OpWidth];
    assign stage_ready[s] = !live_prev_q[s] || record[s];
    assign distance[s] = done_q[s] - head_q;
    assign below_tail[s] = distance[s] < held;
    assign rendezvous[s] = is_rendezvous_write(stage_op[s]);
    assign reference_op[s] = follow_stage[s] ? leader_op : entry_op_q[index_t'(done_q[s])];
    assign reference_parity[s] = follow_stage[s] ? leader_parity :
        entry_parity_q[index_t'(done_q[s])];
    assign dissent_here[s] = dissent_valid_q && (dissent_num_q == done_q[s]);
  end

  // Find how far the live slices reach
  assign held = tail_q - head_q;

  // Drop the ops that no live slice presented, a cycle after the mask changed.
  // The op numbers stand still meanwhile, so the reach can be registered.
  always_comb begin
    live_max = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (live[s] && distance[s] > live_max) begin
        live_max = distance[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_max_q <= '0;
    end else begin
      live_max_q <= live_max;
    end
  end

  assign live_changed = live != live_prev_q;
  assign flush        = live_changed_q && (live_max_q < held);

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
      compare_valid[s] = stage_valid[s] && live[s] && ((distance[s] < held) || follow_stage[s]);
      compare_pairs_d[s] = compare_valid[s] ? {agree_entry_a[s], !agree_entry_b[s]} : RailGood;
      compare_pairs_d[NumSlices+s] = (compare_valid[s] && dissent_here[s]) ?
          {agree_dissent_a[s], !agree_dissent_b[s]} : RailGood;
      compare_pairs_d[2*NumSlices+s] = {agree_early[s], !agree_check[s]};
      compare_pairs_d[3*NumSlices+s] = {join_early[s], !join_check[s]};
      compare_pairs_d[4*NumSlices+s] = {other_early[s], !other_check[s]};
      compare_pairs_d[5*NumSlices+s] = {allocate_early[s], !allocate_check[s]};
    end
  end

  // Decide the head op twice
  // Hold records and decisions for two cycles after a change of the live mask
  assign settle = live_changed || live_changed_q;
  assign go     = accept && !settle && exec_in_ready && !join_hold_i;

  qtm_pio_vote_decide u_decide_a (
      .go_i           (go),
      .allow_simplex_i(cfg_i.allow_simplex),
      .live_i         (live),
      .probation_i    (member.probation),
      .head_i         (head_q),
      .head_next_i    (head_next_q),
      .tail_i         (tail_q),
      .done_i         (done_q),
      .bad_i          (bad_q),
      .expired_i      (expired_q),
      .dissent_valid_i(dissent_valid_q),
      .dissent_num_i  (dissent_num_q),
      .dissent_mask_i (dissent_mask_q),
      .decision_o     (decision_a)
  );

  qtm_pio_vote_decide u_decide_b (
      .go_i           (go),
      .allow_simplex_i(cfg_i.allow_simplex),
      .live_i         (live),
      .probation_i    (member.probation),
      .head_i         (head_q),
      .head_next_i    (head_next_q),
      .tail_i         (tail_q),
      .done_i         (done_q),
      .bad_i          (bad_q),
      .expired_i      (expired_q),
      .dissent_valid_i(dissent_valid_q),
      .dissent_num_i  (dissent_num_q),
      .dissent_mask_i (dissent_mask_q),
      .decision_o     (decision_b)
  );

  // Hold back every record in a cycle that changes the held ops. The leader
  // choice and the comparison do not wait for this, to keep them off the path.
  assign kill = settle || decision_a.discard || decision_a.halt || decision_a.use_dissent ||
      (decision_a.voteout != '0);

  // Pick the leader of a new op; later slices with it compare against its copy.
  // This uses last cycle's live mask to stay off the membership path, which is
  // safe because a change of the mask holds back every record.
  always_comb begin
    candidate    = '0;
    lead         = '0;
    follow_stage = '0;
    leader_taken = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      candidate[s] = stage_valid[s] && live_prev_q[s] && !bad_q[s] &&
          !(rendezvous[s] && rdv_valid_q[s]);
      if (candidate[s] && distance[s] == held && held != FullCount) begin
        if (!leader_taken) begin
          lead[s]      = 1'b1;
          leader_taken = 1'b1;
        end else begin
          follow_stage[s] = 1'b1;
        end
      end
    end
  end

  // Select the new leader's copy
  always_comb begin
    leader_op     = '0;
    leader_parity = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (lead[s]) begin
        leader_op     = stage_op[s];
        leader_parity = stage_parity[s];
      end
    end
  end

  // Sort every compared copy twice, from each comparison
  assign follower = candidate & (below_tail | follow_stage);

  qtm_pio_vote_classify u_classify_a (
      .follower_i     (follower),
      .agree_entry_i  (agree_entry_a),
      .agree_dissent_i(agree_dissent_a),
      .dissent_here_i (dissent_here),
      .dissent_valid_i(dissent_valid_q),
      .agree_o        (agree_early),
      .join_o         (join_early),
      .other_o        (other_early),
      .allocate_o     (allocate_early)
  );

  qtm_pio_vote_classify u_classify_b (
      .follower_i     (follower),
      .agree_entry_i  (agree_entry_b),
      .agree_dissent_i(agree_dissent_b),
      .dissent_here_i (dissent_here),
      .dissent_valid_i(dissent_valid_q),
      .agree_o        (agree_check),
      .join_o         (join_check),
      .other_o        (other_check),
      .allocate_o     (allocate_check)
  );

  assign agree        = kill ? '0 : agree_early;
  assign join_dissent = kill ? '0 : join_early;
  assign other        = kill ? '0 : other_early;
  assign allocate     = kill ? '0 : allocate_early;
  assign record       = (kill ? '0 : lead) | agree | join_dissent | other | allocate;

  // Write the leader's copy
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      // Write even when held back, because the entry lies beyond the tail
      if (lead[s]) begin
        entry_op_q[index_t'(done_q[s])]              <= stage_op[s];
        entry_parity_q[index_t'(done_q[s])]          <= stage_parity[s];
        entry_deadline_q[index_t'(done_q[s])]        <= deadline_base_q;
        entry_deadline_parity_q[index_t'(done_q[s])] <= ^deadline_base_q;
      end
    end
  end

  // Keep the first disagreeing copy
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (allocate_early[s]) begin
        dissent_op_q     <= stage_op[s];
        dissent_parity_q <= stage_parity[s];
      end
    end
  end

  always_comb begin
    dissent_valid_d = dissent_valid_q;
    dissent_num_d   = dissent_num_q;
    dissent_mask_d  = dissent_mask_q;
    if ((decision_a.execute || decision_a.discard) && dissent_num_q == head_q) begin
      dissent_valid_d = 1'b0;
    end
    if ((flush && (dissent_num_q - head_q) >= live_max_q) ||
        (dissent_mask_q & live_prev_q) == '0) begin
      dissent_valid_d = 1'b0;
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (join_dissent[s]) begin
        dissent_mask_d[s] = 1'b1;
      end
      if (allocate[s]) begin
        dissent_valid_d = 1'b1;
        dissent_num_d   = done_q[s];
        dissent_mask_d  = NumSlices'(1'b1) << s;
      end
    end
  end

  // Advance the op numbers
  always_comb begin
    head_d      = head_q;
    head_next_d = head_next_q;
    tail_d      = tail_q;
    if (decision_a.execute) begin
      head_d      = head_next_q;
      head_next_d = head_next_q + op_num_t'(1);
    end
    if (flush) begin
      tail_d = head_q + live_max_q;
    end else if (decision_a.discard) begin
      tail_d = head_q;
    end else if (leader_taken && !kill) begin
      tail_d = tail_q + op_num_t'(1);
    end
  end

  always_comb begin
    done_d      = done_q;
    bad_d       = bad_q;
    rdv_valid_d = rdv_valid_q;
    rdv_num_d   = rdv_num_q;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (!live[s]) begin
        done_d[s] = head_q;
      end else if (record[s]) begin
        done_d[s] = done_q[s] + op_num_t'(1);
      end

      // A new record wins over a clear, because it needs the flag free
      if (!live[s]) begin
        bad_d[s] = 1'b0;
      end else if (join_dissent[s] || other[s] || allocate[s]) begin
        bad_d[s] = 1'b1;
      end else if ((decision_a.execute || decision_a.discard) && distance[s] == op_num_t'(1)) begin
        bad_d[s] = 1'b0;
      end

      if (!live[s]) begin
        rdv_valid_d[s] = 1'b0;
      end else if (record[s] && rendezvous[s]) begin
        rdv_valid_d[s] = 1'b1;
        rdv_num_d[s]   = done_q[s];
      end else if (((decision_a.execute || decision_a.discard) && rdv_num_q[s] == head_q) ||
                   (flush && (rdv_num_q[s] - head_q) >= live_max_q)) begin
        rdv_valid_d[s] = 1'b0;
      end
    end
  end

  assign sent_d = (sent_q & member.live) | decision_a.voteout;
  assign halted_d = halted_q || decision_a.halt;

  // Register the control state with one parity bit over all of it
  assign control_d = {
    dissent_valid_d,
    dissent_num_d,
    dissent_mask_d,
    head_d,
    head_next_d,
    tail_d,
    done_d,
    bad_d,
    rdv_valid_d,
    rdv_num_d,
    sent_d,
    halted_d
  };
  assign control_q = {
    dissent_valid_q,
    dissent_num_q,
    dissent_mask_q,
    head_q,
    head_next_q,
    tail_q,
    done_q,
    bad_q,
    rdv_valid_q,
    rdv_num_q,
    sent_q,
    halted_q
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dissent_valid_q  <= 1'b0;
      dissent_num_q    <= '0;
      dissent_mask_q   <= '0;
      head_q           <= '0;
      head_next_q      <= op_num_t'(1);
      tail_q           <= '0;
      done_q           <= '0;
      bad_q            <= '0;
      rdv_valid_q      <= '0;
      rdv_num_q        <= '0;
      sent_q           <= '0;
      halted_q         <= 1'b0;
      control_parity_q <= 1'b1;
    end else begin
      dissent_valid_q  <= dissent_valid_d;
      dissent_num_q    <= dissent_num_d;
      dissent_mask_q   <= dissent_mask_d;
      head_q           <= head_d;
      head_next_q      <= head_next_d;
      tail_q           <= tail_d;
      done_q           <= done_d;
      bad_q            <= bad_d;
      rdv_valid_q      <= rdv_valid_d;
      rdv_num_q        <= rdv_num_d;
      sent_q           <= sent_d;
      halted_q         <= halted_d;
      control_parity_q <= ^control_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (candidate[s] && rendezvous[s]) begin
        rdv_data_q[s] <= stage_op[s].data;
      end
    end
  end

  // Time the absent slices against the leader's deadline
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      time_t late;
      late      = now_q - entry_deadline_q[index_t'(done_q[s])];
      passed[s] = !late[DeadlineSign];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q           <= '0;
      deadline_base_q <= '0;
      expired_q       <= '0;
    end else begin
      now_q           <= now_q + time_t'(1);
      deadline_base_q <= now_q + time_t'(1) + cfg_i.skew_limit;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        expired_q[s] <= live[s] && !bad_q[s] && !stage_valid[s] && (distance[s] < held) &&
            !kill && (expired_q[s] || passed[s]);
      end
    end
  end

  // Track membership and own vote-outs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_prev_q    <= '0;
      live_changed_q <= 1'b0;
    end else begin
      live_prev_q    <= live;
      live_changed_q <= live_changed;
    end
  end

  // Register the decision for execution
  assign head_op = decision_a.use_dissent ? dissent_op_q : entry_op_q[index_t'(head_q)];
  assign head_parity = decision_a.use_dissent ? dissent_parity_q : entry_parity_q[index_t'(head_q)];

  always_comb begin
    exec_in.parity = head_parity;
    exec_in.op = head_op;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      exec_in.slice_data[s] = head_op.data;
      if (is_rendezvous_write(head_op)) begin
        exec_in.slice_data[s] = (live[s] && !decision_a.voteout[s] && rdv_valid_q[s] &&
                                 rdv_num_q[s] == head_q) ? rdv_data_q[s] : '0;
      end
    end
  end

  // Show executed ops to the join logic
  assign decided_o = decision_a.execute;
  assign decided_op_o = head_op;

  // Buffer two decided ops so that the decision never waits on a ready
  qtm_reg_slice #(
      .Width($bits(exec_entry_t))
  ) u_decided (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decision_a.execute),
      .in_ready_o (exec_in_ready),
      .in_data_i  (exec_in),
      .out_valid_o(op_valid_q),
      .out_ready_i(op_ready),
      .out_data_o (exec_out)
  );

  evt_code_e exec_evt_code;

  qtm_pio_exec u_exec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_timeout_i(cfg_i.pio_read_timeout),
      .op_valid_i    (op_valid_q),
      .op_i          (exec_out.op),
      .slice_data_i  (exec_out.slice_data),
      .op_ready_o    (op_ready),
      .tx_req        (tx_req),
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
      .fatal_o       (exec_fatal)
  );

  // Request vote-outs and halt
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      voteout_q      <= '0;
      reason_q       <= VO_MISCOMPARE;
      voteout_halt_q <= 1'b0;
    end else begin
      voteout_q      <= decision_a.voteout;
      reason_q       <= decision_a.skew ? VO_SKEW : VO_MISCOMPARE;
      voteout_halt_q <= decision_a.halt;
    end
  end

  assign voteout.req = rst_ni ? voteout_q : '0;
  assign voteout.reason = reason_q;
  assign voteout.halt = rst_ni && voteout_halt_q;

  // Report outcomes, then read failures and discarded responses when the slot is free
  always_comb begin
    evt_d        = '0;
    exec_evt_ack = 1'b0;
    if (decision_a.voteout != '0 || decision_a.halt) begin
      evt_d.valid = 1'b1;
      evt_d.code = decision_a.skew ? EVT_SKEW_TIMEOUT : EVT_MISCOMPARE;
      evt_d.info[NumSlices-1:0] = decision_a.voteout;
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt.evt = rst_ni ? evt_q : '0;

  // Check parity of every copy read and of the deadlines
  always_comb begin
    fatal_d = exec_fatal;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (stage_valid[s] && live[s] && (^{stage_op[s], stage_parity[s]})) begin
        fatal_d = 1'b1;
      end
      if (compare_valid[s] && (^{reference_op[s], reference_parity[s]})) begin
        fatal_d = 1'b1;
      end
      if (compare_valid[s] && dissent_here[s] && (^{dissent_op_q, dissent_parity_q})) begin
        fatal_d = 1'b1;
      end
      if (live[s] && (distance[s] < held) &&
          (^{entry_deadline_q[index_t'(done_q[s])],
             entry_deadline_parity_q[index_t'(done_q[s])]})) begin
        fatal_d = 1'b1;
      end
    end
    if (op_valid_q && (^{exec_out.op, exec_out.parity})) begin
      fatal_d = 1'b1;
    end
    if ((^control_q) != control_parity_q) begin
      fatal_d = 1'b1;
    end
  end

  // Register the rail pairs of both copies
  always_comb begin
    for (int unsigned i = 0; i < DecisionWidth; i++) begin
      decision_pairs[i] = {decision_a_q[i], !decision_b_q[i]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      compare_pairs_q <= '{default: RailGood};
      decision_a_q    <= '0;
      decision_b_q    <= '0;
      fatal_q         <= 1'b0;
    end else begin
      compare_pairs_q <= compare_pairs_d;
      decision_a_q    <= decision_a;
      decision_b_q    <= decision_b;
      fatal_q         <= fatal_d;
    end
  end

  qtm_tworail_tree #(
      .Num(CompareBits)
  ) u_compare_tree (
      .rails_i(compare_pairs_q),
      .z_o    (compare_z)
  );

  qtm_tworail_tree #(
      .Num(DecisionWidth)
  ) u_decision_tree (
      .rails_i(decision_pairs),
      .z_o    (decision_z)
  );

  always_comb begin
    check_rails[0] = compare_z;
    check_rails[1] = decision_z;
  end

  assign check.rails = check_rails;
  assign check.fatal = fatal_q;

endmodule
