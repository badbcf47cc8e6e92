// Read response registers, replays and slot release

module qtm_tx_rsp
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic own_down_i,
    input logic dead_both_i,
    qtm_replay_if.tx replay,
    qtm_slot_if.client slot,

    // Entry fields
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic ent_acked_i[TxEntries],
    input logic [TxEntries-1:0] peer_acked_i,
    input logic [TxEntries-1:0] peer_failed_i,
    input logic [DestFails-1:0] dest_fail_i,
    input logic [DestFails-1:0][NodeWidth-1:0] dest_fail_node_i,
    input logic ent_move_i[TxEntries],
    input logic [TxEntries-1:0] own_sent_i,
    input logic [TxEntries-1:0] peer_sent_i,

    // New packets from the queue
    input logic load_i,
    input logic load_rsp_i,
    input logic load_own_i,
    input logic [TxEntryWidth-1:0] load_entry_i,
    input logic [SlotWidth-1:0] load_slot_i,
    input link_pkt_t load_pkt_i,
    input logic load_fail_i,
    input logic [SlotWidth-1:0] load_fail_slot_i,
    output logic load_ready_o,
    input logic np_load_index_i,
    input logic [NewPackets-1:0] np_valid_i,
    input logic [NodeWidth-1:0] np_dst_i[NewPackets],

    // Action stage
    input logic [TxEntryWidth-1:0] retry_head_i,
    output logic head_blocked_o,
    output logic resend_valid_o,
    output logic [TxEntryWidth-1:0] resend_head_o,
    input logic resend_pop_i,
    output logic rq_busy_o,
    input logic [TxEntries-1:0] action_select_i,
    input logic [TxEntryWidth-1:0] action_entry_i,
    input logic action_go_i,
    input logic action_replay_i,
    input logic action_retry_i,
    input logic action_free_i,
    input logic action_handoff_i,
    input logic [MemAddrWidth-1:0] action_addr_i,
    input logic [LenWidth-1:0] action_len_i,
    output logic c1_rsp_o,
    output logic c1_hold_o,
    output logic [SlotWidth-1:0] c1_slot_o,
    output logic c1_done_o,
    output logic c1_err_o,
    output logic c1_peer_o,

    // Retry, handoff and peer registers
    input logic rt_valid_i,
    input logic rt_retired_i,
    input link_pkt_t rt_pkt_i,
    input logic rt_par_i,
    input logic rt_first_i,
    output logic rt_to_nr_o,
    input logic fr_valid_i,
    input logic fr_ok_i,
    input link_pkt_t fr_pkt_i,
    input logic fr_par_i,
    output logic fr_to_nr_o,
    output logic fr_behind_o,
    input logic fr_drop_i,
    input logic ho_busy_i,
    input logic rd_go_i,
    input logic relay_busy_i,
    output logic redirect_o,
    output link_pkt_t redirect_pkt_o,
    output logic redirect_par_o,

    // Failed packets
    input logic dp_go_i,
    input logic [TxEntryWidth-1:0] dp_entry_i,
    input logic ho_fail_i,
    input logic [TxEntryWidth-1:0] ho_entry_i,
    input logic reap_i,
    input logic [TxEntryWidth-1:0] reap_entry_i,

    // Entries dropped or given up here, counted as sent
    output logic [TxEntries-1:0] drop_o,

    // Peer responses reported back
    output logic back_valid_o,
    output logic back_drop_o,
    output logic back_push_o,
    output logic [TxEntryWidth-1:0] back_entry_o,

    // Link and drain
    output logic nr_valid_o,
    output logic nr_own_o,
    output logic nr_peer_o,
    output link_pkt_t nr_pkt_o,
    output logic [NewPackets-1:0] np_behind_o,
    input logic nr_blocked_i,
    output logic nr_park_o,
    output logic [TxEntries-1:0] ent_rsp_o,
    output logic [TxEntryWidth-1:0] nr_entry_o,
    input logic nr_take_i,
    input logic cp_cancel_i,
    input logic fr_take_i,
    output logic cp_fail_o,
    output logic job_valid_o,
    output logic [SlotWidth-1:0] job_slot_o,
    output logic [LenWidth-1:0] job_len_o,
    input logic job_take_i,
    input logic drain_free_i,
    input logic [SlotWidth-1:0] drain_free_slot_i,
    output logic rsp_room_o,
    output logic parity_err_o
);

  // Read response entries: slot held and not yet drained, replay asked, replay answered,
  // error verdict, and resend on the peer port
  logic ent_rsp_q[TxEntries];
  logic ent_hold_q[TxEntries];
  logic [SlotWidth-1:0] ent_slot_q[TxEntries];
  logic ent_wait_q[TxEntries];
  logic ent_done_q[TxEntries];
  logic ent_err_q[TxEntries];
  logic ent_peer_q[TxEntries];

  // Response register
  logic nr_valid_q;
  logic nr_own_q;
  logic nr_resend_q;
  logic nr_first_q;
  logic nr_par_q;
  link_pkt_t nr_pkt_q;

  // Committed response
  logic cp_valid_q;
  logic cp_own_q;
  logic cp_resend_q;
  logic cp_orphan_q;
  link_pkt_t cp_pkt_q;

  // Mark the entries failed or retired by an ACK, in both tables
  logic [TxEntries-1:0] ent_retired;
  logic [TxEntries-1:0] peer_retired;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      ent_retired[i] = ent_fail_i[i] || ent_acked_i[i];
    end
  end

  assign peer_retired = peer_acked_i | peer_failed_i;

  // Read the entry in the action stage
  always_comb begin
    c1_rsp_o  = 1'b0;
    c1_hold_o = 1'b0;
    c1_slot_o = '0;
    c1_done_o = 1'b0;
    c1_err_o  = 1'b0;
    c1_peer_o = 1'b0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (action_select_i[i]) begin
        c1_rsp_o  = c1_rsp_o | ent_rsp_q[i];
        c1_hold_o = c1_hold_o | ent_hold_q[i];
        c1_slot_o = c1_slot_o | ent_slot_q[i];
        c1_done_o = c1_done_o | ent_done_q[i];
        c1_err_o  = c1_err_o | ent_err_q[i];
        c1_peer_o = c1_peer_o | ent_peer_q[i];
      end
    end
  end

  // Queue replay verdicts for the action stage, ahead of the retries
  logic done_hit;
  logic resend_parity_err;
  logic [TxEntryWidth:0] resend_count;
  logic resend_overflow;

  assign done_hit = replay.done_valid && (replay.done_port == PortIndex) &&
      ent_wait_q[replay.done_entry];

  qtm_tx_fifo #(
      .Width (TxEntryWidth),
      .Depth (TxEntries),
      .Writes(1)
  ) u_resend_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(done_hit),
      .data_i(replay.done_entry),
      .valid_o(resend_valid_o),
      .pop_i(resend_pop_i),
      .data_o(resend_head_o),
      .count_o(resend_count),
      .overflow_o(resend_overflow),
      .parity_err_o(resend_parity_err)
  );

  // A retry waits at the head of its queue while a response to the same destination waits for
  // its replay or for the link, so that it does not arrive ahead of that response and get
  // dropped out of order once more. Waiting at the head keeps the retries in expiry order.
  logic [NodeWidth-1:0] head_dst;
  logic [TxEntries-1:0] replay_hits;
  logic resend_ahead;

  assign head_dst = ent_dst_i[retry_head_i];

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      replay_hits[i] = (ent_wait_q[i] || ent_done_q[i]) && (ent_dst_i[i] == head_dst) &&
          (retry_head_i != TxEntryWidth'(i));
    end
  end

  assign resend_ahead = (nr_valid_q && nr_own_q && nr_resend_q &&
      (nr_pkt_q.hdr.dst == head_dst)) ||
      (cp_valid_q && cp_own_q && cp_resend_q && !cp_orphan_q && (cp_pkt_q.hdr.dst == head_dst)) ||
      (rt_valid_i && rt_pkt_i.has_slot && (rt_pkt_i.hdr.dst == head_dst));
  assign head_blocked_o = ((replay_hits != '0) || resend_ahead) && !ent_acked_i[retry_head_i] &&
      !ent_fail_i[retry_head_i];

  // Ask for a replay of a read response whose slot was drained
  logic rq_valid_q;
  logic [MemAddrWidth-1:0] rq_addr_q;
  logic [LenWidth-1:0] rq_len_q;
  logic [TxEntryWidth-1:0] rq_entry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
      rq_addr_q  <= '0;
      rq_len_q   <= '0;
      rq_entry_q <= '0;
    end else if (action_go_i && action_replay_i) begin
      rq_valid_q <= 1'b1;
      rq_addr_q  <= action_addr_i;
      rq_len_q   <= action_len_i;
      rq_entry_q <= action_entry_i;
    end else if (replay.req_ready) begin
      rq_valid_q <= 1'b0;
    end
  end

  assign replay.req_valid = rq_valid_q;
  assign replay.req_port = PortIndex;
  assign replay.req_entry = rq_entry_q;
  assign replay.req_addr = rq_addr_q;
  assign replay.req_len = rq_len_q;
  assign rq_busy_o = rq_valid_q;

  // Fill the response register: replays and peer packets go ahead of new responses
  logic nr_free;
  logic rt_want_nr;
  logic fr_want_nr;
  logic load_to_nr;
  logic nr_drop;
  logic nr_peer_retired;
  logic nr_redirect;
  logic nr_fr_drop;
  logic nr_leaving;
  logic nr_park;
  logic nr_sent_back;
  logic cp_abandon;
  logic cp_leaving;
  logic cp_failed;
  logic cp_fail_go;
  logic cp_fail_back;

  assign cp_leaving = nr_take_i || cp_cancel_i;

  assign nr_free = !nr_valid_q || job_take_i;
  assign rt_want_nr = rt_valid_i && rt_pkt_i.has_slot && !own_down_i && !dead_both_i &&
      !rt_retired_i;
  assign fr_want_nr = fr_valid_i && fr_pkt_i.has_slot && fr_ok_i && !own_down_i;
  assign rt_to_nr_o = rt_want_nr && nr_free;
  assign fr_to_nr_o = fr_want_nr && nr_free && !rt_want_nr;
  assign load_to_nr = load_i && load_rsp_i && load_own_i;
  assign load_ready_o = !load_own_i || (nr_free && !rt_want_nr && !fr_want_nr);
  assign nr_leaving = job_take_i || nr_drop || nr_redirect || nr_fr_drop || nr_park;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nr_valid_q  <= 1'b0;
      nr_own_q    <= 1'b0;
      nr_resend_q <= 1'b0;
      nr_first_q  <= 1'b0;
      nr_par_q    <= 1'b0;
      nr_pkt_q    <= '0;
    end else if (rt_to_nr_o || fr_to_nr_o || load_to_nr) begin
      nr_valid_q  <= 1'b1;
      nr_own_q    <= !fr_to_nr_o;
      nr_resend_q <= rt_to_nr_o;
      nr_first_q  <= !rt_to_nr_o || rt_first_i;
      if (rt_to_nr_o) begin
        nr_par_q <= rt_par_i;
        nr_pkt_q <= rt_pkt_i;
      end else if (fr_to_nr_o) begin
        nr_par_q <= fr_par_i;
        nr_pkt_q <= fr_pkt_i;
      end else begin
        nr_par_q <= pkt_parity(load_pkt_i);
        nr_pkt_q <= load_pkt_i;
      end
    end else if (nr_leaving) begin
      nr_valid_q <= 1'b0;
    end
  end

  // Hold the committed response while its slot is read and it waits for the link. One left on
  // a stalled link is given up, so that its entry times out and is replayed on the other port.
  // It still leaves if the link resumes, and is then not reported.
  assign cp_abandon = own_down_i && cp_valid_q && !cp_orphan_q && !cp_leaving && !fr_drop_i &&
      !nr_fr_drop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cp_valid_q  <= 1'b0;
      cp_own_q    <= 1'b0;
      cp_resend_q <= 1'b0;
      cp_orphan_q <= 1'b0;
      cp_pkt_q    <= '0;
    end else if (job_take_i) begin
      cp_valid_q  <= 1'b1;
      cp_own_q    <= nr_own_q;
      cp_resend_q <= nr_resend_q;
      cp_orphan_q <= 1'b0;
      cp_pkt_q    <= nr_pkt_q;
    end else if (cp_leaving) begin
      cp_valid_q <= 1'b0;
    end else if (cp_abandon) begin
      cp_orphan_q <= 1'b1;
    end
  end

  // Keep each new packet behind an older response to the same destination
  logic [NewPackets-1:0] np_after_nr_q;
  logic [NewPackets-1:0] np_after_cp_q;
  logic [NewPackets-1:0] np_load;
  logic nr_fill;

  assign nr_fill = rt_to_nr_o || fr_to_nr_o || load_to_nr;

  for (genvar i = 0; i < NewPackets; i++) begin : g_np_after
    assign np_load[i] = load_i && !load_rsp_i && (np_load_index_i == 1'(i));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        np_after_nr_q[i] <= 1'b0;
        np_after_cp_q[i] <= 1'b0;
      end else begin
        if (nr_fill) begin
          np_after_nr_q[i] <= np_load[i];
        end else if (np_load[i]) begin
          np_after_nr_q[i] <= nr_valid_q && !nr_leaving;
        end else if (nr_leaving) begin
          np_after_nr_q[i] <= 1'b0;
        end
        if (job_take_i) begin
          np_after_cp_q[i] <= np_after_nr_q[i] || np_load[i];
        end else if (np_load[i]) begin
          np_after_cp_q[i] <= cp_valid_q && !cp_leaving;
        end else if (cp_leaving) begin
          np_after_cp_q[i] <= 1'b0;
        end
      end
    end

    assign np_behind_o[i] = np_valid_i[i] &&
        ((np_after_nr_q[i] && nr_valid_q && (nr_pkt_q.hdr.dst == np_dst_i[i])) ||
        (np_after_cp_q[i] && cp_valid_q && (cp_pkt_q.hdr.dst == np_dst_i[i])));
  end

  // Note a destination that fails here while its response waits in either register. The peer
  // table's own failures come through its fail flags, a cycle later than this port's notice.
  logic nr_doom_q;
  logic cp_doom_q;
  logic nr_fail_now;
  logic cp_fail_now;
  logic fr_fail_now;

  assign nr_fail_now = dest_failed(dest_fail_i, dest_fail_node_i, nr_pkt_q.hdr.dst);
  assign cp_fail_now = dest_failed(dest_fail_i, dest_fail_node_i, cp_pkt_q.hdr.dst);
  assign fr_fail_now = dest_failed(dest_fail_i, dest_fail_node_i, fr_pkt_i.hdr.dst);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nr_doom_q <= 1'b0;
      cp_doom_q <= 1'b0;
    end else begin
      if (nr_fill) begin
        nr_doom_q <= fr_to_nr_o && fr_fail_now;
      end else begin
        nr_doom_q <= nr_valid_q && (nr_doom_q || nr_fail_now);
      end
      if (job_take_i) begin
        cp_doom_q <= nr_doom_q || nr_fail_now;
      end else begin
        cp_doom_q <= cp_valid_q && (cp_doom_q || cp_fail_now);
      end
    end
  end

  // Keep a peer packet behind an older peer response to its node that waits here for its slot
  // read, because the peer handed the response over first
  assign fr_behind_o = !fr_pkt_i.has_slot &&
      ((nr_valid_q && !nr_own_q && (nr_pkt_q.hdr.dst == fr_pkt_i.hdr.dst)) ||
      (cp_valid_q && !cp_own_q && !cp_orphan_q && (cp_pkt_q.hdr.dst == fr_pkt_i.hdr.dst)));

  // Park a new response that must wait behind older packets of its destination in its table
  // entry, so that the register stays free for resends. That is the case while an older packet
  // to its node waits to be sent again, or while an older new packet to its node is queued. One
  // whose destination was rebound to the peer port is parked too, so that the action stage
  // relays it behind the packets of its node still on this link.
  logic [NewPackets-1:0] nr_after_np_q;

  for (genvar i = 0; i < NewPackets; i++) begin : g_nr_after
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        nr_after_np_q[i] <= 1'b0;
      end else if (load_to_nr) begin
        nr_after_np_q[i] <= np_valid_i[i] && (np_dst_i[i] == load_pkt_i.hdr.dst);
      end else if (np_load[i] || !np_valid_i[i]) begin
        nr_after_np_q[i] <= 1'b0;
      end
    end
  end

  assign nr_park = nr_valid_q && nr_own_q && nr_first_q && !ent_retired[nr_pkt_q.entry] &&
      !own_down_i && (nr_blocked_i || ((nr_after_np_q & np_valid_i) != '0) ||
      ent_move_i[nr_pkt_q.entry]);
  assign nr_park_o = nr_park;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      ent_rsp_o[i] = ent_rsp_q[i] && ent_hold_q[i];
    end
  end
  assign nr_entry_o = nr_pkt_q.entry;

  // Drop an own response whose destination went down, or whose entry an ACK retired, before its
  // slot was read. It then counts as sent, so the reaper or the action stage frees its entry.
  assign nr_drop = nr_valid_q && nr_own_q && ent_retired[nr_pkt_q.entry];

  // While this port is down, move an own response whose slot is not being read to the peer
  // port, and drop a peer response so that the peer's timer replays it. Drop a peer response
  // whose entry an ACK retired or whose destination failed too, so that it is not sent again
  // and the peer table frees its entry once it is reported back.
  assign nr_peer_retired = nr_valid_q && !nr_own_q && (peer_retired[nr_pkt_q.entry] || nr_doom_q);
  assign nr_redirect = own_down_i && nr_valid_q && nr_own_q && !ent_retired[nr_pkt_q.entry] &&
      !ho_busy_i && !action_handoff_i && !rd_go_i && !relay_busy_i;
  assign nr_fr_drop = (own_down_i || nr_peer_retired) && nr_valid_q && !nr_own_q && !fr_drop_i &&
      !fr_take_i && !nr_sent_back;
  assign redirect_o = nr_redirect;
  assign redirect_pkt_o = nr_pkt_q;
  assign redirect_par_o = nr_par_q;

  // Hide a committed response whose destination failed from the link, and take it back with its
  // slot read. An own one counts as sent, so that the reaper frees and counts its entry, and a
  // peer one is reported back as dropped, when the report is free. No new slot read starts in
  // the cycle of a take-back.
  assign cp_failed = cp_valid_q && (cp_doom_q || (cp_own_q ? ent_fail_i[cp_pkt_q.entry] :
      peer_failed_i[cp_pkt_q.entry]));
  assign cp_fail_go = cp_failed && (cp_own_q || cp_orphan_q || (!fr_drop_i && !nr_fr_drop &&
      !fr_take_i));
  assign cp_fail_back = cp_fail_go && !cp_own_q && !cp_orphan_q;
  assign cp_fail_o = cp_fail_go;

  assign nr_valid_o = cp_valid_q && !cp_failed;
  assign nr_own_o = cp_own_q && !cp_orphan_q;
  assign nr_peer_o = !cp_own_q && !cp_orphan_q;
  assign nr_pkt_o = cp_pkt_q;
  assign job_valid_o = nr_valid_q && !(nr_own_q && ent_retired[nr_pkt_q.entry]) &&
      !nr_peer_retired && !own_down_i && !nr_park && (!cp_valid_q || nr_take_i);
  assign job_slot_o = nr_pkt_q.slot;
  assign job_len_o = nr_pkt_q.hdr.len;
  assign rsp_room_o = rst_ni && !nr_valid_q && !rt_want_nr && !fr_want_nr;

  // Report peer responses back: sent when the first beat is scheduled, dropped when left on a
  // stalled link
  assign nr_sent_back = nr_take_i && !cp_own_q && !cp_orphan_q;
  assign back_valid_o = nr_sent_back || (cp_abandon && !cp_own_q) || nr_fr_drop || cp_fail_back;
  assign back_drop_o = !nr_sent_back;
  assign back_push_o = nr_sent_back;
  assign back_entry_o = (nr_sent_back || cp_abandon || cp_fail_back) ? cp_pkt_q.entry :
      nr_pkt_q.entry;

  // Count own responses dropped or given up as sent
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      drop_o[i] = (nr_drop && (nr_pkt_q.entry == TxEntryWidth'(i))) ||
          ((cp_abandon || cp_fail_go) && cp_own_q && !cp_orphan_q &&
          (cp_pkt_q.entry == TxEntryWidth'(i)));
    end
  end

  // Follow the slot of every read response until it is drained or freed
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        ent_rsp_q[i]  <= 1'b0;
        ent_hold_q[i] <= 1'b0;
        ent_slot_q[i] <= '0;
        ent_wait_q[i] <= 1'b0;
        ent_done_q[i] <= 1'b0;
        ent_err_q[i]  <= 1'b0;
        ent_peer_q[i] <= 1'b0;
      end
    end else begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (own_sent_i[i] || peer_sent_i[i] || drop_o[i]) begin
          ent_hold_q[i] <= 1'b0;
        end
        if (action_go_i && action_select_i[i]) begin
          ent_done_q[i] <= 1'b0;
          if (action_replay_i) begin
            ent_wait_q[i] <= 1'b1;
            ent_peer_q[i] <= !action_retry_i;
          end
        end
        if (done_hit && (replay.done_entry == TxEntryWidth'(i))) begin
          ent_wait_q[i] <= 1'b0;
          ent_done_q[i] <= 1'b1;
          ent_err_q[i]  <= replay.done_err;
          ent_slot_q[i] <= replay.done_slot;
          ent_hold_q[i] <= !replay.done_err;
        end
        if (load_i && (load_entry_i == TxEntryWidth'(i))) begin
          ent_rsp_q[i]  <= load_rsp_i;
          ent_hold_q[i] <= load_rsp_i;
          ent_slot_q[i] <= load_slot_i;
          ent_wait_q[i] <= 1'b0;
          ent_done_q[i] <= 1'b0;
          ent_err_q[i]  <= 1'b0;
          ent_peer_q[i] <= 1'b0;
        end
      end
    end
  end

  // Free slots, eight writers a cycle. A slot is held by one entry or register at a time, so
  // the set never overflows and needs no room check.
  localparam int unsigned FreeWrites = 8;

  logic [FreeWrites-1:0] free_push;
  logic [FreeWrites-1:0][SlotWidth-1:0] free_data;
  logic free_parity_err;

  always_comb begin
    free_push[0] = drain_free_i;
    free_data[0] = drain_free_slot_i;
    free_push[1] = action_free_i && c1_hold_o;
    free_data[1] = c1_slot_o;
    free_push[2] = dp_go_i && ent_hold_q[dp_entry_i];
    free_data[2] = ent_slot_q[dp_entry_i];
    free_push[3] = fr_drop_i && fr_pkt_i.has_slot;
    free_data[3] = fr_pkt_i.slot;
    free_push[4] = load_fail_i;
    free_data[4] = load_fail_slot_i;
    free_push[5] = nr_drop || nr_fr_drop;
    free_data[5] = nr_pkt_q.slot;
    free_push[6] = reap_i && ent_hold_q[reap_entry_i];
    free_data[6] = ent_slot_q[reap_entry_i];
    free_push[7] = ho_fail_i && ent_hold_q[ho_entry_i];
    free_data[7] = ent_slot_q[ho_entry_i];
  end

  qtm_tx_free_slots #(
      .Writes(FreeWrites)
  ) u_free_slots (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(free_push),
      .slot_i(free_data),
      .valid_o(slot.free_valid),
      .slot_o(slot.free_slot),
      .parity_err_o(free_parity_err)
  );

  assign slot.alloc_ready = 1'b0;

  assign parity_err_o = free_parity_err || resend_parity_err || (nr_valid_q && (pkt_parity(
      nr_pkt_q
  ) != nr_par_q));

  // The resend queue holds every entry at most once. The slot offer of this port is never taken,
  // because replays allocate on the comparator's port.
  logic unused;
  assign unused = ^{resend_count, resend_overflow, slot.alloc_valid, slot.alloc_slot};

endmodule
