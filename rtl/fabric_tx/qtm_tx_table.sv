// Outstanding table

module qtm_tx_table
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    qtm_txq_if.dst txq,
    qtm_ack_rx_if.dst ack_in0,
    qtm_ack_rx_if.dst ack_in1,
    qtm_node_upd_if.src upd,
    qtm_rdrsp_if.src pio_fail,
    qtm_tx_handoff_if.src handoff_out,
    qtm_tx_handoff_if.dst handoff_in,
    qtm_evt_if.src evt,
    input logic port_down_i,
    input logic link_dead_i,
    input logic link_stuck_i,
    input logic stall_evt_i,
    input logic own_done_i,
    input logic peer_done_i,

    // Packets for the link
    output logic np_valid_o,
    output logic np_pio_o,
    output link_pkt_t np_pkt_o,
    input logic np_take_i,
    output logic rt_valid_o,
    output link_pkt_t rt_pkt_o,
    input logic rt_take_i,
    output logic fr_valid_o,
    output link_pkt_t fr_pkt_o,
    input logic fr_take_i,
    input logic sent_valid_i,
    input logic [TxEntryWidth-1:0] sent_entry_i,

    // Read responses
    output logic nr_valid_o,
    output logic nr_own_o,
    output logic nr_peer_o,
    output link_pkt_t nr_pkt_o,
    input logic nr_take_i,
    output logic job_valid_o,
    output logic [SlotWidth-1:0] job_slot_o,
    output logic [LenWidth-1:0] job_len_o,
    input logic job_take_i,
    input logic drain_free_i,
    input logic [SlotWidth-1:0] drain_free_slot_i,
    qtm_slot_if.client slot,
    qtm_replay_if.tx replay,
    input logic [TxEntryWidth:0] reserved_i,
    output logic [TxEntryWidth:0] free_count_o,
    output logic rsp_alloc_o,
    output logic rsp_release_o,
    output logic rsp_room_o,

    output logic drain_cancel_o,
    output logic drain_cancel_free_o,
    output logic [TxEntryWidth-1:0] txq_entry_o,
    output logic [DestFails-1:0] dest_fail_o,
    output logic [DestFails-1:0][NodeWidth-1:0] dest_fail_node_o,
    output logic fatal_o
);

  // Entry state
  ent_state_e ent_state_q[TxEntries];
  logic [NodeWidth-1:0] ent_dst_q[TxEntries];
  logic [SeqWidth-1:0] ent_seq_q[TxEntries];
  logic [IncWidth-1:0] ent_inc_q[TxEntries];
  logic ent_par_q[TxEntries];
  logic ent_sync_q[TxEntries];
  logic ent_pio_q[TxEntries];
  logic ent_read_q[TxEntries];
  pkt_type_e ent_type_q[TxEntries];
  logic ent_other_q[TxEntries];
  logic [3:0] ent_retries_q[TxEntries];
  logic ent_acked_q[TxEntries];
  logic ent_fail_q[TxEntries];
  logic ent_move_q[TxEntries];
  logic [TxEntries-1:0] ent_gen_q;

  // Room in the report queues, checked before a stage may push
  logic report_room;

  // Order, timers and parking
  ent_state_e ent_state_d[TxEntries];
  logic [TxEntries-1:0] ent_lane_q;
  logic [TxEntries-1:0] ent_relay_q;
  logic [TxEntries-1:0] ent_rsp;
  logic [TxEntries-1:0] ent_prior[TxEntries];
  logic [TxEntries-1:0] ent_parked;
  logic [TxEntries-1:0] ent_first;
  logic [TxEntries-1:0] resend_pending;
  logic [TxEntries-1:0] timer_due;
  logic [TxEntries-1:0] in_np;
  logic round_push;
  logic [TxEntryWidth-1:0] round_entry;
  logic [TxEntries-1:0] round_hits;
  logic [FirstSends-1:0] first_blocked;

  // ACK and retirement results
  logic k2_apply;
  logic k2_ok;
  logic k2_sent;
  logic [TxEntryWidth-1:0] k2_entry;
  logic [TxEntries-1:0] k2_ahead;
  logic k2_upd;
  upd_rec_t k2_upd_rec;
  logic k2_evt;
  evt_rec_t k2_evt_rec;
  logic k2_fail_report;
  logic ack_overflow;
  logic ack_parity_err;
  logic reap_go;
  logic [TxEntryWidth-1:0] reap_entry;
  logic reap_read_fail;
  logic [TxEntries-1:0] own_sent_now;
  logic [TxEntries-1:0] peer_sent_now;
  logic [TxEntries-1:0] drop_now;
  logic [TxEntries-1:0] arm_now;
  logic [TxEntryWidth-1:0] alloc_entry_q;
  logic [TxEntryWidth-1:0] alloc_entry_d;
  logic [TxEntryWidth:0] free_count_q;

  // Own packets on the link, and the port state
  logic own_down;
  logic dead_both;
  logic pipe_valid;
  logic pipe_pop;
  logic [TxEntryWidth-1:0] pipe_head;
  logic pipe_live;
  logic [LinkPipeCountWidth-1:0] own_skip_q;
  logic pipe_overflow;
  logic pipe_parity_err;
  logic relay_busy;
  logic [TxEntries-1:0] relay_fetch;
  logic relay_go;
  logic [TxEntryWidth-1:0] relay_entry;
  logic [TxEntries-1:0] ent_onlink;
  logic moved_onlink;
  logic [TxEntries-1:0] stuck_due;
  logic [TxEntries-1:0] acked_due;
  logic [TxEntries-1:0] c1_select_q;
  action_e c1_action;
  logic c1_go;
  logic c1_replay;
  logic cp_fail;

  qtm_tx_link u_link (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .port_down_i(port_down_i),
      .peer_down_i(handoff_in.port_down),
      .link_dead_i(link_dead_i),
      .link_stuck_i(link_stuck_i),
      .own_done_i(own_done_i),
      .sent_valid_i(sent_valid_i),
      .sent_entry_i(sent_entry_i),
      .ent_state_i(ent_state_q),
      .ent_fail_i(ent_fail_q),
      .ent_move_i(ent_move_q),
      .ent_lane_i(ent_lane_q),
      .ent_relay_i(ent_relay_q),
      .ent_gen_i(ent_gen_q),
      .expire_hits_i(round_hits),
      .ack_apply_i(k2_apply),
      .ack_entry_i(k2_entry),
      .own_down_o(own_down),
      .dead_both_o(dead_both),
      .pipe_valid_o(pipe_valid),
      .pipe_pop_o(pipe_pop),
      .pipe_head_o(pipe_head),
      .pipe_live_o(pipe_live),
      .skip_o(own_skip_q),
      .cp_own_i(nr_valid_o && nr_own_o),
      .cp_orphan_i(nr_valid_o && !nr_own_o && !nr_peer_o),
      .cp_entry_i(nr_pkt_o.entry),
      .cp_take_i(nr_take_i),
      .cp_fail_i(cp_fail),
      .cp_cancel_o(drain_cancel_o),
      .cp_cancel_free_o(drain_cancel_free_o),
      .action_go_i(c1_go),
      .action_i(c1_action),
      .action_select_i(c1_select_q),
      .action_replay_i(c1_replay),
      .relay_go_o(relay_go),
      .relay_entry_o(relay_entry),
      .relay_busy_o(relay_busy),
      .relay_fetch_o(relay_fetch),
      .onlink_o(ent_onlink),
      .moved_onlink_o(moved_onlink),
      .stuck_due_o(stuck_due),
      .pipe_overflow_o(pipe_overflow),
      .parity_err_o(pipe_parity_err)
  );

  // Action stage and packet register results
  logic load_relay;
  logic load_move;
  logic load_park;
  logic retry_parity_err;
  logic c1_parity_err;
  logic fr_to_nr;
  logic fr_behind;
  logic fr_ok;
  logic fr_par;
  logic fr_drop;
  logic nr_redirect;
  logic [TxEntryWidth-1:0] redirect_entry;
  logic back_valid;
  logic back_drop;
  logic back_push;
  logic [TxEntryWidth-1:0] back_entry;
  logic [TxEntries-1:0] rsp_drop;
  logic [TxEntryWidth-1:0] c1_entry_q;
  logic rt_valid_q;
  logic [NodeWidth-1:0] c1_dst;
  logic [SeqWidth-1:0] c1_seq;
  logic c1_pio;
  logic c1_read;
  logic c1_free;
  logic c1_upd;
  upd_rec_t c1_upd_rec;
  logic c1_evt;
  evt_rec_t c1_evt_rec;
  logic c1_fail_report;
  logic c1_to_other;
  logic dp_go;
  logic [TxEntryWidth-1:0] dp_entry;
  pkt_type_e dp_type;
  logic dp_read_fail;
  logic ho_fail_go;
  logic ho_read_fail;
  logic rt_drop;
  logic np_drop;
  logic [TxEntryWidth-1:0] np_drop_entry;
  logic [NewPackets-1:0] np_loaded;
  logic np_load_index;
  logic [NodeWidth-1:0] np_dst[NewPackets];
  logic rd_go;
  logic rd_from_rt;
  logic [TxEntryWidth-1:0] rd_entry;
  logic [NodeWidth-1:0] rd_dst;
  logic np_room_free;
  logic queue_parity_err;
  logic [NewPackets-1:0] np_park;
  logic [TxEntryWidth-1:0] np_entry[NewPackets];
  logic nr_park;
  logic [TxEntryWidth-1:0] nr_entry;
  logic rt_park;
  logic c1_failover;
  logic rsp_parity_err;

  assign handoff_out.port_down = port_down_i;

  // Show the peer which entries an ACK has retired and which have failed
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      handoff_out.acked[i]  = ent_acked_q[i];
      handoff_out.failed[i] = ent_fail_q[i];
    end
  end

  assign handoff_out.upd_valid = upd.valid && upd.ready;
  assign handoff_out.upd_op = upd.op;
  assign handoff_out.upd_node = upd.node;
  assign handoff_out.upd_port = upd.port;

  // Destination updates seen on either transmitter
  logic own_upd_seen;
  logic peer_upd_seen;
  logic [1:0] own_upd_op;
  logic flush_seen;
  logic offered_fails;
  logic held_fails;

  assign own_upd_op = upd.op;
  assign own_upd_seen = upd.valid && upd.ready;
  assign peer_upd_seen = handoff_in.upd_valid;

  // Report the destinations that fail now to the beat pipeline
  assign dest_fail_o[0] = txq.reset_valid;
  assign dest_fail_node_o[0] = txq.reset_node;
  assign dest_fail_o[1] = own_upd_seen && (own_upd_op == NodeDown);
  assign dest_fail_node_o[1] = upd.node;
  assign dest_fail_o[2] = peer_upd_seen && (handoff_in.upd_op == NodeDown);
  assign dest_fail_node_o[2] = handoff_in.upd_node;

  // Packet of the peer table, sent here
  logic fr_held;
  logic [LinkPipeCountWidth-1:0] peer_skip_q;
  logic peer_pipe_valid;
  logic peer_pipe_overflow;
  logic peer_parity_err;

  qtm_tx_peer u_peer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .handoff_in(handoff_in),
      .own_down_i(own_down),
      .link_dead_i(link_dead_i),
      .offered_fails_i(offered_fails),
      .held_fails_i(held_fails),
      .fr_behind_i(fr_behind),
      .fr_valid_o(fr_valid_o),
      .fr_pkt_o(fr_pkt_o),
      .fr_take_i(fr_take_i),
      .fr_ok_o(fr_ok),
      .fr_par_o(fr_par),
      .fr_drop_o(fr_drop),
      .fr_to_nr_i(fr_to_nr),
      .back_valid_i(back_valid),
      .back_drop_i(back_drop),
      .back_push_i(back_push),
      .back_entry_i(back_entry),
      .peer_done_i(peer_done_i),
      .held_o(fr_held),
      .skip_o(peer_skip_q),
      .pipe_valid_o(peer_pipe_valid),
      .pipe_overflow_o(peer_pipe_overflow),
      .parity_err_o(peer_parity_err)
  );

  // New packets from the transmit queue
  logic np_load;
  link_pkt_t np_pkt_in;
  tx_req_t np_req_in;
  logic txq_rsp;
  logic txq_bound_own;
  logic rsp_fail_seen;
  logic rsp_load_ready;
  logic load_fails;
  logic txq_move_pending;

  qtm_tx_intake #(
      .PortIndex(PortIndex)
  ) u_intake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .txq(txq),
      .own_upd_i(own_upd_seen),
      .own_upd_op_i(own_upd_op),
      .own_upd_node_i(upd.node),
      .own_upd_port_i(upd.port),
      .peer_upd_i(peer_upd_seen),
      .peer_upd_op_i(handoff_in.upd_op),
      .peer_upd_node_i(handoff_in.upd_node),
      .peer_upd_port_i(handoff_in.upd_port),
      .np_room_i(np_room_free),
      .free_count_i(free_count_q),
      .reserved_i(reserved_i),
      .rsp_load_ready_i(rsp_load_ready),
      .np_loaded_i(np_loaded),
      .np_dst_i(np_dst),
      .rt_valid_i(rt_valid_q),
      .rt_dst_i(rt_pkt_o.hdr.dst),
      .offered_dst_i(handoff_in.pkt.hdr.dst),
      .held_dst_i(fr_pkt_o.hdr.dst),
      .own_down_i(own_down),
      .ent_state_i(ent_state_q),
      .ent_fail_i(ent_fail_q),
      .ent_dst_i(ent_dst_q),
      .load_o(np_load),
      .load_rsp_o(txq_rsp),
      .load_own_o(txq_bound_own),
      .load_fails_o(load_fails),
      .load_relay_o(load_relay),
      .load_move_o(load_move),
      .load_park_o(load_park),
      .notice_o(flush_seen),
      .rsp_fail_o(rsp_fail_seen),
      .move_pending_o(txq_move_pending),
      .offered_fails_o(offered_fails),
      .held_fails_o(held_fails)
  );

  assign rsp_alloc_o = np_load && txq_rsp;
  assign rsp_release_o = rsp_fail_seen;
  assign free_count_o = free_count_q;
  assign np_req_in = txq.req;
  assign np_pkt_in = make_pkt(
      PortIndex, txq.req, txq.seq, txq.inc, txq.sync, alloc_entry_q, cfg_i.node_id
  );
  assign txq_entry_o = alloc_entry_q;

  // ACKs, sends and entry retirement
  qtm_tx_retire #(
      .PortIndex(PortIndex)
  ) u_retire (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ack_in0(ack_in0),
      .ack_in1(ack_in1),
      .room_i(report_room),
      .ent_state_i(ent_state_q),
      .ent_dst_i(ent_dst_q),
      .ent_seq_i(ent_seq_q),
      .ent_inc_i(ent_inc_q),
      .ent_par_i(ent_par_q),
      .ent_acked_i(ent_acked_q),
      .ent_fail_i(ent_fail_q),
      .ent_sync_i(ent_sync_q),
      .ent_pio_i(ent_pio_q),
      .ent_read_i(ent_read_q),
      .ent_lane_i(ent_lane_q),
      .own_sent_i(sent_valid_i),
      .own_sent_entry_i(sent_entry_i),
      .handoff_sent_i(handoff_out.sent_valid),
      .handoff_sent_entry_i(handoff_out.sent_entry),
      .handoff_sent_drop_i(handoff_out.sent_drop),
      .handoff_done_i(handoff_out.done_valid),
      .handoff_done_entry_i(handoff_out.done_entry),
      .rt_drop_i(rt_drop),
      .rt_drop_entry_i(rt_pkt_o.entry),
      .np_drop_i(np_drop),
      .np_drop_entry_i(np_drop_entry),
      .rsp_drop_i(rsp_drop),
      .pipe_pop_i(pipe_pop),
      .pipe_live_i(pipe_live),
      .pipe_head_i(pipe_head),
      .relay_go_i(relay_go),
      .load_i(np_load),
      .queued_free_i(dp_go),
      .queued_entry_i(dp_entry),
      .action_free_i(c1_free || ho_fail_go),
      .action_entry_i(c1_free ? c1_entry_q : handoff_out.pkt.entry),
      .failover_i(c1_failover),
      .ack_apply_o(k2_apply),
      .ack_ok_o(k2_ok),
      .ack_sent_o(k2_sent),
      .ack_entry_o(k2_entry),
      .ack_ahead_o(k2_ahead),
      .ack_upd_o(k2_upd),
      .ack_upd_rec_o(k2_upd_rec),
      .ack_evt_o(k2_evt),
      .ack_evt_rec_o(k2_evt_rec),
      .ack_fail_report_o(k2_fail_report),
      .ack_overflow_o(ack_overflow),
      .ack_parity_err_o(ack_parity_err),
      .reap_go_o(reap_go),
      .reap_entry_o(reap_entry),
      .reap_read_fail_o(reap_read_fail),
      .own_sent_o(own_sent_now),
      .peer_sent_o(peer_sent_now),
      .drop_o(drop_now),
      .arm_o(arm_now),
      .alloc_entry_o(alloc_entry_q),
      .alloc_entry_next_o(alloc_entry_d),
      .free_count_o(free_count_q)
  );

  // Put a sent entry that an ACK has already retired into a resend round at once, so that the
  // action stage frees it without waiting for its timer, also after its destination failed
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      acked_due[i] = ent_acked_q[i] && (ent_state_q[i] == EntSent);
    end
  end

  // Destination order, timers and resend rounds
  qtm_tx_order u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ack_timeout_i(cfg_i.ack_timeout),
      .ent_state_i(ent_state_q),
      .ent_state_next_i(ent_state_d),
      .ent_dst_i(ent_dst_q),
      .ent_fail_i(ent_fail_q),
      .ent_rsp_i(ent_rsp),
      .load_i(np_load),
      .load_entry_i(alloc_entry_q),
      .load_dst_i(txq.req.dst),
      .load_park_i(load_park),
      .sent_i(own_sent_now | peer_sent_now),
      .drop_i(drop_now),
      .arm_i(arm_now),
      .ack_apply_i(k2_apply),
      .ack_entry_i(k2_entry),
      .stuck_due_i(stuck_due | acked_due),
      .np_loaded_i(np_loaded),
      .np_entry_i(np_entry),
      .np_park_i(np_park),
      .nr_valid_i(nr_valid_o),
      .nr_held_entry_i(nr_pkt_o.entry),
      .nr_park_i(nr_park),
      .nr_entry_i(nr_entry),
      .rt_park_i(rt_park),
      .rt_entry_i(rt_pkt_o.entry),
      .push_valid_o(round_push),
      .push_entry_o(round_entry),
      .push_hits_o(round_hits),
      .first_blocked_o(first_blocked),
      .due_o(timer_due),
      .prior_o(ent_prior),
      .pending_o(resend_pending),
      .parked_o(ent_parked),
      .first_o(ent_first),
      .in_np_o(in_np)
  );

  // Entry state and flags
  qtm_tx_entries #(
      .PortIndex(PortIndex)
  ) u_entries (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .own_sent_i(own_sent_now),
      .peer_sent_i(peer_sent_now),
      .drop_i(drop_now),
      .expire_i(round_hits),
      .relay_i(relay_go),
      .relay_entry_i(relay_entry),
      .moved_i(rd_go || nr_redirect),
      .moved_entry_i(rd_go ? rd_entry : redirect_entry),
      .ack_apply_i(k2_apply),
      .ack_sent_i(k2_sent),
      .ack_ok_i(k2_ok),
      .ack_entry_i(k2_entry),
      .action_go_i(c1_go),
      .action_i(c1_action),
      .action_select_i(c1_select_q),
      .action_to_other_i(c1_to_other),
      .action_free_i(c1_free),
      .queued_fail_i(dp_go),
      .queued_fail_entry_i(dp_entry),
      .handoff_fail_i(ho_fail_go),
      .handoff_fail_entry_i(handoff_out.pkt.entry),
      .reap_i(reap_go),
      .reap_entry_i(reap_entry),
      .load_i(np_load),
      .load_entry_i(alloc_entry_q),
      .load_dst_i(txq.req.dst),
      .load_type_i(txq.req.ptype),
      .load_seq_i(txq.seq),
      .load_inc_i(txq.inc),
      .load_sync_i(txq.sync),
      .load_pio_i(txq.pio),
      .load_fails_i(load_fails),
      .load_relay_i(load_relay),
      .load_move_i(load_move),
      .notice_i(flush_seen || txq.reset_valid),
      .notice_node_i(txq.reset_valid ? txq.reset_node : txq.req.dst),
      .notice_rebind_i(!txq.reset_valid),
      .notice_port_i(txq.req.addr[NoticePortBit]),
      .own_upd_i(own_upd_seen),
      .own_upd_op_i(own_upd_op),
      .own_upd_node_i(upd.node),
      .own_upd_port_i(upd.port),
      .peer_upd_i(peer_upd_seen),
      .peer_upd_op_i(handoff_in.upd_op),
      .peer_upd_node_i(handoff_in.upd_node),
      .peer_upd_port_i(handoff_in.upd_port),
      .ent_state_o(ent_state_q),
      .ent_state_next_o(ent_state_d),
      .ent_dst_o(ent_dst_q),
      .ent_seq_o(ent_seq_q),
      .ent_inc_o(ent_inc_q),
      .ent_par_o(ent_par_q),
      .ent_sync_o(ent_sync_q),
      .ent_pio_o(ent_pio_q),
      .ent_read_o(ent_read_q),
      .ent_type_o(ent_type_q),
      .ent_other_o(ent_other_q),
      .ent_retries_o(ent_retries_q),
      .ent_acked_o(ent_acked_q),
      .ent_fail_o(ent_fail_q),
      .ent_move_o(ent_move_q),
      .ent_lane_o(ent_lane_q),
      .ent_relay_o(ent_relay_q),
      .ent_gen_o(ent_gen_q)
  );

  // Action stage, packet registers and read responses
  qtm_tx_sched #(
      .PortIndex(PortIndex)
  ) u_sched (
      .txq(txq),
      .handoff_out(handoff_out),
      .handoff_in(handoff_in),
      .replay(replay),
      .slot(slot),
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .round_push_i(round_push),
      .load_relay_i(load_relay),
      .relay_go_i(relay_go),
      .alloc_entry_i(alloc_entry_q),
      .relay_entry_i(relay_entry),
      .round_entry_i(round_entry),
      .cfg_i(cfg_i),
      .own_down_i(own_down),
      .moved_onlink_i(moved_onlink),
      .room_i(report_room),
      .ack_ahead_i(k2_ahead),
      .ent_dst_i(ent_dst_q),
      .ent_seq_i(ent_seq_q),
      .ent_inc_i(ent_inc_q),
      .ent_acked_i(ent_acked_q),
      .ent_fail_i(ent_fail_q),
      .ent_move_i(ent_move_q),
      .ent_sync_i(ent_sync_q),
      .ent_pio_i(ent_pio_q),
      .ent_read_i(ent_read_q),
      .ent_retries_i(ent_retries_q),
      .ent_other_i(ent_other_q),
      .ent_relay_i(ent_relay_q),
      .ent_first_i(ent_first),
      .np_load_i(np_load),
      .np_req_i(np_req_in),
      .dead_both_i(dead_both),
      .relay_busy_i(relay_busy),
      .relay_fetch_i(relay_fetch),
      .txq_rsp_i(txq_rsp),
      .load_move_i(load_move),
      .np_pkt_i(np_pkt_in),
      .np_take_i(np_take_i),
      .rt_take_i(rt_take_i),
      .first_blocked_i(first_blocked),
      .fr_held_i(fr_held),
      .fr_pkt_i(fr_pkt_o),
      .own_sent_i(own_sent_now),
      .peer_sent_i(peer_sent_now),
      .txq_own_i(txq_bound_own),
      .rsp_fail_i(rsp_fail_seen),
      .fr_ok_i(fr_ok),
      .fr_par_i(fr_par),
      .fr_drop_i(fr_drop),
      .reap_go_i(reap_go),
      .reap_entry_i(reap_entry),
      .nr_take_i(nr_take_i),
      .cp_cancel_i(drain_cancel_o),
      .fr_take_i(fr_take_i),
      .dest_fail_i(dest_fail_o),
      .dest_fail_node_i(dest_fail_node_o),
      .job_take_i(job_take_i),
      .drain_free_i(drain_free_i),
      .drain_free_slot_i(drain_free_slot_i),
      .retry_parity_err_o(retry_parity_err),
      .rt_busy_o(rt_valid_q),
      .c1_entry_o(c1_entry_q),
      .c1_select_o(c1_select_q),
      .c1_dst_o(c1_dst),
      .c1_seq_o(c1_seq),
      .c1_pio_o(c1_pio),
      .c1_read_o(c1_read),
      .c1_go_o(c1_go),
      .c1_action_o(c1_action),
      .c1_replay_o(c1_replay),
      .c1_free_o(c1_free),
      .c1_upd_o(c1_upd),
      .c1_upd_rec_o(c1_upd_rec),
      .c1_evt_o(c1_evt),
      .c1_evt_rec_o(c1_evt_rec),
      .c1_fail_report_o(c1_fail_report),
      .c1_to_other_o(c1_to_other),
      .store_parity_err_o(c1_parity_err),
      .redirect_o(nr_redirect),
      .redirect_entry_o(redirect_entry),
      .np_room_o(np_room_free),
      .np_load_index_o(np_load_index),
      .np_loaded_o(np_loaded),
      .np_dst_o(np_dst),
      .np_park_o(np_park),
      .np_entry_o(np_entry),
      .np_valid_o(np_valid_o),
      .np_pio_o(np_pio_o),
      .np_pkt_o(np_pkt_o),
      .rt_valid_o(rt_valid_o),
      .rt_pkt_o(rt_pkt_o),
      .rt_park_o(rt_park),
      .dp_go_o(dp_go),
      .dp_entry_o(dp_entry),
      .dp_type_o(dp_type),
      .dp_read_fail_o(dp_read_fail),
      .ho_fail_o(ho_fail_go),
      .ho_read_fail_o(ho_read_fail),
      .rt_drop_o(rt_drop),
      .np_drop_o(np_drop),
      .np_drop_entry_o(np_drop_entry),
      .rd_go_o(rd_go),
      .rd_from_rt_o(rd_from_rt),
      .rd_entry_o(rd_entry),
      .rd_dst_o(rd_dst),
      .queue_parity_err_o(queue_parity_err),
      .c1_failover_o(c1_failover),
      .rsp_load_ready_o(rsp_load_ready),
      .fr_to_nr_o(fr_to_nr),
      .fr_behind_o(fr_behind),
      .rsp_drop_o(rsp_drop),
      .back_valid_o(back_valid),
      .back_drop_o(back_drop),
      .back_push_o(back_push),
      .back_entry_o(back_entry),
      .nr_valid_o(nr_valid_o),
      .nr_own_o(nr_own_o),
      .nr_peer_o(nr_peer_o),
      .nr_pkt_o(nr_pkt_o),
      .nr_park_o(nr_park),
      .ent_rsp_o(ent_rsp),
      .nr_entry_o(nr_entry),
      .cp_fail_o(cp_fail),
      .job_valid_o(job_valid_o),
      .job_slot_o(job_slot_o),
      .job_len_o(job_len_o),
      .rsp_parity_err_o(rsp_parity_err),
      .rsp_room_o(rsp_room_o)
  );

  // Hold of the peer's new packets to nodes with older packets still to reach it
  assign handoff_in.np_load = np_load && !txq_rsp && !load_move;
  assign handoff_in.np_load_index = np_load_index;
  assign handoff_in.np_load_dst = txq.req.dst;

  qtm_tx_hold u_hold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .own_down_i(own_down),
      .ent_state_i(ent_state_q),
      .ent_dst_i(ent_dst_q),
      .ent_fail_i(ent_fail_q),
      .ent_move_i(ent_move_q),
      .ent_stuck_i(ent_onlink | stuck_due),
      .load_i(np_load),
      .load_entry_i(alloc_entry_q),
      .peer_load_i(handoff_out.np_load),
      .peer_load_index_i(handoff_out.np_load_index),
      .peer_load_dst_i(handoff_out.np_load_dst),
      .hold_o(handoff_out.hold)
  );

  // Reports to the destination table, the register block and the voter
  logic c1_read_fail;
  logic report_parity_err;

  assign c1_read_fail = c1_fail_report && c1_pio && c1_read;

  qtm_tx_notify #(
      .PortIndex(PortIndex)
  ) u_notify (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ent_dst_i(ent_dst_q),
      .ent_seq_i(ent_seq_q),
      .ent_type_i(ent_type_q),
      .ack_upd_i(k2_upd),
      .ack_upd_rec_i(k2_upd_rec),
      .ack_evt_i(k2_evt),
      .ack_evt_rec_i(k2_evt_rec),
      .ack_fail_i(k2_fail_report),
      .ack_entry_i(k2_entry),
      .ack_overflow_i(ack_overflow),
      .action_upd_i(c1_upd),
      .action_upd_rec_i(c1_upd_rec),
      .action_evt_i(c1_evt),
      .action_evt_rec_i(c1_evt_rec),
      .action_failover_i(c1_failover),
      .action_read_fail_i(c1_read_fail),
      .action_entry_i(c1_entry_q),
      .action_dst_i(c1_dst),
      .action_seq_i(c1_seq),
      .rebind_i(rd_go && rd_from_rt && own_down && !ent_other_q[rd_entry]),
      .rebind_node_i(rd_dst),
      .queued_fail_i(dp_go),
      .queued_entry_i(dp_entry),
      .queued_type_i(dp_type),
      .queued_read_fail_i(dp_read_fail),
      .handoff_fail_i(ho_fail_go),
      .handoff_entry_i(handoff_out.pkt.entry),
      .handoff_type_i(handoff_out.pkt.hdr.ptype),
      .handoff_dst_i(handoff_out.pkt.hdr.dst),
      .handoff_seq_i(handoff_out.pkt.hdr.seq),
      .handoff_read_fail_i(ho_read_fail),
      .reap_i(reap_go),
      .reap_entry_i(reap_entry),
      .reap_read_fail_i(reap_read_fail),
      .stall_evt_i(stall_evt_i),
      .upd(upd),
      .evt(evt),
      .pio_fail(pio_fail),
      .room_o(report_room),
      .parity_err_o(report_parity_err)
  );

  // Fatal errors
  logic fatal_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= c1_parity_err || ack_parity_err || retry_parity_err || report_parity_err ||
          pipe_parity_err || peer_parity_err || queue_parity_err || rsp_parity_err;
    end
  end
  assign fatal_o = fatal_q;

  // The pipeline holds fewer packets than the pipe queue has places. The peer pipe state, the next
  // allocation, the destination order and the round state are read by the bound checker only. The
  // queue's notice of a move is not needed, because a destination's packets are decided in order
  // and the peer holds per node.
  logic prior_fold;
  always_comb begin
    prior_fold = 1'b0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      prior_fold = prior_fold ^ (^ent_prior[i]);
    end
  end

  logic unused;
  assign unused = ^{cfg_i, pipe_overflow, own_skip_q, pipe_valid, peer_pipe_overflow, peer_skip_q,
                    peer_pipe_valid, alloc_entry_d, timer_due, in_np, prior_fold, txq_move_pending,
                    resend_pending, ent_parked};

endmodule
