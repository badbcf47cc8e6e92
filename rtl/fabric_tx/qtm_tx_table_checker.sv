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
    input logic [TxEntries-1:0] timer_due,
    input logic [TxEntries-1:0] round_hits,
    input logic [TxEntries-1:0] resend_pending,
    input logic [TxEntries-1:0] ent_parked,
    input logic [TxEntries-1:0] ent_first,
    input logic [TxEntries-1:0] ent_rsp,
    input logic [TxEntries-1:0] in_np,
    input logic [NewPackets-1:0] np_loaded,
    input logic [TxEntryWidth-1:0] np_held_entry[NewPackets],
    input logic [TxEntries-1:0] ent_prior[TxEntries],
    input logic ent_fail_q[TxEntries],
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
    input logic sent_committed,
    input logic [TxEntryWidth-1:0] sent_entry_i,
    input logic peer_sent_valid,
    input logic peer_sent_drop,
    input logic [TxEntryWidth-1:0] peer_sent_entry,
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
    input logic c1_other_now,
    input logic c1_go,
    input logic k2_apply,
    input logic [TxEntryWidth-1:0] k2_entry
);

  logic [TxEntries-1:0] free_now;
  logic [TxEntries-1:0] waiting_now;
  logic [TxEntries-1:0] queued_now;
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      free_now[i] = (ent_state_q[i] == EntFree);
      queued_now[i] = (ent_state_q[i] == EntQueued);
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

  // The action stage never decides an entry in the cycle an ACK is applied to it
  a_c1_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c1_go |-> !(k2_apply && (k2_entry == c1_entry_q)))
  else $error("%m: action taken on entry %0d in the cycle an ACK was applied to it",
              $sampled(c1_entry_q));

  // One packet is queued a cycle, a resend whose timer ran out or a parked first send
  a_round_push_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(round_hits));

  a_round_push_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (round_hits & ~(timer_due | ent_parked)) == '0);

  // A parked entry waits for its first send
  a_parked_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ent_parked & ~queued_now) == '0);

  // A resend is queued only behind every older packet of its destination, and a parked first
  // send only once every older packet of its destination has been sent, or for a read response,
  // has passed the registers that it could overtake
  logic [TxEntries-1:0] push_behind;
  always_comb begin
    push_behind = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      for (int unsigned j = 0; j < TxEntries; j++) begin
        if (round_hits[i] && timer_due[i] && ent_prior[i][j] && (ent_state_q[j] != EntFree) &&
            !ent_fail_q[j] && !resend_pending[j]) begin
          push_behind[j] = 1'b1;
        end
        if (round_hits[i] && ent_parked[i] && !ent_rsp[i] && !ent_fail_q[i] && ent_prior[i][j] &&
            (ent_state_q[j] != EntFree) && !ent_fail_q[j] && ((ent_state_q[j] != EntSent) ||
            timer_due[j] || resend_pending[j])) begin
          push_behind[j] = 1'b1;
        end
        if (round_hits[i] && ent_parked[i] && ent_rsp[i] && !ent_fail_q[i] && ent_prior[i][j] &&
            (ent_state_q[j] != EntFree) && !ent_fail_q[j] && (timer_due[j] || ent_parked[j] ||
            in_np[j] || (resend_pending[j] && !ent_first[j]) ||
            ((ent_state_q[j] == EntRetry) && !resend_pending[j]))) begin
          push_behind[j] = 1'b1;
        end
      end
    end
  end

  a_round_oldest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_behind == '0);

  // Packets to one destination leave in sequence order: no packet is sent while an older packet
  // of its destination is parked, and no new packet is sent while an older one is queued to be
  // sent again. A timer that runs out while a packet is already on its way to the link does not
  // hold that packet, nor does a round that starts after a response's slot read has begun.
  logic [TxEntries-1:0] sent_behind;
  always_comb begin
    for (int unsigned j = 0; j < TxEntries; j++) begin
      sent_behind[j] = sent_valid_i && ent_prior[sent_entry_i][j] && (ent_parked[j] ||
          (resend_pending[j] && !resend_pending[sent_entry_i] && !sent_committed));
    end
  end

  a_dst_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_behind == '0);

  // The order logic sees exactly the entries held in loaded new packet registers
  logic [TxEntries-1:0] held_in_np;
  always_comb begin
    held_in_np = '0;
    for (int unsigned n = 0; n < NewPackets; n++) begin
      if (np_loaded[n]) begin
        held_in_np[np_held_entry[n]] = 1'b1;
      end
    end
  end

  a_in_np :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_np == held_in_np);

  // Entries of one destination are ordered one way only
  logic [TxEntries-1:0] prior_pairs;
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      prior_pairs[i] = 1'b0;
      for (int unsigned j = 0; j < TxEntries; j++) begin
        if ((ent_state_q[i] != EntFree) && (ent_state_q[j] != EntFree) && ent_prior[i][j] &&
            ent_prior[j][i]) begin
          prior_pairs[i] = 1'b1;
        end
      end
    end
  end

  a_prior_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prior_pairs == '0);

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

  // No packet of this table is scheduled on either port after its destination failed. The peer
  // reports its schedule a cycle later, so its report is checked against the flags of the cycle
  // before.
  logic [TxEntries-1:0] fail_now;
  logic [TxEntries-1:0] fail_before_q;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      fail_now[i] = ent_fail_q[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_before_q <= '0;
    end else begin
      fail_before_q <= fail_now;
    end
  end

  a_sent_not_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_valid_i |-> !fail_now[sent_entry_i])
  else $error("%m: entry %0d scheduled after its destination failed", $sampled(sent_entry_i));

  a_peer_sent_not_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (peer_sent_valid && !peer_sent_drop) |-> !fail_before_q[peer_sent_entry])
  else $error("%m: entry %0d scheduled on the peer port after its destination failed",
              $sampled(peer_sent_entry));

endmodule
