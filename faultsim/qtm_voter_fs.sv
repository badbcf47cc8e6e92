// Voter fault simulation boundary

module qtm_voter_fs
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration fields that the voter reads
    input logic cfg_enable_i,
    input logic cfg_allow_simplex_i,
    input logic [TimerWidth-1:0] cfg_skew_limit_i,
    input logic [TimerWidth-1:0] cfg_pio_read_timeout_i,

    // Hub halt and the join hold
    input logic halt_i,
    input logic join_hold_i,

    // Slice ops
    input  logic [NumSlices-1:0] slice_valid_i,
    input  pio_op_t [NumSlices-1:0] slice_op_i,
    input  logic [NumSlices-1:0] slice_parity_i,
    output logic [NumSlices-1:0] slice_ready_o,

    // Membership
    input logic [NumSlices-1:0] member_live_i,
    input logic [NumSlices-1:0] member_joining_i,
    input logic [NumSlices-1:0] member_probation_i,

    // Packet requests to the transmitters
    output logic tx_valid_o,
    output tx_req_t tx_req_o,
    output logic tx_pio_o,
    output logic tx_port_o,
    input logic tx_ready_i,
    input logic tx_done_valid_i,
    input logic [SeqWidth-1:0] tx_done_seq_i,
    input logic [TagWidth-1:0] tx_done_tag_i,

    // Hub registers
    output logic local_req_valid_o,
    output logic local_req_write_o,
    output logic [PioLocalWidth-1:0] local_req_addr_o,
    output logic [PioDataWidth-1:0] local_req_wdata_o,
    output logic [NumSlices-1:0][PioDataWidth-1:0] local_req_slice_wdata_o,
    output logic [PioStrbWidth-1:0] local_req_strb_o,
    input logic local_req_ready_i,
    input logic local_rsp_valid_i,
    input logic [PioDataWidth-1:0] local_rsp_rdata_i,
    input logic local_rsp_err_i,

    // Read values to the slices
    output logic rdval_valid_o,
    output inb_op_t rdval_op_o,
    input logic rdval_ready_i,

    // Read responses and failures, fabric first
    input logic [3:0] rsp_valid_i,
    input logic [3:0][NodeWidth-1:0] rsp_node_i,
    input logic [3:0][SeqWidth-1:0] rsp_seq_i,
    input logic [3:0][TagWidth-1:0] rsp_tag_i,
    input logic [3:0][LenWidth-1:0] rsp_len_i,
    input logic [3:0][PioDataWidth-1:0] rsp_data_i,
    input logic [3:0] rsp_err_i,

    // Vote-outs, events and the join
    output logic [NumSlices-1:0] voteout_req_o,
    output vo_reason_e [NumSlices-1:0] voteout_reason_o,
    output logic voteout_halt_o,
    output evt_t evt_o,
    output logic decided_o,
    output pio_op_t decided_op_o,

    // Self-check
    output logic freeze_o,
    output logic halt_o
);

  localparam int unsigned LocalCodeWidth = 1 + PioLocalWidth + PioDataWidth + PioStrbWidth;
  localparam int unsigned OutputRails = 2 * NumSlices + 3;

  cfg_t cfg;
  logic decided;
  pio_op_t decided_op;
  logic decided_b;
  logic decided_parity;
  logic phase;
  logic phase_n;
  logic [1:0] decided_rail;
  logic voteout_agree;
  logic [1:0] voteout_rail;
  cfg_parity_t cfg_parity;
  logic halt_b;
  logic join_hold_b;
  logic [NumSlices-1:0] slice_valid_b;
  logic [NumSlices-1:0] member_live_n;
  logic [NumSlices-1:0] member_probation_n;
  logic tx_valid_b;
  logic tx_parity;
  logic [1:0] tx_rail;
  logic tx_ready_b;
  logic local_req_ready_b;
  logic rdval_ready_b;
  logic tx_done_parity;
  logic [3:0] rsp_parity;
  logic local_valid_b;
  logic local_parity;
  logic [NumSlices-1:0] local_slice_parity;
  logic [NumSlices:0] local_code_valid;
  logic rdval_valid_b;
  logic rdval_parity;
  evt_t evt_b;
  logic evt_agree;
  logic [NumSlices-1:0] op_ready_b;
  logic [NumSlices-1:0] op_ready_agree;
  logic [OutputRails-1:0][1:0] output_rails;

  qtm_pio_op_if slice_op[NumSlices] ();
  qtm_tx_req_if tx_req ();
  qtm_local_if local_reg ();
  qtm_inb_op_if rdval_op ();
  qtm_rdrsp_if rsp[4] ();
  qtm_member_if member ();
  qtm_voteout_if voteout ();
  qtm_voteout_if voteout_b ();
  qtm_evt_if evt ();
  qtm_evt_if selfcheck_evt ();
  qtm_check_if #(.Rails(VoterRails)) check ();

  // Fill the configuration
  always_comb begin
    cfg                  = '0;
    cfg.enable           = cfg_enable_i;
    cfg.allow_simplex    = cfg_allow_simplex_i;
    cfg.skew_limit       = cfg_skew_limit_i;
    cfg.pio_read_timeout = cfg_pio_read_timeout_i;
  end

  // Build the second lines of the checked inputs from the recorded ones
  qtm_voter_fs_lines u_lines (
      .cfg_enable_i          (cfg_enable_i),
      .cfg_allow_simplex_i   (cfg_allow_simplex_i),
      .cfg_skew_limit_i      (cfg_skew_limit_i),
      .cfg_pio_read_timeout_i(cfg_pio_read_timeout_i),
      .halt_i                (halt_i),
      .join_hold_i           (join_hold_i),
      .slice_valid_i         (slice_valid_i),
      .member_live_i         (member_live_i),
      .member_probation_i    (member_probation_i),
      .tx_ready_i            (tx_ready_i),
      .local_req_ready_i     (local_req_ready_i),
      .rdval_ready_i         (rdval_ready_i),
      .tx_done_seq_i         (tx_done_seq_i),
      .tx_done_tag_i         (tx_done_tag_i),
      .rsp_node_i            (rsp_node_i),
      .rsp_seq_i             (rsp_seq_i),
      .rsp_tag_i             (rsp_tag_i),
      .rsp_len_i             (rsp_len_i),
      .rsp_data_i            (rsp_data_i),
      .rsp_err_i             (rsp_err_i),
      .cfg_parity_o          (cfg_parity),
      .halt_b_o              (halt_b),
      .join_hold_b_o         (join_hold_b),
      .slice_valid_b_o       (slice_valid_b),
      .member_live_n_o       (member_live_n),
      .member_probation_n_o  (member_probation_n),
      .tx_ready_b_o          (tx_ready_b),
      .local_req_ready_b_o   (local_req_ready_b),
      .rdval_ready_b_o       (rdval_ready_b),
      .tx_done_parity_o      (tx_done_parity),
      .rsp_parity_o          (rsp_parity)
  );

  // Connect the ports
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign slice_op[s].valid  = slice_valid_i[s];
    assign slice_op[s].valid_b = slice_valid_b[s];
    assign slice_op[s].op     = slice_op_i[s];
    assign slice_op[s].parity = slice_parity_i[s];
    assign slice_ready_o[s]   = slice_op[s].ready && op_ready_agree[s];
  end

  for (genvar r = 0; r < 4; r++) begin : g_rsp
    assign rsp[r].valid = rsp_valid_i[r];
    assign rsp[r].node  = rsp_node_i[r];
    assign rsp[r].seq   = rsp_seq_i[r];
    assign rsp[r].tag   = rsp_tag_i[r];
    assign rsp[r].len   = rsp_len_i[r];
    assign rsp[r].data  = rsp_data_i[r];
    assign rsp[r].err   = rsp_err_i[r];
    assign rsp[r].parity = rsp_parity[r];
  end

  assign member.live          = member_live_i;
  assign member.joining       = member_joining_i;
  assign member.probation     = member_probation_i;
  assign member.live_n        = member_live_n;
  assign member.probation_n   = member_probation_n;

  assign tx_req_o             = tx_req.req;
  assign tx_pio_o             = tx_req.pio;
  assign tx_port_o            = tx_req.port;
  assign tx_req.ready         = tx_ready_i;
  assign tx_req.done_valid    = tx_done_valid_i;
  assign tx_req.done_seq      = tx_done_seq_i;
  assign tx_req.done_tag      = tx_done_tag_i;

  assign local_req_valid_o       = &local_code_valid;
  assign local_req_write_o       = local_reg.req_write;
  assign local_req_addr_o        = local_reg.req_addr;
  assign local_req_wdata_o       = local_reg.req_wdata;
  assign local_req_slice_wdata_o = local_reg.req_slice_wdata;
  assign local_req_strb_o        = local_reg.req_strb;
  assign local_reg.req_ready     = local_req_ready_i;
  assign local_reg.rsp_valid     = local_rsp_valid_i;
  assign local_reg.rsp_rdata     = local_rsp_rdata_i;
  assign local_reg.rsp_err       = local_rsp_err_i;

  assign rdval_op_o     = rdval_op.op;
  assign rdval_op.ready = rdval_ready_i;

  assign voteout_req_o    = voteout_agree ? voteout.req : '0;
  assign voteout_reason_o = voteout.reason;
  assign voteout_halt_o   = voteout_agree && voteout.halt;
  always_comb begin
    evt_o       = evt.evt;
    evt_o.valid = evt.evt.valid && evt_agree;
  end

  qtm_pio_voter u_pio_voter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .cfg_parity_i(cfg_parity),
      .halt_i      (halt_i),
      .halt_b_i    (halt_b),
      .join_hold_i (join_hold_i),
      .join_hold_b_i(join_hold_b),
      .decided_o   (decided),
      .decided_op_o(decided_op),
      .decided_b_o (decided_b),
      .decided_parity_o(decided_parity),
      .phase_o     (phase),
      .phase_n_o   (phase_n),
      .slice0_op   (slice_op[0]),
      .slice1_op   (slice_op[1]),
      .slice2_op   (slice_op[2]),
      .tx_req      (tx_req),
      .tx_valid_b_o(tx_valid_b),
      .tx_parity_o (tx_parity),
      .local_reg   (local_reg),
      .local_valid_b_o(local_valid_b),
      .local_parity_o(local_parity),
      .local_slice_parity_o(local_slice_parity),
      .rdval_op    (rdval_op),
      .rdval_valid_b_o(rdval_valid_b),
      .rdval_parity_o(rdval_parity),
      .fabric_rsp  (rsp[0]),
      .fail0       (rsp[1]),
      .fail1       (rsp[2]),
      .fail2       (rsp[3]),
      .tx_ready_b_i(tx_ready_b),
      .tx_done_parity_i(tx_done_parity),
      .local_ready_b_i(local_req_ready_b),
      .rdval_ready_b_i(rdval_ready_b),
      .member      (member),
      .voteout     (voteout),
      .voteout_b   (voteout_b),
      .evt         (evt),
      .evt_b_o     (evt_b),
      .op_ready_b_o(op_ready_b),
      .check       (check)
  );

  // Check the decided op as the join logic does, which acts on the checked valid
  qtm_code_check #(
      .Width($bits(pio_op_t))
  ) u_decided_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .phase_n_i(phase_n),
      .valid_i  (decided),
      .valid_b_i(decided_b),
      .data_i   (decided_op),
      .parity_i (decided_parity),
      .valid_o  (decided_o),
      .rail_o   (decided_rail)
  );

  assign decided_op_o = decided_op;

  // Compare the vote-out with its second copy as membership does
  qtm_copy_check #(
      .Width(NumSlices + NumSlices * $bits(vo_reason_e) + 1)
  ) u_voteout_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .phase_n_i(phase_n),
      .a_i      ({voteout.req, voteout.reason, voteout.halt}),
      .b_i      ({voteout_b.req, voteout_b.reason, voteout_b.halt}),
      .agree_o  (voteout_agree),
      .rail_o   (voteout_rail)
  );

  // Check the packet request as the destination table does
  qtm_code_check #(
      .Width($bits(tx_req_t))
  ) u_tx_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .phase_n_i(phase_n),
      .valid_i  (tx_req.valid),
      .valid_b_i(tx_valid_b),
      .data_i   (tx_req.req),
      .parity_i (tx_parity),
      .valid_o  (tx_valid_o),
      .rail_o   (tx_rail)
  );

  // Check the register access as the register block does
  qtm_code_check #(
      .Width(LocalCodeWidth)
  ) u_local_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .phase_n_i(phase_n),
      .valid_i  (local_reg.req_valid),
      .valid_b_i(local_valid_b),
      .data_i   ({local_reg.req_write, local_reg.req_addr, local_reg.req_wdata,
                  local_reg.req_strb}),
      .parity_i (local_parity),
      .valid_o  (local_code_valid[NumSlices]),
      .rail_o   (output_rails[NumSlices])
  );

  for (genvar s = 0; s < NumSlices; s++) begin : g_local_check
    qtm_code_check #(
        .Width(PioDataWidth)
    ) u_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .phase_i  (phase),
        .phase_n_i(phase_n),
        .valid_i  (local_reg.req_valid),
        .valid_b_i(local_valid_b),
        .data_i   (local_reg.req_slice_wdata[s]),
        .parity_i (local_slice_parity[s]),
        .valid_o  (local_code_valid[s]),
        .rail_o   (output_rails[s])
    );
  end

  // Check the read value as the rendezvous unit does
  inb_op_t rdval_entry;

  assign rdval_entry = rdval_op.op;

  qtm_code_check #(
      .Width($bits(rdval_entry.data) + 1 + LenWidth)
  ) u_rdval_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .phase_n_i(phase_n),
      .valid_i  (rdval_op.valid),
      .valid_b_i(rdval_valid_b),
      .data_i   ({rdval_entry.data, rdval_entry.err, rdval_entry.len}),
      .parity_i (rdval_parity),
      .valid_o  (rdval_valid_o),
      .rail_o   (output_rails[NumSlices+1])
  );

  // Compare the event with its second copy as the register block does
  qtm_copy_check #(
      .Width($bits(evt_t))
  ) u_evt_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .phase_n_i(phase_n),
      .a_i      (evt.evt),
      .b_i      (evt_b),
      .agree_o  (evt_agree),
      .rail_o   (output_rails[NumSlices+2])
  );

  // Compare each op ready with its second copy as the slice ports do
  for (genvar s = 0; s < NumSlices; s++) begin : g_ready_check
    qtm_copy_check #(
        .Width(1)
    ) u_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .phase_i  (phase),
        .phase_n_i(phase_n),
        .a_i      (slice_op[s].ready),
        .b_i      (op_ready_b[s]),
        .agree_o  (op_ready_agree[s]),
        .rail_o   (output_rails[NumSlices+3+s])
    );
  end

  // Reduce the voter's own checks and those of its outputs
  qtm_selfcheck #(
      .NumFatal(1),
      .NumRails(VoterRails + 3 + OutputRails)
  ) u_selfcheck (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .fatal_i   (check.fatal),
      .rails_i   ({output_rails, tx_rail, voteout_rail, decided_rail, check.rails}),
      .halt_req_i(1'b0),
      .freeze_o  (freeze_o),
      .halt_o    (halt_o),
      .halt_b_o  (),
      .evt       (selfcheck_evt)
  );

endmodule
