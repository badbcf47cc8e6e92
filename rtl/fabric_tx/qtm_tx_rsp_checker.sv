// Read response table assertions

module qtm_tx_rsp_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic replay_req_valid,
    input logic replay_req_ready,
    input logic [TxEntryWidth-1:0] replay_req_entry,
    input logic replay_done_valid,
    input logic replay_done_mine,
    input logic done_hit,
    input logic load_waiting,
    input logic nr_take,
    input logic nr_valid,
    input logic job_take,
    input logic job_valid,
    input logic nr_moved,
    input logic cp_moved
);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Hold a replay request until it is taken
  a_replay_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (replay_req_valid && !replay_req_ready) |=> replay_req_valid && $stable(
      replay_req_entry
  ));

  // Every verdict for this table names an entry that asked for a replay
  a_done_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (replay_done_valid && replay_done_mine) |-> done_hit);

  // An entry that waits for its replay's answer is never given to a new packet
  a_wait_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_waiting);

  a_nr_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nr_take |-> nr_valid);

  a_job_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> job_valid);

  // An own response of a rebound destination never starts its slot read here
  a_moved_not_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> !nr_moved);

  // One whose slot read has begun is taken back in the cycle its rebind is seen
  a_moved_taken_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && cp_moved |=> !cp_moved);

endmodule
