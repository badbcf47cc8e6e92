// Outstanding table assertions

module qtm_tx_table_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ent_state_e ent_state_q[TxEntries],
    input logic [TxEntryWidth:0] free_count_q,
    input logic np_load,
    input logic [TxEntryWidth-1:0] alloc_entry_q,
    input logic [TxEntries-1:0] expire_hits,
    input logic [TxEntries-1:0] ent_lane_q,
    input logic retry_overflow,
    input logic pipe_overflow,
    input logic upd_overflow,
    input logic evt_overflow,
    input logic c1_read_fail,
    input logic k2_fail_report,
    input logic dp_read_fail,
    input logic reap_read_fail,
    input logic ho_read_fail,
    input logic own_done_i,
    input logic [3:0] own_skip_q,
    input logic pipe_valid,
    input logic peer_done_i,
    input logic [3:0] peer_skip_q,
    input logic peer_pipe_valid,
    input logic peer_pipe_overflow,
    input logic sent_valid_i,
    input logic [TxEntryWidth-1:0] sent_entry_i,
    input logic np_valid_q,
    input logic [TxEntryWidth-1:0] np_entry,
    input ent_state_e ent_state_d[TxEntries],
    input logic [TxEntryWidth-1:0] alloc_entry_d,
    input logic [TxEntryWidth-1:0] c1_entry_q,
    input logic [TxEntries-1:0] c1_select_q,
    input logic c1_valid_q,
    input logic [3:0] c1_retries_q,
    input logic c1_other_q,
    input logic [3:0] c1_retries_now,
    input logic c1_other_now
);

  logic [TxEntries-1:0] free_now;
  logic [TxEntries-1:0] waiting_now;
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      free_now[i] = (ent_state_q[i] == EntFree);
      waiting_now[i] = (ent_state_q[i] == EntQueued) || (ent_state_q[i] == EntRetry);
    end
  end

  // Free count matches the entry states
  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_count_q == (TxEntryWidth + 1)'(unsigned'($countones(
      free_now
  ))));

  // A new packet takes a free entry
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) np_load |-> free_now[alloc_entry_q]);

  // The next allocation is the lowest entry free in the next cycle
  logic [TxEntryWidth-1:0] lowest_next_free;
  always_comb begin
    lowest_next_free = '0;
    for (int i = TxEntries - 1; i >= 0; i--) begin
      if (ent_state_d[i] == EntFree) begin
        lowest_next_free = TxEntryWidth'(i);
      end
    end
  end

  a_alloc_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_entry_d == lowest_next_free);

  // The action stage's one-hot select matches its entry
  a_c1_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c1_select_q == (TxEntries'(1) << c1_entry_q));

  a_c1_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c1_valid_q |-> (c1_retries_q == c1_retries_now) && (c1_other_q == c1_other_now));

  // At most one timer of each lane runs out in a cycle
  a_expire_lane0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(expire_hits & ~ent_lane_q));

  a_expire_lane1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(expire_hits & ent_lane_q));

  // No queue overflows
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(retry_overflow || pipe_overflow || peer_pipe_overflow || upd_overflow || evt_overflow));

  // One PIO read is pending at a time
  a_one_read_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {c1_read_fail, k2_fail_report, dp_read_fail, ho_read_fail, reap_read_fail}
  ));

  // Every last beat that is not skipped belongs to a tracked packet, and no more packets are
  // skipped than the link pipeline can hold
  a_own_done_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (own_done_i && (own_skip_q == '0)) |-> pipe_valid);

  a_peer_done_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (peer_done_i && (peer_skip_q == '0)) |-> peer_pipe_valid);

  a_skip_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (own_skip_q <= 4'd8) && (peer_skip_q <= 4'd8));

  // Only a queued or retried entry is sent
  a_sent_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_valid_i |-> waiting_now[sent_entry_i]);

  a_np_entry_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) np_valid_q |-> waiting_now[np_entry]);

endmodule
