// Arbiter assertions

module qtm_rr_arb_checker #(
    parameter int unsigned Num = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [Num-1:0] req_i,
    input logic [Num-1:0] gnt_o
);

  // Grant at most one, only a requester
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("%m: grant %b not one-hot", gnt_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("%m: grant %b without request %b", gnt_o, req_i);

  // Grant whenever anyone requests
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0))
  else $error("%m: request %b without grant", req_i);

endmodule
