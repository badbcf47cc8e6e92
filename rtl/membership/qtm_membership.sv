// Membership controller

module qtm_membership
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the enable and the policy bit are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    qtm_member_ctl_if.mbr ctl,
    qtm_voteout_if.dst from_voter,
    qtm_voteout_if.dst from_voter_b,
    input logic phase_i,
    input logic phase_n_i,
    output logic [1:0] voter_rail_o,
    qtm_voteout_if.dst from_cmp,
    qtm_voteout_if.dst from_slice0,
    qtm_voteout_if.dst from_slice1,
    qtm_voteout_if.dst from_slice2,
    qtm_voteout_if.dst from_repl,
    qtm_voteout_if.dst from_csr,
    qtm_voteout_if.dst from_join,
    input logic [NumSlices-1:0] join_set_i,
    input logic [NumSlices-1:0] join_live_i,
    qtm_member_if.owner member,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  // Requesters in the order that sets the recorded reason. A join failure comes last.
  localparam int unsigned SrcVoter = 0;
  localparam int unsigned SrcCmp = 1;
  localparam int unsigned SrcRepl = 2;
  localparam int unsigned SrcSlice0 = 3;
  localparam int unsigned SrcSlice1 = 4;
  localparam int unsigned SrcSlice2 = 5;
  localparam int unsigned SrcCsr = 6;
  localparam int unsigned SrcJoin = 7;
  localparam int unsigned NumSources = 8;
  localparam int unsigned NumCheckBits = 2 * NumSlices + 1;

  logic [NumSources-1:0][NumSlices-1:0] source_req;
  vo_reason_e [NumSources-1:0][NumSlices-1:0] source_reason;
  logic [NumSources-1:0] source_halt;

  logic [NumSlices-1:0] live_q;
  logic [NumSlices-1:0] joining_q;
  logic [NumSlices-1:0] joining_d;
  logic [NumSlices-1:0] join_dropped;
  logic [NumSlices-1:0] join_committed;
  logic join_start;
  logic [NumSlices-1:0] probation_q;
  logic [NumSlices-1:0] live_n_q;
  logic [NumSlices-1:0] probation_n_q;
  logic halt_q;
  logic state_parity_q;
  logic fatal_q;

  logic [NumSlices-1:0] live_base;
  logic [NumSlices-1:0] request;
  logic request_halt;
  vo_reason_e [NumSlices-1:0] request_reason;

  logic [NumSlices-1:0] live_a;
  logic [NumSlices-1:0] removed_a;
  logic halt_a;
  logic [NumSlices-1:0] live_b;
  logic [NumSlices-1:0] removed_b;
  logic halt_b;

  logic [NumSlices-1:0] live_d;
  logic [NumSlices-1:0] probation_d;
  logic halt_d;

  logic voter_agree;
  logic [NumCheckBits-1:0][1:0] check_pairs;
  logic [1:0] check_z;
  logic [1:0] rail_q;

  logic [NumSlices-1:0] pending_q;
  vo_reason_e [NumSlices-1:0] pending_reason_q;
  logic [NumSlices-1:0] pending_d;
  logic [NumSlices-1:0] report;
  evt_t evt_q;
  evt_t evt_d;

  // Check the voter's request against its second copy, and drop it on a difference
  qtm_copy_check #(
      .Width(NumSlices + NumSlices * $bits(vo_reason_e) + 1)
  ) u_voter_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .phase_n_i(phase_n_i),
      .a_i      ({from_voter.req, from_voter.reason, from_voter.halt}),
      .b_i      ({from_voter_b.req, from_voter_b.reason, from_voter_b.halt}),
      .agree_o  (voter_agree),
      .rail_o   (voter_rail_o)
  );

  // Gather the requesters
  assign source_req[SrcVoter]     = voter_agree ? from_voter.req : '0;
  assign source_req[SrcCmp]       = from_cmp.req;
  assign source_req[SrcRepl]      = from_repl.req;
  assign source_req[SrcSlice0]    = from_slice0.req;
  assign source_req[SrcSlice1]    = from_slice1.req;
  assign source_req[SrcSlice2]    = from_slice2.req;
  assign source_req[SrcCsr]       = from_csr.req;
  assign source_req[SrcJoin]      = from_join.req;
  assign source_reason[SrcVoter]  = from_voter.reason;
  assign source_reason[SrcCmp]    = from_cmp.reason;
  assign source_reason[SrcRepl]   = from_repl.reason;
  assign source_reason[SrcSlice0] = from_slice0.reason;
  assign source_reason[SrcSlice1] = from_slice1.reason;
  assign source_reason[SrcSlice2] = from_slice2.reason;
  assign source_reason[SrcCsr]    = from_csr.reason;
  assign source_reason[SrcJoin]   = from_join.reason;
  assign source_halt[SrcVoter]    = voter_agree && from_voter.halt;
  assign source_halt[SrcCmp]      = from_cmp.halt;
  assign source_halt[SrcRepl]     = from_repl.halt;
  assign source_halt[SrcSlice0]   = from_slice0.halt;
  assign source_halt[SrcSlice1]   = from_slice1.halt;
  assign source_halt[SrcSlice2]   = from_slice2.halt;
  assign source_halt[SrcCsr]      = from_csr.halt;
  assign source_halt[SrcJoin]     = from_join.halt;

  // Merge requests per slice, first requester's reason
  always_comb begin
    request        = '0;
    request_reason = '{default: VO_SOFTWARE};
    request_halt   = |source_halt;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned r = 0; r < NumSources; r++) begin
        if (source_req[r][s] && !request[s]) begin
          request[s]        = 1'b1;
          request_reason[s] = source_reason[r][s];
        end
      end
    end
  end

  // Take a software write only while disabled
  assign live_base = (ctl.live_we && !cfg_i.enable) ? ctl.live_wdata : live_q;

  // Compute the update twice and compare the copies on two rails
  qtm_member_update u_update_a (
      .live_i         (live_base),
      .allow_simplex_i(cfg_i.allow_simplex),
      .voteout_i      (request),
      .halt_i         (request_halt),
      .live_o         (live_a),
      .removed_o      (removed_a),
      .halt_o         (halt_a)
  );

  qtm_member_update u_update_b (
      .live_i         (live_base),
      .allow_simplex_i(cfg_i.allow_simplex),
      .voteout_i      (request),
      .halt_i         (request_halt),
      .live_o         (live_b),
      .removed_o      (removed_b),
      .halt_o         (halt_b)
  );

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      check_pairs[s]           = {live_a[s], !live_b[s]};
      check_pairs[NumSlices+s] = {removed_a[s], !removed_b[s]};
    end
    check_pairs[2*NumSlices] = {halt_a, !halt_b};
  end

  qtm_tworail_tree #(
      .Num(NumCheckBits)
  ) u_check_tree (
      .rails_i(check_pairs),
      .z_o    (check_z)
  );

  // Start one join at a time, for a slice that is out, in a running hub
  assign join_start = cfg_i.enable && !halt_q && $onehot(
      join_set_i
  ) && ((join_set_i & (live_q | joining_q)) == '0) && (joining_q == '0);

  // Drop a joining slice on any request, or make it live once its join commits
  assign join_dropped = joining_q & request;
  assign join_committed = joining_q & join_live_i & ~request & ~{NumSlices{halt_a}};

  always_comb begin
    joining_d = (joining_q & ~join_dropped & ~join_committed) | (join_start ? join_set_i : '0);
    if (halt_q) begin
      joining_d = '0;
    end
  end

  // Register the state
  assign live_d      = live_a | join_committed;
  assign probation_d = ctl.probation_we ? ctl.probation_wdata : probation_q;
  assign halt_d      = halt_q || halt_a;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q         <= '0;
      joining_q      <= '0;
      probation_q    <= '0;
      halt_q         <= 1'b0;
      state_parity_q <= 1'b0;
      rail_q         <= 2'b01;
      fatal_q        <= 1'b0;
    end else begin
      live_q         <= live_d;
      joining_q      <= joining_d;
      probation_q    <= probation_d;
      halt_q         <= halt_d;
      state_parity_q <= ^{live_d, joining_d, probation_d, halt_d};
      rail_q         <= check_z;
      fatal_q        <= ^{live_q, joining_q, probation_q, halt_q, state_parity_q};
    end
  end

  assign member.live      = rst_ni ? live_q : '0;
  assign member.joining   = rst_ni ? joining_q : '0;
  assign member.probation = rst_ni ? probation_q : '0;

  // Keep the masks' complements in registers of their own, the live mask's
  // from the second update copy, so that the voter's second core has its own
  // lines
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_n_q      <= '1;
      probation_n_q <= '1;
    end else begin
      live_n_q      <= ~(live_b | join_committed);
      probation_n_q <= ~probation_d;
    end
  end

  assign member.live_n      = rst_ni ? live_n_q : '1;
  assign member.probation_n = rst_ni ? probation_n_q : '1;
  assign ctl.halt_req       = rst_ni && halt_q;
  assign check.rails        = rail_q;
  assign check.fatal        = fatal_q;

  // Report vote-outs one per cycle, lowest slice first
  always_comb begin
    report = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (pending_q[s] && !(|report)) begin
        report[s] = 1'b1;
      end
    end
    pending_d = (pending_q & ~report) | removed_a | join_dropped;
    evt_d = '0;
    if (|report) begin
      evt_d.valid = 1'b1;
      evt_d.code = EVT_VOTE_OUT;
      evt_d.info[NumSlices-1:0] = report;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        if (report[s]) begin
          evt_d.info[6:4] = pending_reason_q[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      evt_q     <= '0;
    end else begin
      pending_q <= pending_d;
      evt_q     <= evt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (removed_a[s] || join_dropped[s]) begin
        pending_reason_q[s] <= request_reason[s];
      end
    end
  end

  assign evt.evt = rst_ni ? evt_q : '0;

endmodule
