// Slice PIO assertions

module qtm_slice_pio_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic block_i,
    input logic pio_awvalid,
    input logic pio_awready,
    input logic pio_wready,
    input logic pio_arready,
    input logic pio_bvalid,
    input logic pio_bready,
    input logic [PioIdWidth-1:0] pio_bid,
    input logic [1:0] pio_bresp,
    input logic pio_rvalid,
    input logic pio_rready,
    input logic [PioIdWidth-1:0] pio_rid,
    input logic [PioDataWidth-1:0] pio_rdata,
    input logic [1:0] pio_rresp,
    input logic pio_rlast,
    input logic op_valid_o,
    input logic op_ready_i,
    input logic ready_agree,
    input pio_op_t op_o,
    input logic op_parity_o,
    input logic queue_in_ready,
    input logic queue_room,
    input logic hold_valid_q,
    input logic hold_done,
    input logic op_push,
    input logic queue_out_valid,
    input logic queue_pop,
    input logic track_in_valid,
    input logic track_in_ready,
    input logic parity_err_o
);

  // Nothing is accepted in reset or while blocked
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pio_awready && !pio_wready && !pio_arready);
  a_no_accept_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_i |-> !pio_awready && !pio_wready && !pio_arready && !pio_bvalid &&
                   !pio_rvalid && !op_valid_o);

  // Writes go first in a tie
  a_write_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pio_awvalid && pio_awready |-> !pio_arready);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Responses hold until taken
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block_i)
                   rst_ni && pio_bvalid && !pio_bready |=> pio_bvalid && $stable(
      {pio_bid, pio_bresp}
  ));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block_i)
                   rst_ni && pio_rvalid && !pio_rready |=> pio_rvalid && $stable(
      {pio_rid, pio_rdata, pio_rresp, pio_rlast}
  ));

  // The op carries its even parity
  a_op_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_o |-> (^op_o) == op_parity_o);

  // Queues neither overflow nor underflow
  a_queue_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_push |-> queue_in_ready);
  a_queue_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop |-> queue_out_valid);
  a_track_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_in_valid |-> track_in_ready);
  a_op_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && op_ready_i && ready_agree |-> queue_pop);
  // A full queue takes one more address, then refuses every channel
  a_full_takes_no_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !queue_room |-> !pio_wready);
  a_full_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !queue_room && hold_valid_q |-> !pio_awready && !pio_arready && !pio_wready);

  // The capture register frees itself in the cycle it passes its op on
  a_address_each_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !block_i && hold_done |-> pio_awready);

  a_no_parity_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !parity_err_o);

endmodule
