// Action stage, packet registers and read responses

module qtm_tx_sched
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    qtm_txq_if.dst txq,
    qtm_tx_handoff_if.src handoff_out,
    qtm_tx_handoff_if.dst handoff_in,
    qtm_replay_if.tx replay,
    qtm_slot_if.client slot,

    // Port state and room in the report queues
    input logic own_down_i,
    input logic moved_onlink_i,
    input logic dead_both_i,
    input logic relay_busy_i,
    input logic [TxEntries-1:0] relay_fetch_i,
    input logic room_i,
    input logic [TxEntries-1:0] ack_ahead_i,

    // Entry fields
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],
    input logic [SeqWidth-1:0] ent_seq_i[TxEntries],
    input logic [IncWidth-1:0] ent_inc_i[TxEntries],
    input logic ent_acked_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic ent_move_i[TxEntries],
    input logic ent_sync_i[TxEntries],
    input logic ent_pio_i[TxEntries],
    input logic ent_read_i[TxEntries],
    input logic [3:0] ent_retries_i[TxEntries],
    input logic ent_other_i[TxEntries],
    input logic [TxEntries-1:0] ent_relay_i,
    input logic [TxEntries-1:0] ent_first_i,

    // Resends, relays and sends
    input logic round_push_i,
    input logic [TxEntryWidth-1:0] round_entry_i,
    input logic relay_go_i,
    input logic [TxEntryWidth-1:0] relay_entry_i,
    input logic [FirstSends-1:0] first_blocked_i,
    input logic [TxEntries-1:0] own_sent_i,
    input logic [TxEntries-1:0] peer_sent_i,
    input logic reap_go_i,
    input logic [TxEntryWidth-1:0] reap_entry_i,
    input logic [DestFails-1:0] dest_fail_i,
    input logic [DestFails-1:0][NodeWidth-1:0] dest_fail_node_i,

    // New packets
    input logic np_load_i,
    input logic [TxEntryWidth-1:0] alloc_entry_i,
    input tx_req_t np_req_i,
    input link_pkt_t np_pkt_i,
    input logic txq_rsp_i,
    input logic txq_own_i,
    input logic load_relay_i,
    input logic load_move_i,
    input logic rsp_fail_i,

    // Packet of the peer table
    input logic fr_held_i,
    input link_pkt_t fr_pkt_i,
    input logic fr_ok_i,
    input logic fr_par_i,
    input logic fr_drop_i,

    // Link and slot drain
    input logic np_take_i,
    input logic rt_take_i,
    input logic nr_take_i,
    input logic cp_cancel_i,
    input logic fr_take_i,
    input logic job_take_i,
    input logic drain_free_i,
    input logic [SlotWidth-1:0] drain_free_slot_i,

    // Action stage
    output logic [TxEntryWidth-1:0] c1_entry_o,
    output logic [TxEntries-1:0] c1_select_o,
    output logic [NodeWidth-1:0] c1_dst_o,
    output logic [SeqWidth-1:0] c1_seq_o,
    output logic c1_pio_o,
    output logic c1_read_o,
    output logic c1_go_o,
    output action_e c1_action_o,
    output logic c1_replay_o,
    output logic c1_free_o,
    output logic c1_upd_o,
    output upd_rec_t c1_upd_rec_o,
    output logic c1_evt_o,
    output evt_rec_t c1_evt_rec_o,
    output logic c1_fail_report_o,
    output logic c1_to_other_o,
    output logic c1_failover_o,

    // Packet registers
    output logic np_room_o,
    output logic np_load_index_o,
    output logic [NewPackets-1:0] np_loaded_o,
    output logic [NodeWidth-1:0] np_dst_o[NewPackets],
    output logic [NewPackets-1:0] np_park_o,
    output logic [TxEntryWidth-1:0] np_entry_o[NewPackets],
    output logic np_valid_o,
    output logic np_pio_o,
    output link_pkt_t np_pkt_o,
    output logic rt_busy_o,
    output logic rt_valid_o,
    output link_pkt_t rt_pkt_o,
    output logic rt_park_o,
    output logic nr_valid_o,
    output logic nr_own_o,
    output logic nr_peer_o,
    output link_pkt_t nr_pkt_o,
    output logic nr_park_o,
    output logic [TxEntryWidth-1:0] nr_entry_o,
    output logic cp_fail_o,
    output logic [TxEntries-1:0] ent_rsp_o,
    output logic redirect_o,
    output logic [TxEntryWidth-1:0] redirect_entry_o,
    output logic rd_go_o,
    output logic rd_from_rt_o,
    output logic [TxEntryWidth-1:0] rd_entry_o,
    output logic [NodeWidth-1:0] rd_dst_o,

    // Failed and dropped packets
    output logic dp_go_o,
    output logic [TxEntryWidth-1:0] dp_entry_o,
    output pkt_type_e dp_type_o,
    output logic dp_read_fail_o,
    output logic ho_fail_o,
    output logic ho_read_fail_o,
    output logic rt_drop_o,
    output logic np_drop_o,
    output logic [TxEntryWidth-1:0] np_drop_entry_o,
    output logic [TxEntries-1:0] rsp_drop_o,

    // Packets returned to the peer
    output logic fr_to_nr_o,
    output logic fr_behind_o,
    output logic back_valid_o,
    output logic back_drop_o,
    output logic back_push_o,
    output logic [TxEntryWidth-1:0] back_entry_o,

    // Slot reads and room
    output logic job_valid_o,
    output logic [SlotWidth-1:0] job_slot_o,
    output logic [LenWidth-1:0] job_len_o,
    output logic rsp_load_ready_o,
    output logic rsp_room_o,

    // Parity errors
    output logic retry_parity_err_o,
    output logic store_parity_err_o,
    output logic queue_parity_err_o,
    output logic rsp_parity_err_o
);

  // Resends wait for action in round order, and so do entries relayed from a stalled port. A
  // new read response whose destination is bound to the peer port goes through the action
  // stage as a relay. An entry that the action stage sends back goes to the end, and so does an
  // acknowledged packet taken out of the retry or handoff register.
  logic requeue;
  logic acked_go;
  logic [TxEntryWidth-1:0] acked_entry;
  logic [TxEntryWidth-1:0] requeue_entry;
  logic retry_valid;
  logic retry_pop;
  logic [TxEntryWidth-1:0] retry_head;
  logic [TxEntryWidth:0] retry_count;
  logic retry_overflow;

  assign requeue_entry = relay_go_i ? relay_entry_i : (requeue ? c1_entry_o : acked_entry);

  qtm_tx_fifo #(
      .Width (TxEntryWidth),
      .Depth (TxEntries),
      .Writes(3)
  ) u_retry_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i({load_relay_i, relay_go_i || requeue || acked_go, round_push_i}),
      .data_i({alloc_entry_i, requeue_entry, round_entry_i}),
      .valid_o(retry_valid),
      .pop_i(retry_pop),
      .data_o(retry_head),
      .count_o(retry_count),
      .overflow_o(retry_overflow),
      .parity_err_o(retry_parity_err_o)
  );

  // Action on an expired entry
  logic pop;
  logic [TxEntryWidth-1:0] pop_entry;
  tx_req_t c1_req;
  logic c1_valid_q;
  logic [IncWidth-1:0] c1_inc;
  logic [3:0] c1_retries_q;
  logic c1_other_q;
  logic c1_sync;
  logic c1_handoff;
  logic c1_retry_load;
  logic c1_rsp;
  logic c1_hold;
  logic [SlotWidth-1:0] c1_slot;
  logic c1_done;
  logic c1_err;
  logic c1_peer;
  logic head_blocked;
  logic resend_valid;
  logic [TxEntryWidth-1:0] resend_head;
  logic resend_pop;
  logic rq_busy;
  logic ho_valid_q;

  qtm_tx_action #(
      .PortIndex(PortIndex)
  ) u_action (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .same_port_retries_i(cfg_i.same_port_retries),
      .other_port_retries_i(cfg_i.other_port_retries),
      .own_down_i(own_down_i),
      .room_i(room_i),
      .ack_ahead_i(ack_ahead_i),
      .ho_busy_i(ho_valid_q),
      .rt_busy_i(rt_busy_o),
      .retry_valid_i(retry_valid),
      .retry_head_i(retry_head),
      .head_blocked_i(head_blocked),
      .retry_pop_o(retry_pop),
      .resend_valid_i(resend_valid),
      .resend_head_i(resend_head),
      .resend_pop_o(resend_pop),
      .pop_o(pop),
      .pop_entry_o(pop_entry),
      .rsp_i(c1_rsp),
      .hold_i(c1_hold),
      .done_i(c1_done),
      .peer_i(c1_peer),
      .rq_busy_i(rq_busy),
      .moved_onlink_i(moved_onlink_i),
      .requeue_ready_i(!relay_go_i),
      .requeue_o(requeue),
      .ent_dst_i(ent_dst_i),
      .ent_seq_i(ent_seq_i),
      .ent_inc_i(ent_inc_i),
      .ent_acked_i(ent_acked_i),
      .ent_fail_i(ent_fail_i),
      .ent_move_i(ent_move_i),
      .ent_sync_i(ent_sync_i),
      .ent_pio_i(ent_pio_i),
      .ent_read_i(ent_read_i),
      .ent_retries_i(ent_retries_i),
      .ent_other_i(ent_other_i),
      .ent_relay_i(ent_relay_i),
      .ent_first_i(ent_first_i),
      .ptype_i(c1_req.ptype),
      .valid_o(c1_valid_q),
      .entry_o(c1_entry_o),
      .select_o(c1_select_o),
      .retries_o(c1_retries_q),
      .other_o(c1_other_q),
      .dst_o(c1_dst_o),
      .seq_o(c1_seq_o),
      .inc_o(c1_inc),
      .sync_o(c1_sync),
      .pio_o(c1_pio_o),
      .read_o(c1_read_o),
      .go_o(c1_go_o),
      .action_o(c1_action_o),
      .free_o(c1_free_o),
      .upd_o(c1_upd_o),
      .upd_rec_o(c1_upd_rec_o),
      .evt_o(c1_evt_o),
      .evt_rec_o(c1_evt_rec_o),
      .fail_report_o(c1_fail_report_o),
      .handoff_o(c1_handoff),
      .to_other_o(c1_to_other_o),
      .retry_load_o(c1_retry_load),
      .replay_o(c1_replay_o)
  );

  assign c1_failover_o = c1_go_o && (c1_action_o == ActFailover);

  // Packet store
  qtm_tx_store u_store (
      .clk_i(clk_i),
      .write_i(np_load_i),
      .write_entry_i(alloc_entry_i),
      .write_req_i(np_req_i),
      .read_i(pop),
      .read_entry_i(pop_entry),
      .check_i(c1_valid_q),
      .read_req_o(c1_req),
      .parity_err_o(store_parity_err_o)
  );

  // A replayed response carries the verdict's slot, or no payload and the error flag
  link_pkt_t c1_pkt;
  logic c1_pkt_par;

  always_comb begin
    c1_pkt = make_pkt(PortIndex, c1_req, c1_seq_o, c1_inc, c1_sync, c1_entry_o, cfg_i.node_id);
    if (c1_rsp) begin
      c1_pkt.has_slot = c1_hold;
      c1_pkt.slot = c1_slot;
      if (c1_done && c1_err) begin
        c1_pkt.hdr.len = '0;
        c1_pkt.hdr.addr[RspErrBit] = 1'b1;
      end
    end
  end

  assign c1_pkt_par = pkt_parity(c1_pkt);

  // Find the queued packets whose node has a relayed response being fetched again
  logic fetch_rt;
  logic [NewPackets-1:0] fetch_np;
  logic fetch_nr;

  always_comb begin
    fetch_rt = 1'b0;
    fetch_np = '0;
    fetch_nr = 1'b0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (relay_fetch_i[i]) begin
        fetch_rt = fetch_rt || (ent_dst_i[i] == rt_pkt_o.hdr.dst);
        fetch_nr = fetch_nr || (ent_dst_i[i] == nr_pkt_o.hdr.dst);
        for (int unsigned n = 0; n < NewPackets; n++) begin
          fetch_np[n] = fetch_np[n] || (ent_dst_i[i] == np_dst_o[n]);
        end
      end
    end
  end

  // New packet, retry and handoff registers
  logic np_valid_q;
  logic [NewPackets-1:0] np_behind;
  logic rt_first;
  logic rt_par;
  logic rt_retired;
  logic rt_to_nr;
  link_pkt_t redirect_pkt;
  logic redirect_par;
  link_pkt_t ho_pkt_q;

  qtm_tx_queue u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .own_down_i(own_down_i),
      .dead_both_i(dead_both_i),
      .relay_busy_i(relay_busy_i),
      .relay_pending_i(ent_relay_i != '0),
      .fetch_rt_i(fetch_rt),
      .fetch_np_i(fetch_np),
      .moved_onlink_i(moved_onlink_i),
      .room_i(room_i),
      .ent_acked_i(ent_acked_i),
      .ent_fail_i(ent_fail_i),
      .ent_pio_i(ent_pio_i),
      .ent_read_i(ent_read_i),
      .ent_move_i(ent_move_i),
      .action_valid_i(c1_valid_q),
      .action_go_i(c1_go_o),
      .action_retry_i(c1_retry_load),
      .action_handoff_i(c1_handoff),
      .action_first_i(c1_action_o == ActFirst),
      .action_pkt_i(c1_pkt),
      .action_par_i(c1_pkt_par),
      .rt_to_nr_i(rt_to_nr),
      .redirect_i(redirect_o),
      .redirect_pkt_i(redirect_pkt),
      .redirect_par_i(redirect_par),
      .load_i(np_load_i && !txq_rsp_i && !load_move_i),
      .load_pio_i(txq.pio),
      .load_pkt_i(np_pkt_i),
      .np_room_o(np_room_o),
      .np_load_index_o(np_load_index_o),
      .np_loaded_o(np_loaded_o),
      .np_dst_o(np_dst_o),
      .np_behind_i(np_behind | first_blocked_i[NewPackets-1:0]),
      .np_rsp_behind_i(np_behind),
      .np_park_i(np_behind | first_blocked_i[NewPackets-1:0]),
      .np_park_o(np_park_o),
      .np_entry_o(np_entry_o),
      .np_valid_o(np_valid_o),
      .np_pio_o(np_pio_o),
      .np_pkt_o(np_pkt_o),
      .np_take_i(np_take_i),
      .rt_valid_o(rt_valid_o),
      .rt_pkt_o(rt_pkt_o),
      .rt_take_i(rt_take_i),
      .rt_park_i(first_blocked_i[NewPackets+1]),
      .rt_park_o(rt_park_o),
      .rt_first_o(rt_first),
      .ho_valid_o(handoff_out.valid),
      .ho_pkt_o(ho_pkt_q),
      .ho_par_o(handoff_out.par),
      .ho_ready_i(handoff_out.ready),
      .peer_hold_i(handoff_in.hold),
      .fr_held_i(fr_held_i),
      .fr_dst_i(fr_pkt_i.hdr.dst),
      .np_busy_o(np_valid_q),
      .rt_busy_o(rt_busy_o),
      .rt_par_o(rt_par),
      .rt_retired_o(rt_retired),
      .ho_busy_o(ho_valid_q),
      .dp_go_o(dp_go_o),
      .dp_entry_o(dp_entry_o),
      .dp_type_o(dp_type_o),
      .dp_read_fail_o(dp_read_fail_o),
      .ho_fail_o(ho_fail_o),
      .ho_read_fail_o(ho_read_fail_o),
      .rt_drop_o(rt_drop_o),
      .np_drop_o(np_drop_o),
      .np_drop_entry_o(np_drop_entry_o),
      .rd_go_o(rd_go_o),
      .rd_from_rt_o(rd_from_rt_o),
      .rd_entry_o(rd_entry_o),
      .rd_dst_o(rd_dst_o),
      .acked_room_i(!relay_go_i && !requeue),
      .acked_go_o(acked_go),
      .acked_entry_o(acked_entry),
      .parity_err_o(queue_parity_err_o)
  );

  assign handoff_out.pkt  = ho_pkt_q;
  assign redirect_entry_o = redirect_pkt.entry;

  // Read response registers, replays and slot release
  logic rsp_room;

  qtm_tx_rsp #(
      .PortIndex(PortIndex)
  ) u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .own_down_i(own_down_i),
      .dead_both_i(dead_both_i),
      .replay(replay),
      .slot(slot),
      .ent_dst_i(ent_dst_i),
      .ent_fail_i(ent_fail_i),
      .ent_acked_i(ent_acked_i),
      .peer_acked_i(handoff_in.acked),
      .peer_failed_i(handoff_in.failed),
      .dest_fail_i(dest_fail_i),
      .dest_fail_node_i(dest_fail_node_i),
      .ent_move_i(ent_move_i),
      .own_sent_i(own_sent_i),
      .peer_sent_i(peer_sent_i),
      .load_i(np_load_i),
      .load_rsp_i(txq_rsp_i),
      .load_own_i(txq_own_i),
      .load_entry_i(alloc_entry_i),
      .load_slot_i(txq.req.slot),
      .load_pkt_i(np_pkt_i),
      .load_fail_i(rsp_fail_i),
      .load_fail_slot_i(txq.req.slot),
      .load_ready_o(rsp_load_ready_o),
      .np_load_index_i(np_load_index_o),
      .np_valid_i(np_loaded_o),
      .np_dst_i(np_dst_o),
      .retry_head_i(retry_head),
      .head_blocked_o(head_blocked),
      .resend_valid_o(resend_valid),
      .resend_head_o(resend_head),
      .resend_pop_i(resend_pop),
      .rq_busy_o(rq_busy),
      .action_select_i(c1_select_o),
      .action_entry_i(c1_entry_o),
      .action_go_i(c1_go_o),
      .action_replay_i(c1_replay_o),
      .action_retry_i(c1_action_o == ActRetry),
      .action_free_i(c1_free_o),
      .action_handoff_i(c1_handoff),
      .action_addr_i(c1_req.data[MemAddrWidth-1:0]),
      .action_len_i(c1_req.len),
      .c1_rsp_o(c1_rsp),
      .c1_hold_o(c1_hold),
      .c1_slot_o(c1_slot),
      .c1_done_o(c1_done),
      .c1_err_o(c1_err),
      .c1_peer_o(c1_peer),
      .rt_valid_i(rt_busy_o),
      .rt_retired_i(rt_retired),
      .rt_pkt_i(rt_pkt_o),
      .rt_par_i(rt_par),
      .rt_first_i(rt_first),
      .rt_to_nr_o(rt_to_nr),
      .fr_valid_i(fr_held_i),
      .fr_ok_i(fr_ok_i),
      .fr_pkt_i(fr_pkt_i),
      .fr_par_i(fr_par_i),
      .fr_to_nr_o(fr_to_nr_o),
      .fr_behind_o(fr_behind_o),
      .fr_drop_i(fr_drop_i),
      .ho_busy_i(ho_valid_q),
      .rd_go_i(rd_go_o),
      .relay_busy_i(relay_busy_i || fetch_nr),
      .redirect_o(redirect_o),
      .redirect_pkt_o(redirect_pkt),
      .redirect_par_o(redirect_par),
      .dp_go_i(dp_go_o),
      .dp_entry_i(dp_entry_o),
      .ho_fail_i(ho_fail_o),
      .ho_entry_i(ho_pkt_q.entry),
      .reap_i(reap_go_i),
      .reap_entry_i(reap_entry_i),
      .drop_o(rsp_drop_o),
      .back_valid_o(back_valid_o),
      .back_drop_o(back_drop_o),
      .back_push_o(back_push_o),
      .back_entry_o(back_entry_o),
      .nr_valid_o(nr_valid_o),
      .nr_own_o(nr_own_o),
      .nr_peer_o(nr_peer_o),
      .nr_pkt_o(nr_pkt_o),
      .np_behind_o(np_behind),
      .nr_blocked_i(first_blocked_i[NewPackets]),
      .nr_park_o(nr_park_o),
      .ent_rsp_o(ent_rsp_o),
      .nr_entry_o(nr_entry_o),
      .nr_take_i(nr_take_i),
      .cp_cancel_i(cp_cancel_i),
      .fr_take_i(fr_take_i),
      .cp_fail_o(cp_fail_o),
      .job_valid_o(job_valid_o),
      .job_slot_o(job_slot_o),
      .job_len_o(job_len_o),
      .job_take_i(job_take_i),
      .drain_free_i(drain_free_i),
      .drain_free_slot_i(drain_free_slot_i),
      .rsp_room_o(rsp_room),
      .parity_err_o(rsp_parity_err_o)
  );

  // Take no new response while a parked one waits to leave, so that the responses ahead of a PIO
  // packet stay as few as the response registers hold
  assign rsp_room_o = rsp_room && ((ent_first_i & ent_rsp_o) == '0);

  // The retry queue holds every entry at most once, so it cannot overflow. The action stage
  // copies and the new packet state are read by the bound checker only.
  logic unused;
  assign unused = ^{cfg_i, retry_count, retry_overflow, c1_retries_q, c1_other_q, np_valid_q};

endmodule
