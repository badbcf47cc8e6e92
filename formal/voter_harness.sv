// Voter majority harness

module qtm_pio_voter_harness
  import qtm_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       allow_simplex_i,
    input logic     [            1:0] skew_limit_i,
    input logic                       halt_i,
    input logic     [  NumSlices-1:0] live_init_i,
    input logic     [  NumSlices-1:0] probation_i,
    input logic     [  NumSlices-1:0] op_valid_i,
    input pio_op_t  [  NumSlices-1:0] op_i,
    input logic                       tx_ready_i,
    input logic                       local_ready_i,
    input logic                       local_rsp_valid_i,
    input logic                       rdval_ready_i,
    input logic     [            3:0] rsp_valid_i
);

  qtm_pio_op_if slice_op[NumSlices] ();
  qtm_tx_req_if tx_req ();
  qtm_local_if local_reg ();
  qtm_inb_op_if rdval_op ();
  qtm_rdrsp_if fabric_rsp ();
  qtm_rdrsp_if fail0 ();
  qtm_rdrsp_if fail1 ();
  qtm_rdrsp_if fail2 ();
  qtm_member_if member ();
  qtm_voteout_if voteout ();
  qtm_voteout_if voteout_b ();
  qtm_evt_if evt ();
  qtm_check_if #(.Rails(qtm_pio_voter_pkg::VoterRails)) check ();

  cfg_t cfg;
  logic decided;
  pio_op_t decided_op;

  // Short skew limit so that timeouts fall inside the bound
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.allow_simplex = allow_simplex_i;
    cfg.skew_limit = TimerWidth'(skew_limit_i) + TimerWidth'(1);
  end

  // Offer ops with correct parity
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign slice_op[s].valid = op_valid_i[s];
    assign slice_op[s].valid_b = op_valid_i[s];
    assign slice_op[s].op = op_i[s];
    assign slice_op[s].parity = ^op_i[s];
  end

  // Free answers from the rest of the hub
  assign tx_req.ready = tx_ready_i;
  assign tx_req.done_valid = 1'b0;
  assign tx_req.done_seq = '0;
  assign tx_req.done_tag = '0;
  assign local_reg.req_ready = local_ready_i;
  assign local_reg.rsp_valid = local_rsp_valid_i;
  assign local_reg.rsp_rdata = '0;
  assign local_reg.rsp_err = 1'b0;
  assign rdval_op.ready = rdval_ready_i;

  assign fabric_rsp.valid = rsp_valid_i[0];
  assign fabric_rsp.node = '0;
  assign fabric_rsp.seq = '0;
  assign fabric_rsp.tag = '0;
  assign fabric_rsp.len = LenWidth'(8);
  assign fabric_rsp.data = '0;
  assign fabric_rsp.err = 1'b0;
  assign fail0.valid = rsp_valid_i[1];
  assign fail0.node = '0;
  assign fail0.seq = '0;
  assign fail0.tag = '0;
  assign fail0.len = '0;
  assign fail0.data = '0;
  assign fail0.err = 1'b1;
  assign fail1.valid = rsp_valid_i[2];
  assign fail1.node = '0;
  assign fail1.seq = '0;
  assign fail1.tag = '0;
  assign fail1.len = '0;
  assign fail1.data = '0;
  assign fail1.err = 1'b1;
  assign fail2.valid = rsp_valid_i[3];
  assign fail2.node = '0;
  assign fail2.seq = '0;
  assign fail2.tag = '0;
  assign fail2.len = '0;
  assign fail2.data = '0;
  assign fail2.err = 1'b1;

  // Give each response and failure its parity
  assign fabric_rsp.parity = ^{fabric_rsp.node, fabric_rsp.seq, fabric_rsp.tag, fabric_rsp.len,
      fabric_rsp.data, fabric_rsp.err};
  assign fail0.parity = ^{fail0.seq, fail0.tag};
  assign fail1.parity = ^{fail1.seq, fail1.tag};
  assign fail2.parity = ^{fail2.seq, fail2.tag};

  // Membership takes every vote-out in the next cycle; no joins
  logic [NumSlices-1:0] live_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= live_init_i;
    end else begin
      live_q <= live_q & ~voteout.req;
    end
  end

  assign member.live = live_q;
  assign member.joining = '0;
  assign member.probation = probation_i;
  assign member.live_n = ~live_q;
  assign member.probation_n = ~probation_i;

  // Stored parity of the configuration, as the register block keeps it
  cfg_parity_t cfg_parity;

  assign cfg_parity.ctrl = ^{cfg.enable, cfg.allow_simplex};
  assign cfg_parity.skew_limit = ^cfg.skew_limit;
  assign cfg_parity.pio_read_timeout = ^cfg.pio_read_timeout;

  qtm_pio_voter u_voter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .cfg_parity_i(cfg_parity),
      .halt_i      (halt_i),
      .halt_b_i    (halt_i),
      .join_hold_i (1'b0),
      .join_hold_b_i(1'b0),
      .decided_o   (decided),
      .decided_op_o(decided_op),
      .slice0_op   (slice_op[0]),
      .slice1_op   (slice_op[1]),
      .slice2_op   (slice_op[2]),
      .tx_req      (tx_req),
      .local_reg   (local_reg),
      .rdval_op    (rdval_op),
      .fabric_rsp  (fabric_rsp),
      .fail0       (fail0),
      .fail1       (fail1),
      .fail2       (fail2),
      .tx_ready_b_i(tx_ready_i),
      .tx_done_parity_i(1'b0),
      .local_ready_b_i(local_ready_i),
      .rdval_ready_b_i(rdval_ready_i),
      .member      (member),
      .voteout     (voteout),
      .voteout_b   (voteout_b),
      .evt         (evt),
      .check       (check)
  );

  logic started_q = 1'b0;
  logic [NumSlices-1:0] probation_q;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    probation_q <= probation_i;
  end

  // Reset first; a live set that only falls and a probation vector that software holds.
  // Copies differ in the write and error flags, one address bit and one data bit, and
  // address slice memory.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (rst_ni);
    assume (live_init_i != '0);
    if (started_q) assume (probation_i == probation_q);
    for (int s = 0; s < NumSlices; s++) begin
      assume (op_i[s].id == '0);
      assume (op_i[s].size == 3'd3);
      assume (op_i[s].addr[PioRegionLsb+:2] == PIO_REGION_MEMORY);
      assume (op_i[s].addr[PioRegionLsb-1:4] == '0 && op_i[s].addr[2:0] == '0);
      assume (op_i[s].data[63:1] == '0);
      assume (op_i[s].strb == 8'h01);
    end
  end

  // Show that the bound reaches executed ops and vote-outs
  always_comb begin
    if (started_q) cover (decided);
    if (started_q) cover (decided && (live_q == 3'b111) && (op_i[0] != op_i[1]));
    if (started_q) cover (voteout.req != '0);
  end

endmodule
