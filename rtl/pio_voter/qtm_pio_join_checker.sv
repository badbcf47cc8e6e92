// Join alignment assertions

module qtm_pio_join_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumSlices-1:0] joining,
    input logic commit_q,
    input logic marker_q,
    input logic hold,
    input logic [NumSlices-1:0] join_live,
    input logic [NumSlices-1:0] fail_req
);

  // The voter is held only for a slice that is joining
  a_hold_joining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> joining != '0);

  // A join commits or fails, never both, and only for the joining slice
  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(join_live != '0 && fail_req != '0));

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  a_live_joining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) && join_live != '0 |-> join_live == $past(
      joining
  ));

  // Commit and marker are never both pending, since the second one completes the join
  a_not_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_q && marker_q));

endmodule
