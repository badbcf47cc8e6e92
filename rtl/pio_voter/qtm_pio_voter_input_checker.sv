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
    input cfg_parity_t cfg_error_b,
    input logic tx_ready,
    input logic tx_ready_b,
    input logic local_ready,
    input logic local_ready_b,
    input logic rdval_ready,
    input logic rdval_ready_b,
    input logic [3:0] rsp_valid,
    input logic [3:0] rsp_odd,
    input logic done_valid,
    input logic done_odd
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

  // Both ready lines of each consumer agree
  a_tx_ready_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_ready == tx_ready_b);

  a_local_ready_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) local_ready == local_ready_b);

  a_rdval_ready_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rdval_ready == rdval_ready_b);

  // Every response, failure and allocation result arrives with good parity
  a_rsp_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsp_valid & rsp_odd) == '0);

  a_done_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> !done_odd);

endmodule
