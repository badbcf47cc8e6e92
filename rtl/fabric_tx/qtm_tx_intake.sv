// Transmit queue intake

module qtm_tx_intake
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    qtm_txq_if.dst txq,

    // Destination updates of both transmitters
    input logic own_upd_i,
    input logic [1:0] own_upd_op_i,
    input logic [NodeWidth-1:0] own_upd_node_i,
    input logic own_upd_port_i,
    input logic peer_upd_i,
    input logic [1:0] peer_upd_op_i,
    input logic [NodeWidth-1:0] peer_upd_node_i,
    input logic peer_upd_port_i,

    // Room for a new packet
    input logic np_room_i,
    input logic [TxEntryWidth:0] free_count_i,
    input logic [TxEntryWidth:0] reserved_i,
    input logic rsp_load_ready_i,

    // Older packets still in the registers of this table
    input logic [NewPackets-1:0] np_loaded_i,
    input logic [NodeWidth-1:0] np_dst_i[NewPackets],
    input logic rt_valid_i,
    input logic [NodeWidth-1:0] rt_dst_i,

    // Packets of the peer table offered or held here
    input logic [NodeWidth-1:0] offered_dst_i,
    input logic [NodeWidth-1:0] held_dst_i,

    // Live entries, for the destination table's look-up
    input logic own_down_i,
    input ent_state_e ent_state_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],

    // Outcome
    output logic load_o,
    output logic load_rsp_o,
    output logic load_own_o,
    output logic load_fails_o,
    output logic load_relay_o,
    output logic load_move_o,
    output logic load_park_o,
    output logic notice_o,
    output logic rsp_fail_o,
    output logic move_pending_o,
    output logic offered_fails_o,
    output logic held_fails_o
);

  // Answer the destination table's look-up. An entry counts until it is freed or failed, so an
  // acknowledged entry still counts while it waits for the action stage. A down port answers no,
  // because the hold on the peer already keeps the peer's new packets behind the ones handed over.
  logic [TxEntries-1:0] look_hits;
  logic look_hit_q;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      look_hits[i] = (ent_state_i[i] != EntFree) && !ent_fail_i[i] &&
          (ent_dst_i[i] == txq.look_node);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      look_hit_q <= 1'b0;
    end else begin
      look_hit_q <= (look_hits != '0) && !own_down_i;
    end
  end

  assign txq.look_hit = look_hit_q;

  // Decode the request
  logic txq_flush;
  logic txq_rsp;
  logic txq_rsp_fail;
  logic txq_bound_own;

  // A read response takes the entry reserved for it at acceptance, and one that failed at the
  // destination table only returns its reservation and slot. A destination notice (type
  // PKT_NONE) takes no entry and is always taken.
  assign txq_flush = (txq.req.ptype == PKT_NONE);
  assign txq_rsp = (txq.req.ptype == PKT_READ_RSP) && txq.req.has_slot;
  assign txq_rsp_fail = txq_rsp && txq.req.data[RspFailBit];
  assign txq_bound_own = (txq.req.data[RspBoundBit] == PortIndex);

  // Find destinations that go down or are reset now, as the owner of a handed-over packet sees
  // them. A request that waits here was decided before the reset or down, so it fails too.
  logic own_down_upd;
  logic peer_down_upd;
  logic queued_fails;

  assign own_down_upd = own_upd_i && (own_upd_op_i == NodeDown);
  assign peer_down_upd = peer_upd_i && (peer_upd_op_i == NodeDown);
  assign offered_fails_o = (txq.reset_valid && (txq.reset_node == offered_dst_i)) ||
      (own_down_upd && (own_upd_node_i == offered_dst_i)) ||
      (peer_down_upd && (peer_upd_node_i == offered_dst_i));
  assign held_fails_o = (txq.reset_valid && (txq.reset_node == held_dst_i)) ||
      (own_down_upd && (own_upd_node_i == held_dst_i)) ||
      (peer_down_upd && (peer_upd_node_i == held_dst_i));
  assign queued_fails = (txq.reset_valid && (txq.reset_node == txq.req.dst)) ||
      (own_down_upd && (own_upd_node_i == txq.req.dst)) ||
      (peer_down_upd && (peer_upd_node_i == txq.req.dst));

  // Find a rebind of the waiting packet's destination to the peer port
  logic queued_moves;
  logic load_move_q;

  assign queued_moves = (own_upd_i && (own_upd_op_i == NodeRebind) &&
      (own_upd_port_i != PortIndex) && (own_upd_node_i == txq.req.dst)) ||
      (peer_upd_i && (peer_upd_op_i == NodeRebind) && (peer_upd_port_i != PortIndex) &&
      (peer_upd_node_i == txq.req.dst));

  // A read response follows a rebind of its destination that comes while it waits here, to
  // either port, because its bound port was decided before the destination table saw it
  logic queued_rebind;
  logic queued_rebind_port;
  logic rebound_q;
  logic rebound_port_q;
  logic rsp_own;

  always_comb begin
    queued_rebind = 1'b0;
    queued_rebind_port = 1'b0;
    if (own_upd_i && (own_upd_op_i == NodeRebind) && (own_upd_node_i == txq.req.dst)) begin
      queued_rebind = 1'b1;
      queued_rebind_port = own_upd_port_i;
    end else if (peer_upd_i && (peer_upd_op_i == NodeRebind) &&
                 (peer_upd_node_i == txq.req.dst)) begin
      queued_rebind = 1'b1;
      queued_rebind_port = peer_upd_port_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rebound_q <= 1'b0;
      rebound_port_q <= 1'b0;
    end else if (!txq.valid || txq.ready) begin
      rebound_q <= 1'b0;
    end else if (queued_rebind) begin
      rebound_q <= 1'b1;
      rebound_port_q <= queued_rebind_port;
    end
  end

  always_comb begin
    if (queued_rebind) begin
      rsp_own = (queued_rebind_port == PortIndex);
    end else if (rebound_q) begin
      rsp_own = (rebound_port_q == PortIndex);
    end else begin
      rsp_own = txq_bound_own;
    end
  end

  // An older packet of the destination may still sit in a register here, or wait in its entry
  // for a first send or a resend. Those reach the peer later, through the round, and must arrive
  // first. A moved packet is then parked in its entry behind them, so that the requests to other
  // nodes behind it are not held. A read response for the peer waits at the input instead.
  logic txq_relay;
  logic txq_older_here;
  logic [TxEntries-1:0] queued_here;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      queued_here[i] = ((ent_state_i[i] == EntQueued) || (ent_state_i[i] == EntRetry)) &&
          !ent_fail_i[i] && (ent_dst_i[i] == txq.req.dst);
    end
  end

  assign txq_relay = txq_rsp ? !rsp_own : (load_move_q || queued_moves);
  assign txq_older_here = (np_loaded_i[0] && (np_dst_i[0] == txq.req.dst)) ||
      (np_loaded_i[1] && (np_dst_i[1] == txq.req.dst)) ||
      (rt_valid_i && (rt_dst_i == txq.req.dst)) || (queued_here != '0);

  // Take the request
  always_comb begin
    if (txq_flush) begin
      txq.ready = rst_ni;
    end else if (txq_rsp_fail) begin
      txq.ready = rst_ni;
    end else if (txq_rsp && txq_relay && txq_older_here) begin
      txq.ready = 1'b0;
    end else if (txq_rsp) begin
      txq.ready = rst_ni && rsp_load_ready_i;
    end else if (txq.pio) begin
      txq.ready = rst_ni && np_room_i && (free_count_i > reserved_i);
    end else begin
      txq.ready = rst_ni && np_room_i &&
          (free_count_i > (TxEntryWidth + 1)'(TxPioReserved) + reserved_i);
    end
  end

  assign load_o = txq.valid && txq.ready && !txq_flush && !txq_rsp_fail;
  assign notice_o = txq.valid && txq.ready && txq_flush;
  assign rsp_fail_o = txq.valid && txq.ready && txq_rsp_fail;
  assign load_rsp_o = txq_rsp;
  assign load_own_o = rsp_own;

  // A packet that waits at the queue input while its destination goes down or is reset was
  // decided before the destination table saw the change, so it fails when it is loaded
  logic load_fail_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_fail_q <= 1'b0;
    end else if (load_o) begin
      load_fail_q <= 1'b0;
    end else if (txq.valid && !txq_flush && queued_fails) begin
      load_fail_q <= 1'b1;
    end
  end

  assign load_fails_o = load_fail_q || queued_fails;

  // A packet that waits at the queue input while its destination is rebound to the peer port
  // goes to the peer as a relay
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_move_q <= 1'b0;
    end else if (load_o) begin
      load_move_q <= 1'b0;
    end else if (txq.valid && !txq_flush && !txq_rsp && queued_moves) begin
      load_move_q <= 1'b1;
    end
  end

  assign load_move_o = load_o && !txq_rsp && (load_move_q || queued_moves);
  assign load_park_o = load_move_o && txq_older_here;
  assign load_relay_o = load_o && ((txq_rsp && !rsp_own) || (load_move_o && !txq_older_here));
  assign move_pending_o = txq.valid && !txq_flush && !txq_rsp && (load_move_q || queued_moves);

endmodule
