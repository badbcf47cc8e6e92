// Access table assertions

module qtm_access_table_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic commit,
    input logic busy,
    input logic rd_req,
    input logic read_pending,
    input logic lookup_req,
    input logic lookup_ready,
    input logic lookup_fire,
    input logic commit_fire,
    input logic rsp_valid,
    input logic sweep_done
);

  // The register block waits for busy before the next commit or read-back
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> !busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req |-> !read_pending);

  // A lookup never shares the port with a write
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_req |-> lookup_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lookup_fire && commit_fire));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sweep_done |-> !lookup_ready);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Results follow their lookups by three cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && lookup_fire |-> ##3 rsp_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $past(rst_ni) && $past(rst_ni, 2) && $past(rst_ni, 3) && rsp_valid |->
                   $past(lookup_fire, 3));

endmodule
