// PIO voter input assertions

module qtm_pio_voter_input_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumSlices-1:0] valid,
    input logic [NumSlices-1:0] valid_b,
    input logic [NumSlices-1:0] live,
    input logic [NumSlices-1:0] live_n,
    input logic [NumSlices-1:0] probation,
    input logic [NumSlices-1:0] probation_n,
    input logic halt,
    input logic halt_b,
    input logic join_hold,
    input logic join_hold_b,
    input cfg_parity_t cfg_error_a,
    input cfg_parity_t cfg_error_b
);

  // Both lines of every checked input agree
  a_valid_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid == valid_b);

  a_live_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live == ~live_n);

  a_probation_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probation == ~probation_n);

  a_halt_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt == halt_b);

  a_join_hold_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_hold == join_hold_b);

  // Both checks of the configuration's parity agree, also on a parity error
  a_cfg_checks_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_error_a == cfg_error_b);

endmodule
