// Known handshake assertions

module qtm_known_checker #(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] signals
);

  // Every valid, ready and flag is known outside reset
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(signals))
  else $error("%m: unknown handshake or flag bits %b", signals);

endmodule
