// Staging merge assertions

module qtm_rx_stage_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid,
    input logic req_ready,
    input logic [8:0] req_addr,
    input logic [255:0] req_wdata,
    input logic [1:0] slot_take,
    input logic [1:0] pre_valid,
    input logic alloc_valid,
    input logic alloc_ready,
    input logic [1:0] free_valid,
    input logic [1:0] free_ready
);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // The write request holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni &&
                   req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_wdata
  ));

  // Slots are taken only where one is held, and never more than one each
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_take & ~pre_valid) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid && alloc_ready |-> pre_valid != 2'b11);

  // One release a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_ready != 2'b11);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_ready & ~free_valid) == '0);

endmodule
