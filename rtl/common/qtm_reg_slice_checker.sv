// Register slice assertions

module qtm_reg_slice_checker #(
    parameter int unsigned Width = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [Width-1:0] out_data_o
);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Hold a stalled output
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni &&
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("%m: output dropped or changed while stalled");

endmodule
