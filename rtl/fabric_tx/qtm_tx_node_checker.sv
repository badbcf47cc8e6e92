// Destination table assertions

module qtm_tx_node_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] hold_count_q,
    input logic b_push,
    input logic b_pop,
    input logic done_overflow,
    input logic [1:0] txq_reg_valid_q,
    input logic [2:0] done_push,
    input logic txq0_valid,
    input logic txq0_ready,
    input logic [SeqWidth-1:0] txq0_seq,
    input tx_req_t txq0_req,
    input logic txq1_valid,
    input logic txq1_ready,
    input logic [SeqWidth-1:0] txq1_seq,
    input tx_req_t txq1_req,
    input logic wr_valid_q,
    input logic [NodeWidth-1:0] wr_node_q,
    input logic [NodeWidth-1:0] b_node,
    input logic bypass_hit_q,
    input logic old_hit_q
);

  a_hold_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hold_count_q <= 2'd2) && !(b_push && (hold_count_q == 2'd2)) &&
      !(b_pop && (hold_count_q == 2'd0)));

  // The registered bypass hits match the write register and the one before it
  a_bypass_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_hit_q == (wr_valid_q && (wr_node_q == b_node)));

  a_old_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) old_hit_q == ($past(
      wr_valid_q
  ) && ($past(
      wr_node_q
  ) == b_node)));

  a_done_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_overflow);

  // Completions keep acceptance order: one port register at most, one completion a cycle
  a_one_port_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(txq_reg_valid_q));

  a_done_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(done_push));

  // Port queues hold their request until taken
  a_txq0_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (txq0_valid && !txq0_ready) |=> txq0_valid && $stable(
      txq0_seq
  ) && $stable(
      txq0_req
  ));

  a_txq1_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (txq1_valid && !txq1_ready) |=> txq1_valid && $stable(
      txq1_seq
  ) && $stable(
      txq1_req
  ));

endmodule
