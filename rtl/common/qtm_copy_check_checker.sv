// Voter output copy assertions

module qtm_copy_check_checker #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic check_enable,
    input logic [Width-1:0] a_i,
    input logic [Width-1:0] b_i
);

  // Both copies agree
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) a_i == b_i)
  else $error("%m: the two copies differ");

endmodule
