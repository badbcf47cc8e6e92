// Checked voter output assertions

module qtm_code_check_checker #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic check_enable,
    input logic valid_i,
    input logic valid_b_i,
    input logic [Width-1:0] data_i,
    input logic parity_i
);

  // Both copies agree on the valid
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) valid_i == valid_b_i)
  else $error("%m: the two valid lines differ");

  // A valid value carries a good code
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable) valid_i |-> (^{data_i, parity_i}) == 1'b0)
  else $error("%m: bad code on a valid value");

endmodule
