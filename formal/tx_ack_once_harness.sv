// ACK retirement harness

module qtm_tx_ack_once_harness
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ACKs from both receivers
    input logic                   ack0_valid_i,
    input logic [  NodeWidth-1:0] ack0_node_i,
    input logic [   SeqWidth-1:0] ack0_seq_i,
    input logic [   IncWidth-1:0] ack0_inc_i,
    input logic [   TagWidth-1:0] ack0_tag_i,
    input ack_status_e            ack0_status_i,
    input logic                   ack1_valid_i,
    input logic [  NodeWidth-1:0] ack1_node_i,
    input logic [   SeqWidth-1:0] ack1_seq_i,
    input logic [   IncWidth-1:0] ack1_inc_i,
    input logic [   TagWidth-1:0] ack1_tag_i,
    input ack_status_e            ack1_status_i,
    input logic                   room_i,

    // Sends, drops and timeouts
    input logic                    own_sent_i,
    input logic [TxEntryWidth-1:0] own_sent_entry_i,
    input logic                    handoff_sent_i,
    input logic [TxEntryWidth-1:0] handoff_sent_entry_i,
    input logic                    rt_drop_i,
    input logic [TxEntryWidth-1:0] rt_drop_entry_i,
    input logic                    np_drop_i,
    input logic [TxEntryWidth-1:0] np_drop_entry_i,
    input logic [   TxEntries-1:0] rsp_drop_i,
    input logic [   TxEntries-1:0] expire_i,
    input logic                    relay_i,
    input logic [TxEntryWidth-1:0] relay_entry_i,
    input logic                    moved_i,
    input logic [TxEntryWidth-1:0] moved_entry_i,

    // Failed packets
    input logic                    queued_fail_i,
    input logic [TxEntryWidth-1:0] queued_fail_entry_i,
    input logic                    handoff_fail_i,
    input logic [TxEntryWidth-1:0] handoff_fail_entry_i,

    // Action stage inputs
    input logic [             3:0] same_port_retries_i,
    input logic [             3:0] other_port_retries_i,
    input logic                    own_down_i,
    input logic                    ho_busy_i,
    input logic                    rt_busy_i,
    input logic                    retry_valid_i,
    input logic [TxEntryWidth-1:0] retry_head_i,
    input logic                    head_blocked_i,
    input logic                    resend_valid_i,
    input logic [TxEntryWidth-1:0] resend_head_i,
    input logic                    rsp_i,
    input logic                    hold_i,
    input logic                    done_i,
    input logic                    peer_i,
    input logic                    rq_busy_i,
    input logic                    moved_onlink_i,
    input logic                    requeue_ready_i,
    input logic [   TxEntries-1:0] ent_first_i,
    input pkt_type_e               ptype_i,

    // New packet
    input logic                  load_i,
    input logic [NodeWidth-1:0]  load_dst_i,
    input pkt_type_e             load_type_i,
    input logic [ SeqWidth-1:0]  load_seq_i,
    input logic [ IncWidth-1:0]  load_inc_i,
    input logic                  load_sync_i,
    input logic                  load_pio_i,
    input logic                  load_fails_i,
    input logic                  load_relay_i,
    input logic                  load_move_i,

    // Destination notices and updates
    input logic                 notice_i,
    input logic [NodeWidth-1:0] notice_node_i,
    input logic                 notice_rebind_i,
    input logic                 notice_port_i,
    input logic                 own_upd_i,
    input logic [          1:0] own_upd_op_i,
    input logic [NodeWidth-1:0] own_upd_node_i,
    input logic                 own_upd_port_i,
    input logic                 peer_upd_i,
    input logic [          1:0] peer_upd_op_i,
    input logic [NodeWidth-1:0] peer_upd_node_i,
    input logic                 peer_upd_port_i
);

  // Entry fields
  ent_state_e ent_state[TxEntries];
  logic [NodeWidth-1:0] ent_dst[TxEntries];
  logic [SeqWidth-1:0] ent_seq[TxEntries];
  logic [IncWidth-1:0] ent_inc[TxEntries];
  logic ent_par[TxEntries];
  logic ent_sync[TxEntries];
  logic ent_pio[TxEntries];
  logic ent_read[TxEntries];
  logic ent_other[TxEntries];
  logic [3:0] ent_retries[TxEntries];
  logic ent_acked[TxEntries];
  logic ent_fail[TxEntries];
  logic ent_move[TxEntries];
  logic [TxEntries-1:0] ent_lane;
  logic [TxEntries-1:0] ent_relay;

  // Retirement and action results
  logic ack_apply;
  logic ack_ok;
  logic ack_sent;
  logic [TxEntryWidth-1:0] ack_entry;
  logic [TxEntries-1:0] ack_ahead;
  logic reap_go;
  logic [TxEntryWidth-1:0] reap_entry;
  logic [TxEntries-1:0] own_sent_now;
  logic [TxEntries-1:0] peer_sent_now;
  logic [TxEntries-1:0] drop_now;
  logic [TxEntryWidth-1:0] alloc_entry;
  logic [TxEntryWidth:0] free_count;
  logic action_go;
  action_e action;
  logic [TxEntryWidth-1:0] action_entry;
  logic [TxEntries-1:0] action_select;
  logic action_free;
  logic action_to_other;
  logic action_handoff;
  logic action_retry_load;
  logic action_replay;

  qtm_ack_rx_if ack_in0 ();
  qtm_ack_rx_if ack_in1 ();

  assign ack_in0.valid = ack0_valid_i;
  assign ack_in0.node = ack0_node_i;
  assign ack_in0.seq = ack0_seq_i;
  assign ack_in0.inc = ack0_inc_i;
  assign ack_in0.tag = ack0_tag_i;
  assign ack_in0.status = ack0_status_i;
  assign ack_in1.valid = ack1_valid_i;
  assign ack_in1.node = ack1_node_i;
  assign ack_in1.seq = ack1_seq_i;
  assign ack_in1.inc = ack1_inc_i;
  assign ack_in1.tag = ack1_tag_i;
  assign ack_in1.status = ack1_status_i;

  // Wire the stages as the table does
  qtm_tx_retire u_retire (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ack_in0             (ack_in0),
      .ack_in1             (ack_in1),
      .room_i              (room_i),
      .ent_state_i         (ent_state),
      .ent_dst_i           (ent_dst),
      .ent_seq_i           (ent_seq),
      .ent_inc_i           (ent_inc),
      .ent_par_i           (ent_par),
      .ent_acked_i         (ent_acked),
      .ent_fail_i          (ent_fail),
      .ent_sync_i          (ent_sync),
      .ent_pio_i           (ent_pio),
      .ent_read_i          (ent_read),
      .ent_lane_i          (ent_lane),
      .own_sent_i          (own_sent_i),
      .own_sent_entry_i    (own_sent_entry_i),
      .handoff_sent_i      (handoff_sent_i),
      .handoff_sent_entry_i(handoff_sent_entry_i),
      .handoff_sent_drop_i (1'b0),
      .handoff_done_i      (1'b0),
      .handoff_done_entry_i('0),
      .rt_drop_i           (rt_drop_i),
      .rt_drop_entry_i     (rt_drop_entry_i),
      .np_drop_i           (np_drop_i),
      .np_drop_entry_i     (np_drop_entry_i),
      .rsp_drop_i          (rsp_drop_i),
      .pipe_pop_i          (1'b0),
      .pipe_live_i         (1'b0),
      .pipe_head_i         ('0),
      .relay_go_i          (relay_i),
      .load_i              (load_i),
      .queued_free_i       (queued_fail_i),
      .queued_entry_i      (queued_fail_entry_i),
      .action_free_i       (action_free || handoff_fail_i),
      .action_entry_i      (action_free ? action_entry : handoff_fail_entry_i),
      .failover_i          (action_go && (action == ActFailover)),
      .ack_apply_o         (ack_apply),
      .ack_ok_o            (ack_ok),
      .ack_sent_o          (ack_sent),
      .ack_entry_o         (ack_entry),
      .ack_ahead_o         (ack_ahead),
      .ack_upd_o           (),
      .ack_upd_rec_o       (),
      .ack_evt_o           (),
      .ack_evt_rec_o       (),
      .ack_fail_report_o   (),
      .ack_overflow_o      (),
      .ack_parity_err_o    (),
      .reap_go_o           (reap_go),
      .reap_entry_o        (reap_entry),
      .reap_read_fail_o    (),
      .own_sent_o          (own_sent_now),
      .peer_sent_o         (peer_sent_now),
      .drop_o              (drop_now),
      .arm_o               (),
      .alloc_entry_o       (alloc_entry),
      .alloc_entry_next_o  (),
      .free_count_o        (free_count)
  );

  qtm_tx_entries u_entries (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .own_sent_i          (own_sent_now),
      .peer_sent_i         (peer_sent_now),
      .drop_i              (drop_now),
      .expire_i            (expire_i),
      .relay_i             (relay_i),
      .relay_entry_i       (relay_entry_i),
      .moved_i             (moved_i),
      .moved_entry_i       (moved_entry_i),
      .ack_apply_i         (ack_apply),
      .ack_sent_i          (ack_sent),
      .ack_ok_i            (ack_ok),
      .ack_entry_i         (ack_entry),
      .action_go_i         (action_go),
      .action_i            (action),
      .action_select_i     (action_select),
      .action_to_other_i   (action_to_other),
      .action_free_i       (action_free),
      .queued_fail_i       (queued_fail_i),
      .queued_fail_entry_i (queued_fail_entry_i),
      .handoff_fail_i      (handoff_fail_i),
      .handoff_fail_entry_i(handoff_fail_entry_i),
      .reap_i              (reap_go),
      .reap_entry_i        (reap_entry),
      .load_i              (load_i),
      .load_entry_i        (alloc_entry),
      .load_dst_i          (load_dst_i),
      .load_type_i         (load_type_i),
      .load_seq_i          (load_seq_i),
      .load_inc_i          (load_inc_i),
      .load_sync_i         (load_sync_i),
      .load_pio_i          (load_pio_i),
      .load_fails_i        (load_fails_i),
      .load_relay_i        (load_relay_i),
      .load_move_i         (load_move_i),
      .notice_i            (notice_i),
      .notice_node_i       (notice_node_i),
      .notice_rebind_i     (notice_rebind_i),
      .notice_port_i       (notice_port_i),
      .own_upd_i           (own_upd_i),
      .own_upd_op_i        (own_upd_op_i),
      .own_upd_node_i      (own_upd_node_i),
      .own_upd_port_i      (own_upd_port_i),
      .peer_upd_i          (peer_upd_i),
      .peer_upd_op_i       (peer_upd_op_i),
      .peer_upd_node_i     (peer_upd_node_i),
      .peer_upd_port_i     (peer_upd_port_i),
      .ent_state_o         (ent_state),
      .ent_state_next_o    (),
      .ent_dst_o           (ent_dst),
      .ent_seq_o           (ent_seq),
      .ent_inc_o           (ent_inc),
      .ent_par_o           (ent_par),
      .ent_sync_o          (ent_sync),
      .ent_pio_o           (ent_pio),
      .ent_read_o          (ent_read),
      .ent_type_o          (),
      .ent_other_o         (ent_other),
      .ent_retries_o       (ent_retries),
      .ent_acked_o         (ent_acked),
      .ent_fail_o          (ent_fail),
      .ent_move_o          (ent_move),
      .ent_lane_o          (ent_lane),
      .ent_relay_o         (ent_relay),
      .ent_gen_o           ()
  );

  qtm_tx_action u_action (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .same_port_retries_i (same_port_retries_i),
      .other_port_retries_i(other_port_retries_i),
      .own_down_i          (own_down_i),
      .room_i              (room_i),
      .ack_ahead_i         (ack_ahead),
      .ho_busy_i           (ho_busy_i),
      .rt_busy_i           (rt_busy_i),
      .retry_valid_i       (retry_valid_i),
      .retry_head_i        (retry_head_i),
      .head_blocked_i      (head_blocked_i),
      .retry_pop_o         (),
      .resend_valid_i      (resend_valid_i),
      .resend_head_i       (resend_head_i),
      .resend_pop_o        (),
      .pop_o               (),
      .pop_entry_o         (),
      .rsp_i               (rsp_i),
      .hold_i              (hold_i),
      .done_i              (done_i),
      .peer_i              (peer_i),
      .rq_busy_i           (rq_busy_i),
      .moved_onlink_i      (moved_onlink_i),
      .requeue_ready_i     (requeue_ready_i),
      .requeue_o           (),
      .ent_dst_i           (ent_dst),
      .ent_seq_i           (ent_seq),
      .ent_inc_i           (ent_inc),
      .ent_acked_i         (ent_acked),
      .ent_fail_i          (ent_fail),
      .ent_move_i          (ent_move),
      .ent_sync_i          (ent_sync),
      .ent_pio_i           (ent_pio),
      .ent_read_i          (ent_read),
      .ent_retries_i       (ent_retries),
      .ent_other_i         (ent_other),
      .ent_relay_i         (ent_relay),
      .ent_first_i         (ent_first_i),
      .ptype_i             (ptype_i),
      .valid_o             (),
      .entry_o             (action_entry),
      .select_o            (action_select),
      .retries_o           (),
      .other_o             (),
      .dst_o               (),
      .seq_o               (),
      .inc_o               (),
      .sync_o              (),
      .pio_o               (),
      .read_o              (),
      .go_o                (action_go),
      .action_o            (action),
      .free_o              (action_free),
      .upd_o               (),
      .upd_rec_o           (),
      .evt_o               (),
      .evt_rec_o           (),
      .fail_report_o       (),
      .handoff_o           (action_handoff),
      .to_other_o          (action_to_other),
      .retry_load_o        (action_retry_load),
      .replay_o            (action_replay)
  );

  // Gather the frees and the other events of each entry
  logic [TxEntries-1:0] freed;
  logic [TxEntries-1:0] touched;
  logic [TxEntries-1:0] held;
  logic [TxEntries-1:0] applied;
  logic [TxEntries-1:0] loaded;
  logic overlap;

  always_comb begin
    overlap = 1'b0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      logic [2:0] ways;
      ways = 3'(ack_apply && ack_sent && (ack_entry == TxEntryWidth'(i))) +
          3'(queued_fail_i && (queued_fail_entry_i == TxEntryWidth'(i))) +
          3'(action_free && action_select[i]) +
          3'(handoff_fail_i && (handoff_fail_entry_i == TxEntryWidth'(i))) +
          3'(reap_go && (reap_entry == TxEntryWidth'(i)));
      freed[i] = (ways != '0);
      overlap = overlap || (ways > 3'd1);
      touched[i] = own_sent_now[i] || peer_sent_now[i] || drop_now[i] || expire_i[i] ||
          (relay_i && (relay_entry_i == TxEntryWidth'(i))) ||
          (moved_i && (moved_entry_i == TxEntryWidth'(i))) || (action_go && action_select[i]);
      held[i] = (ent_state[i] != EntFree);
      applied[i] = ack_apply && (ack_entry == TxEntryWidth'(i));
      loaded[i] = load_i && (alloc_entry == TxEntryWidth'(i));
    end
  end

  // Mark every entry that an ACK was applied to since its load
  logic started_q = 1'b0;
  logic [TxEntries-1:0] retired_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      retired_q <= (retired_q & ~loaded) | applied;
    end
  end

  // Constrain the stages as the table's own gating does
  always_comb begin
    if (!started_q) assume (!rst_ni);

    // An event names a held entry, a free names it once, and a freed entry has no other event.
    // A failed handoff and the action stage share one free port of the allocator.
    assume (!overlap);
    assume ((freed & ~held) == '0);
    assume ((touched & ~held) == '0);
    assume ((freed & touched & ~(action_free ? action_select : '0)) == '0);
    if (handoff_fail_i) assume (!action_free);

    // Load only while the free count shows room, and into a free entry. The tx_entries proof
    // shows that the allocator offers only free entries.
    if (load_i) begin
      assume (free_count != '0);
      assume (!held[alloc_entry]);
    end
  end

  // Show an entry retired by an ACK OK after its timeout ran out and then freed by its action,
  // and the action stage waiting while an ACK OK is applied to the entry it holds
  logic [TxEntries-1:0] retried;
  logic [TxEntries-1:0] retired_retry_q;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      retried[i] = (ent_state[i] == EntRetry);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retired_retry_q <= '0;
    end else begin
      retired_retry_q <= (retired_retry_q & ~loaded) | (applied & retried & {TxEntries{ack_ok}});
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (action_go && action_free && ((action_select & retired_retry_q) != '0));
      cover (!action_go && ack_ok && ((action_select & applied & retried) != '0));
    end
  end

  // Apply an ACK at most once per load, and free the entry at its next action
  always_comb begin
    if (started_q && rst_ni) begin
      if (ack_apply) assert (!retired_q[ack_entry]);
      if (action_go) assert ((action_select & applied) == '0);
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (retired_q[i] && held[i]) assert (ent_acked[i] || ent_fail[i]);
      end
      if (action_go && ((action_select & retired_q) != '0)) begin
        assert ((action == ActFree) || (action == ActFail));
        assert (action_free && !action_to_other && !action_handoff && !action_retry_load &&
                !action_replay);
      end
    end
  end

  // Keep the induction to one step
  always_comb begin
    if (started_q && rst_ni) begin
      assert (action_select == (TxEntries'(1) << action_entry));
    end
  end

endmodule

// One-hot copy of the ACK's entry

module qtm_tx_ack_once_hot_checker
  import qtm_pkg::*;
(
    input logic                    rst_ni,
    input logic [TxEntryWidth-1:0] entry,
    input logic [   TxEntries-1:0] entry_hot
);

  always_comb begin
    if (rst_ni) assert (entry_hot == (TxEntries'(1) << entry));
  end

endmodule

bind qtm_tx_ack qtm_tx_ack_once_hot_checker u_formal_hot (
    .rst_ni   (rst_ni),
    .entry    (ack_q.entry),
    .entry_hot(entry_hot_q)
);
