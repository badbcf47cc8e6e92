// New packet, retry and handoff registers

module qtm_tx_queue
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic own_down_i,
    input logic dead_both_i,
    input logic relay_busy_i,
    input logic relay_pending_i,
    input logic fetch_rt_i,
    input logic [NewPackets-1:0] fetch_np_i,
    input logic moved_onlink_i,
    input logic room_i,
    input logic ent_acked_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic ent_pio_i[TxEntries],
    input logic ent_read_i[TxEntries],
    input logic ent_move_i[TxEntries],

    // Action stage
    input logic action_valid_i,
    input logic action_go_i,
    input logic action_retry_i,
    input logic action_handoff_i,
    input logic action_first_i,
    input link_pkt_t action_pkt_i,
    input logic action_par_i,

    // Read responses
    input logic rt_to_nr_i,
    input logic redirect_i,
    input link_pkt_t redirect_pkt_i,
    input logic redirect_par_i,

    // New packet from the queue
    input logic load_i,
    input logic load_pio_i,
    input link_pkt_t load_pkt_i,
    output logic np_room_o,
    output logic np_load_index_o,
    output logic [NewPackets-1:0] np_loaded_o,
    output logic [NodeWidth-1:0] np_dst_o[NewPackets],
    input logic [NewPackets-1:0] np_behind_i,
    input logic [NewPackets-1:0] np_rsp_behind_i,
    input logic [NewPackets-1:0] np_park_i,
    output logic [NewPackets-1:0] np_park_o,
    output logic [TxEntryWidth-1:0] np_entry_o[NewPackets],

    // Packets for the link
    output logic np_valid_o,
    output logic np_pio_o,
    output link_pkt_t np_pkt_o,
    input logic np_take_i,
    output logic rt_valid_o,
    output link_pkt_t rt_pkt_o,
    input logic rt_take_i,
    input logic rt_park_i,
    output logic rt_park_o,
    output logic rt_first_o,

    // Packets for the peer port
    output logic ho_valid_o,
    output link_pkt_t ho_pkt_o,
    output logic ho_par_o,
    input logic ho_ready_i,
    input logic [NewPackets-1:0] peer_hold_i,
    input logic fr_held_i,
    input logic [NodeWidth-1:0] fr_dst_i,

    // Register state and outcomes
    output logic np_busy_o,
    output logic rt_busy_o,
    output logic rt_par_o,
    output logic rt_retired_o,
    output logic ho_busy_o,
    output logic dp_go_o,
    output logic [TxEntryWidth-1:0] dp_entry_o,
    output pkt_type_e dp_type_o,
    output logic dp_read_fail_o,
    output logic ho_fail_o,
    output logic ho_read_fail_o,
    output logic rt_drop_o,
    output logic np_drop_o,
    output logic [TxEntryWidth-1:0] np_drop_entry_o,
    output logic rd_go_o,
    output logic rd_from_rt_o,
    output logic [TxEntryWidth-1:0] rd_entry_o,
    output logic [NodeWidth-1:0] rd_dst_o,
    input logic acked_room_i,
    output logic acked_go_o,
    output logic [TxEntryWidth-1:0] acked_entry_o,
    output logic parity_err_o
);

  // Retry register, which also takes parked first sends
  logic rt_valid_q;
  logic rt_first_q;
  logic rt_par_q;
  link_pkt_t rt_pkt_q;
  logic rt_park;

  // New packet registers. The older of two loaded ones is np_old_q.
  logic [NewPackets-1:0] np_valid_q;
  logic [NewPackets-1:0] np_pio_q;
  logic [NewPackets-1:0] np_par_q;
  link_pkt_t np_pkt_q[NewPackets];
  logic np_old_q;
  logic np_head;
  logic np_tail;

  assign np_head = (np_valid_q[0] && np_valid_q[1]) ? np_old_q : np_valid_q[1];
  assign np_tail = !np_head;

  // Handoff register
  logic ho_valid_q;
  logic ho_par_q;
  link_pkt_t ho_pkt_q;

  // Take a packet whose entry an ACK has retired out of the retry or handoff register, so that it
  // is not sent again, and queue its entry for the action stage, which frees it
  logic rt_acked;
  logic ho_acked;
  logic rt_live;
  logic ho_live;

  assign rt_acked = rt_valid_q && ent_acked_i[rt_pkt_q.entry];
  assign ho_acked = ho_valid_q && ent_acked_i[ho_pkt_q.entry];
  assign rt_live = rt_valid_q && !rt_acked;
  assign ho_live = ho_valid_q && !ho_acked;
  assign acked_go_o = (rt_acked || ho_acked) && acked_room_i;
  assign acked_entry_o = rt_acked ? rt_pkt_q.entry : ho_pkt_q.entry;

  // Fail a queued packet whose destination went down before it was sent
  logic rt_doomed;
  logic [NewPackets-1:0] np_doomed;
  logic ho_doomed;
  logic dp_go;
  logic dp_from_rt;
  logic dp_from_np;
  logic dp_index;
  logic [TxEntryWidth-1:0] dp_entry;
  logic ho_fail_go;

  assign rt_doomed = rt_live && ent_fail_i[rt_pkt_q.entry];
  for (genvar i = 0; i < NewPackets; i++) begin : g_np_doomed
    assign np_doomed[i] = np_valid_q[i] && ent_fail_i[np_pkt_q[i].entry];
  end
  assign ho_doomed = ho_live && ent_fail_i[ho_pkt_q.entry];
  assign dp_from_rt = rt_doomed;
  assign dp_from_np = !rt_doomed;
  assign dp_index = np_doomed[np_head] ? np_head : np_tail;
  assign dp_entry = dp_from_rt ? rt_pkt_q.entry : np_pkt_q[dp_index].entry;
  assign dp_go = (rt_doomed || (np_doomed != '0)) && room_i && !action_valid_i;
  assign dp_read_fail_o = dp_go && ent_pio_i[dp_entry] && ent_read_i[dp_entry];
  assign dp_type_o = dp_from_rt ? rt_pkt_q.hdr.ptype : np_pkt_q[dp_index].hdr.ptype;

  // A doomed handoff may hold up the action stage, so it goes whenever that stage does not act
  assign ho_fail_go = ho_doomed && room_i && !action_go_i && !dp_go;
  assign ho_read_fail_o = ho_fail_go && ent_pio_i[ho_pkt_q.entry] && ent_read_i[ho_pkt_q.entry];

  // Count queued packets that meet a dead link as sent
  logic rt_drop;
  logic np_drop;

  // Drop the new packets in order, one a cycle
  assign rt_drop = rt_live && dead_both_i && !rt_doomed;
  assign np_drop = np_valid_q[np_head] && dead_both_i && !np_doomed[np_head];

  // Send queued packets of a down port on the peer port
  logic rd_go;
  logic rd_down_go;
  logic rd_move_go;
  logic rd_from_rt;
  link_pkt_t rd_pkt;
  logic rd_par;

  // A resend in the retry register is older than the relays of its destination, so it goes
  // first. New packets wait for the relays, for a relayed response of their node that is
  // fetched again, and for an older response of their node in the response registers, which is
  // handed over after them otherwise. One that waits for its node only lets packets to other
  // nodes pass.
  logic rt_down_ok;
  logic np_head_down_ok;
  logic np_tail_down_ok;

  assign rt_down_ok = rt_live && (!rt_first_q || (!relay_busy_i && !fetch_rt_i));
  assign np_head_down_ok = np_valid_q[np_head] && !relay_busy_i && !fetch_np_i[np_head] &&
      !np_rsp_behind_i[np_head] &&
      !(rt_valid_q && (rt_pkt_q.hdr.dst == np_pkt_q[np_head].hdr.dst));
  assign np_tail_down_ok = np_valid_q[np_tail] && !relay_busy_i && !fetch_np_i[np_tail] &&
      !np_rsp_behind_i[np_tail] &&
      !(rt_valid_q && (rt_pkt_q.hdr.dst == np_pkt_q[np_tail].hdr.dst)) &&
      !(np_valid_q[np_head] && (np_pkt_q[np_head].hdr.dst == np_pkt_q[np_tail].hdr.dst));
  assign rd_down_go = own_down_i && (rt_down_ok || np_head_down_ok || np_tail_down_ok);

  // Hand a queued packet whose destination moved to the peer port before it is sent here. Only
  // relays still to be handed over go first, because packets on the link have already started.
  logic rt_moved;
  logic [NewPackets-1:0] np_moved_each;
  logic np_moved;
  logic rd_np_index;

  assign rt_moved = rt_live && ent_move_i[rt_pkt_q.entry] && !rt_pkt_q.has_slot;
  for (genvar i = 0; i < NewPackets; i++) begin : g_np_moved
    assign np_moved_each[i] = np_valid_q[i] && ent_move_i[np_pkt_q[i].entry];
  end
  assign np_moved = np_moved_each != '0;

  // A moved packet still on this link, or taken off a stuck link and not yet in its resend
  // round, may be older than the ones queued here, so they wait for it. A moved new packet also
  // waits behind a resend round of its node.
  assign rd_move_go = !own_down_i && (rt_moved || np_moved) && !relay_pending_i &&
      !moved_onlink_i && (rt_moved || !np_behind_i[rd_np_index]);

  // Hand over the oldest packet that may go when down, else the older moved one
  always_comb begin
    if (own_down_i) begin
      rd_np_index = np_head_down_ok ? np_head : np_tail;
    end else begin
      rd_np_index = np_moved_each[np_head] ? np_head : np_tail;
    end
  end
  assign rd_from_rt = own_down_i ? rt_down_ok : rt_moved;
  assign rd_go = (rd_down_go || rd_move_go) && !rt_doomed && (np_doomed == '0) && room_i &&
      !ho_valid_q && !action_handoff_i;
  assign rd_pkt = rd_from_rt ? rt_pkt_q : np_pkt_q[rd_np_index];
  assign rd_par = rd_from_rt ? rt_par_q : np_par_q[rd_np_index];

  // Load the handoff register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ho_valid_q <= 1'b0;
      ho_par_q   <= 1'b0;
      ho_pkt_q   <= '0;
    end else if (action_handoff_i) begin
      ho_valid_q <= 1'b1;
      ho_par_q   <= action_par_i;
      ho_pkt_q   <= action_pkt_i;
    end else if (rd_go) begin
      ho_valid_q <= 1'b1;
      ho_par_q   <= rd_par;
      ho_pkt_q   <= rd_pkt;
    end else if (redirect_i) begin
      ho_valid_q <= 1'b1;
      ho_par_q   <= redirect_par_i;
      ho_pkt_q   <= redirect_pkt_i;
    end else if ((ho_valid_o && ho_ready_i) || ho_fail_go || (acked_go_o && !rt_acked)) begin
      ho_valid_q <= 1'b0;
    end
  end

  assign ho_valid_o = ho_live && !ho_doomed;
  assign ho_pkt_o   = ho_pkt_q;
  assign ho_par_o   = ho_par_q;

  // Load the retry register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rt_valid_q <= 1'b0;
      rt_first_q <= 1'b0;
      rt_par_q   <= 1'b0;
      rt_pkt_q   <= '0;
    end else if (action_retry_i) begin
      rt_valid_q <= 1'b1;
      rt_first_q <= action_first_i;
      rt_par_q   <= action_par_i;
      rt_pkt_q   <= action_pkt_i;
    end else if (rt_take_i || (rd_go && rd_from_rt) || (dp_go && dp_from_rt) || rt_drop ||
                 rt_to_nr_i || rt_park || (acked_go_o && rt_acked)) begin
      rt_valid_q <= 1'b0;
    end
  end

  // Park a first send again when an older packet of its destination must be sent again first,
  // so that the register stays free for that resend
  assign rt_park = rt_live && rt_first_q && rt_park_i && !own_down_i && !rt_doomed &&
      !dead_both_i && !rt_moved && !rt_pkt_q.has_slot;
  assign rt_park_o = rt_park;
  assign rt_first_o = rt_first_q;

  // A response with a payload leaves through the response register
  assign rt_valid_o = rt_live && !own_down_i && !rt_doomed && !dead_both_i && !rt_moved &&
      !rt_pkt_q.has_slot && !(rt_first_q && rt_park_i);
  assign rt_pkt_o = rt_pkt_q;

  // Free a new packet register as it leaves
  logic np_select;
  logic [NewPackets-1:0] np_leave;
  logic [NewPackets-1:0] np_free;
  logic np_load_index;

  // Park a new packet that must wait behind older packets of its destination in its table
  // entry, so that it frees the register for packets to other destinations
  logic [NewPackets-1:0] np_park;

  for (genvar i = 0; i < NewPackets; i++) begin : g_np_park
    assign np_park[i] = np_valid_q[i] && np_park_i[i] && !own_down_i && !dead_both_i &&
        !np_doomed[i] && !np_moved_each[i] && !(np_take_i && (np_select == 1'(i)));
    assign np_entry_o[i] = np_pkt_q[i].entry;
  end

  assign np_park_o = np_park;

  for (genvar i = 0; i < NewPackets; i++) begin : g_np_leave
    assign np_leave[i] = (np_take_i && (np_select == 1'(i))) || np_park[i] ||
        (rd_go && !rd_from_rt && (rd_np_index == 1'(i))) ||
        (dp_go && dp_from_np && (dp_index == 1'(i))) || (np_drop && (np_head == 1'(i)));
    assign np_free[i] = !np_valid_q[i] || np_leave[i];
  end

  assign np_load_index = !np_free[0];
  assign np_room_o = np_free != '0;

  // Load a new packet into a free register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      np_valid_q <= '0;
      np_pio_q   <= '0;
      np_par_q   <= '0;
      np_old_q   <= 1'b0;
      for (int unsigned i = 0; i < NewPackets; i++) begin
        np_pkt_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NewPackets; i++) begin
        if (load_i && (np_load_index == 1'(i))) begin
          np_valid_q[i] <= 1'b1;
          np_pio_q[i]   <= load_pio_i;
          np_par_q[i]   <= pkt_parity(load_pkt_i);
          np_pkt_q[i]   <= load_pkt_i;
        end else if (np_leave[i]) begin
          np_valid_q[i] <= 1'b0;
        end
      end
      if (load_i) begin
        np_old_q <= np_free[!np_load_index] ? np_load_index : !np_load_index;
      end
    end
  end

  // Send a new packet only after the older packets of its node that the peer hands over. A
  // destination rebound from a stalled port would otherwise see a later packet first.
  logic [NewPackets-1:0] np_behind;
  logic [NewPackets-1:0] np_ready;

  for (genvar i = 0; i < NewPackets; i++) begin : g_np_ready
    assign np_behind[i] = peer_hold_i[i] || (fr_held_i && (fr_dst_i == np_pkt_q[i].hdr.dst)) ||
        np_behind_i[i];
    assign np_ready[i] = np_valid_q[i] && !own_down_i && !np_doomed[i] && !dead_both_i &&
        !np_moved_each[i] && !np_behind[i];
    assign np_dst_o[i] = np_pkt_q[i].hdr.dst;
  end

  // Let the younger packet pass one that waits for an older response, but only to another
  // destination, so that every destination still sees its packets in sequence order. A PIO
  // packet passes a packet that is not PIO, so that it goes first at the next boundary.
  logic np_pass;
  logic np_tail_ok;
  logic np_head_ok;

  assign np_pass = (np_valid_q == '1) && (np_pkt_q[0].hdr.dst != np_pkt_q[1].hdr.dst);
  assign np_head_ok = np_ready[np_head];
  assign np_tail_ok = np_ready[np_tail] && np_pass;
  assign np_select = (np_tail_ok && (!np_head_ok || (np_pio_q[np_tail] && !np_pio_q[np_head]))) ?
      np_tail : np_head;

  assign np_valid_o = np_head_ok || np_tail_ok;
  assign np_pio_o = np_pio_q[np_select];
  assign np_pkt_o = np_pkt_q[np_select];
  assign np_load_index_o = np_load_index;
  assign np_loaded_o = np_valid_q;

  // Check the parity of the packet registers where they feed the link or the peer
  logic [NewPackets-1:0] np_parity_err;

  for (genvar i = 0; i < NewPackets; i++) begin : g_np_parity
    assign np_parity_err[i] = np_valid_q[i] && (pkt_parity(np_pkt_q[i]) != np_par_q[i]);
  end

  assign parity_err_o = (np_parity_err != '0) || (rt_valid_q && (pkt_parity(
      rt_pkt_q
  ) != rt_par_q)) || (ho_valid_q && (pkt_parity(
      ho_pkt_q
  ) != ho_par_q));

  assign np_busy_o = np_valid_q != '0;
  assign rt_busy_o = rt_valid_q;
  assign rt_par_o = rt_par_q;
  assign rt_retired_o = rt_doomed || rt_acked;
  assign ho_busy_o = ho_valid_q;
  assign dp_go_o = dp_go;
  assign dp_entry_o = dp_entry;
  assign ho_fail_o = ho_fail_go;
  assign rt_drop_o = rt_drop;
  assign np_drop_o = np_drop;
  assign np_drop_entry_o = np_pkt_q[np_head].entry;
  assign rd_go_o = rd_go;
  assign rd_from_rt_o = rd_from_rt;
  assign rd_entry_o = rd_pkt.entry;
  assign rd_dst_o = rd_pkt.hdr.dst;

endmodule
