// Join commit and marker alignment

module qtm_pio_join
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TimerWidth-1:0] skew_limit_i,
    input logic halt_i,

    // Ops the voter executes, with their code and the voter's phase
    input logic    decided_i,
    input pio_op_t decided_op_i,
    input logic    decided_b_i,
    input logic    decided_parity_i,
    input logic    phase_i,
    input logic    phase_n_i,
    output logic [1:0] decided_rail_o,

    // Markers from the slice ports
    input logic [NumSlices-1:0] marker_i,

    qtm_member_if.view member,
    output logic hold_o,
    output logic hold_b_o,
    output logic [NumSlices-1:0] join_live_o,
    qtm_voteout_if.src voteout
);

  localparam int unsigned WordLsb = $clog2(PioDataWidth / 8);

  typedef logic [TimerWidth-1:0] time_t;

  logic decided;
  logic joining;
  logic commit;
  logic marker;
  logic commit_q;
  logic marker_q;
  logic commit_d;
  logic marker_d;
  logic both;
  logic late;
  time_t apart_q;
  logic fail_q;
  logic [NumSlices-1:0] fail_mask_q;

  // A valid voted write to the join register commits
  // Only the flags and the address take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_join_write(input pio_op_t op);
    return op.write && !op.err && (op.addr[PioRegionLsb+:2] == PIO_REGION_LOCAL) &&
        (op.addr[PioRegionLsb-1:PioLocalWidth] == '0) &&
        (op.addr[PioLocalWidth-1:WordLsb] ==
         qtm_reg_pkg::LocRegJoin[PioLocalWidth-1:WordLsb]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the decided op before it can commit
  qtm_code_check #(
      .Width($bits(pio_op_t))
  ) u_decided_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .phase_n_i(phase_n_i),
      .valid_i  (decided_i),
      .valid_b_i(decided_b_i),
      .data_i   (decided_op_i),
      .parity_i (decided_parity_i),
      .valid_o  (decided),
      .rail_o   (decided_rail_o)
  );

  assign joining = member.joining != '0;
  assign commit = joining && decided && is_join_write(decided_op_i);
  assign marker = joining && ((marker_i & member.joining) != '0);

  assign commit_d = commit_q || commit;
  assign marker_d = marker_q || marker;
  assign both = commit_d && marker_d;

  // Count the cycles since the first of the two
  assign late = (commit_q != marker_q) && (apart_q >= skew_limit_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !joining || halt_i) begin
      commit_q <= 1'b0;
      marker_q <= 1'b0;
      apart_q  <= '0;
    end else if (both || late) begin
      commit_q <= 1'b0;
      marker_q <= 1'b0;
      apart_q  <= '0;
    end else begin
      commit_q <= commit_d;
      marker_q <= marker_d;
      apart_q  <= (commit_d || marker_d) ? apart_q + time_t'(1) : '0;
    end
  end

  // Hand the result to membership a cycle later
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      join_live_o <= '0;
      fail_q      <= 1'b0;
      fail_mask_q <= '0;
    end else begin
      join_live_o <= (both && joining && !halt_i) ? member.joining : '0;
      fail_q      <= late && joining && !halt_i && !both;
      fail_mask_q <= member.joining;
    end
  end

  // Hold the voter after the commit until the slice is live or dropped, so that its first
  // compared op is the live slices' first op after the commit
  logic pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !joining) begin
      pending_q <= 1'b0;
    end else if (commit) begin
      pending_q <= 1'b1;
    end
  end

  assign hold_o = pending_q && joining;

  // Hold the voter's second core from a second register
  logic pending_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !joining) begin
      pending_b_q <= 1'b0;
    end else if (commit) begin
      pending_b_q <= 1'b1;
    end
  end

  assign hold_b_o = pending_b_q && joining;

  assign voteout.req = fail_q ? fail_mask_q : '0;
  assign voteout.reason = '{default: VO_JOIN_FAIL};
  assign voteout.halt = 1'b0;

endmodule
