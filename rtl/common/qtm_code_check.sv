// Checked voter output

module qtm_code_check #(
    parameter int unsigned Width = 8
) (
    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic phase_i,
    input logic phase_n_i,
    input logic valid_i,
    input logic valid_b_i,
    input logic [Width-1:0] data_i,
    input logic parity_i,
    output logic valid_o,
    output logic [1:0] rail_o
);

  localparam int unsigned Pairs = 3;

  logic data_parity;
  logic code_good;
  logic [Pairs-1:0][1:0] pairs;

  // Check the code
  assign data_parity = ^data_i;
  assign code_good = data_parity == parity_i;

  // Drop a value whose code or valid pair is bad
  assign valid_o = valid_i && valid_b_i && code_good;

  // Both pairs follow the phase, and a third pair from the phase registers
  // keeps the count odd, so that the output pair toggles while the data is
  // steady and a stuck check output shows within one cycle
  always_comb begin
    pairs[0] = valid_i ? {data_parity ^ phase_i, parity_i ^ phase_n_i} : {phase_i, phase_n_i};
    pairs[1] = {valid_i ^ phase_i, valid_b_i ^ phase_n_i};
    pairs[2] = {phase_i, phase_n_i};
  end

  qtm_tworail_tree #(
      .Num(Pairs)
  ) u_tree (
      .rails_i(pairs),
      .z_o    (rail_o)
  );

endmodule
