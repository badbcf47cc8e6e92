// Voter output checked against its second copy

module qtm_copy_check #(
    parameter int unsigned Width = 8
) (
    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic phase_i,
    input logic phase_n_i,
    input logic [Width-1:0] a_i,
    input logic [Width-1:0] b_i,
    output logic agree_o,
    output logic [1:0] rail_o
);

  // One phase pair for an odd width, two of opposite value for an even one,
  // so that the tree takes an odd number of pairs that follow the phase
  localparam int unsigned PhasePairs = (Width % 2 == 1) ? 2 : 1;
  localparam int unsigned Pairs = Width + PhasePairs;

  logic [Pairs-1:0][1:0] pairs;

  // Compare the copies
  assign agree_o = a_i == b_i;

  // Pair each bit with its copy, inverted on both rails in odd cycles
  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      pairs[i] = {a_i[i] ^ phase_i, b_i[i] ^ phase_n_i};
    end
    pairs[Width] = {phase_i, phase_n_i};
    if (PhasePairs == 2) begin
      pairs[Pairs-1] = {phase_n_i, phase_i};
    end
  end

  qtm_tworail_tree #(
      .Num(Pairs)
  ) u_tree (
      .rails_i(pairs),
      .z_o    (rail_o)
  );

endmodule
