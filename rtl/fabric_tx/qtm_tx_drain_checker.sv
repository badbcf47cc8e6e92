// Read response drain assertions

module qtm_tx_drain_checker
  import qtm_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid,
    input logic req_ready,
    input logic [BufAddrWidth-1:0] req_addr,
    input logic rsp_valid,
    input logic flight_read,
    input logic [$clog2(Depth+1)-1:0] count_q,
    input logic [$clog2(Depth+1)-1:0] held_q,
    input logic pop,
    input logic start,
    input logic busy,
    input logic job_take,
    input logic rd_active,
    input logic cancel,
    input logic newest_started,
    input logic free_release,
    input logic free_wait
);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Hold a buffer read until it is granted
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (req_valid && !req_ready) |=> req_valid && $stable(
      req_addr
  ));

  // Data returns exactly for the reads issued, and always finds room
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid == flight_read);

  a_words_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(held_q) <= Depth) && (count_q <= held_q));

  a_pop_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> (count_q != '0));

  // A packet starts only at a boundary, and a job only once the last one is read
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !busy);

  a_take_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> !rd_active);

  // A cancel takes back only a job whose packet has not started
  a_cancel_unstarted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cancel |-> !newest_started && !start && !job_take);

  // Release only a free that waits, so that a moved free is never given out twice
  a_release_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_release |-> free_wait);

endmodule
