// FIFO assertions

module qtm_fifo_checker #(
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic                  in_valid_i,
    input logic                  in_ready_o,
    input logic                  out_valid_o,
    input logic                  out_ready_i,
    input logic [CountWidth-1:0] count_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  // Never push when full
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (in_valid_i && in_ready_o) |-> (count_o != FullCount) || (out_valid_o && out_ready_i))
  else $error("%m: push into a full FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_o == FullCount) |-> !in_ready_o)
  else $error("%m: ready while full");

  // Never pop when empty
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (out_valid_o && out_ready_i) |-> (count_o != '0))
  else $error("%m: pop from an empty FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_o == '0) |-> !out_valid_o)
  else $error("%m: valid while empty");

  // Keep the count in range
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= FullCount)
  else $error("%m: count %0d past the depth", count_o);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Count one up or down per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni && !clear_i && (in_valid_i && in_ready_o) && !(out_valid_o && out_ready_i)
                   |=> count_o == $past(
      count_o
  ) + 1'b1)
  else $error("%m: push lost");

endmodule
