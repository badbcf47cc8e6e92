// Outstanding table, timers and retry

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
    input logic stall_evt_i,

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

    output logic [TxEntryWidth-1:0] txq_entry_o,
    output logic fatal_o
);

  typedef enum logic [2:0] {
    ActFree,
    ActFail,
    ActRetry,
    ActForeign,
    ActFailover,
    ActDown
  } action_e;

  localparam int unsigned RamParity = 2;
  localparam int unsigned RamWidth = unsigned'($bits(tx_req_t)) + RamParity;
  localparam int unsigned RamSplit = 64;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned EvtWrites = 4;
  localparam int unsigned UpdWrites = 3;
  localparam int unsigned AckWidth = NodeWidth + SeqWidth + IncWidth + TxEntryWidth + 2;
  localparam int unsigned UpdWidth = 2 + NodeWidth + 1;
  localparam int unsigned EvtWidth = unsigned'($bits(evt_t)) - 1;

  typedef struct packed {
    logic [NodeWidth-1:0] node;
    logic [SeqWidth-1:0] seq;
    logic [IncWidth-1:0] inc;
    logic [TxEntryWidth-1:0] entry;
    ack_status_e status;
  } ack_rec_t;

  typedef struct packed {
    logic [1:0] op;
    logic [NodeWidth-1:0] node;
    logic port;
  } upd_rec_t;

  typedef struct packed {
    evt_code_e   code;
    logic [23:0] info;
  } evt_rec_t;

  // The slot fields stay unused until read responses drain from the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic link_pkt_t make_pkt(
      input tx_req_t req, input logic [SeqWidth-1:0] seq, input logic [IncWidth-1:0] inc,
      input logic sync, input logic [TxEntryWidth-1:0] entry, input logic [NodeWidth-1:0] src);
    link_pkt_t pkt;
    pkt = '0;
    pkt.hdr.dst = req.dst;
    pkt.hdr.src = src;
    pkt.hdr.ptype = req.ptype;
    pkt.hdr.sync = sync;
    pkt.hdr.inc = inc;
    pkt.hdr.seq = seq;
    pkt.hdr.tag = {PortIndex, entry};
    pkt.hdr.len = req.len;
    pkt.hdr.addr = req.addr;
    pkt.payload = req.data;
    if (req.ptype == PKT_READ_REQ) begin
      pkt.payload_bytes = '0;
    end else if (req.len > LenWidth'(PioPayloadBytes)) begin
      pkt.payload_bytes = 4'(PioPayloadBytes);
    end else begin
      pkt.payload_bytes = req.len[3:0];
    end
    pkt.has_entry = 1'b1;
    pkt.entry = entry;
    return pkt;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic evt_rec_t make_evt(input evt_code_e code, input logic [23:0] info);
    evt_rec_t rec;
    rec.code = code;
    rec.info = info;
    return rec;
  endfunction

  // Entry state, kept in flops
  ent_state_e ent_state_q[TxEntries];
  logic [TimerWidth-1:0] ent_ts_q[TxEntries];
  logic [NodeWidth-1:0] ent_dst_q[TxEntries];
  logic [SeqWidth-1:0] ent_seq_q[TxEntries];
  logic [IncWidth-1:0] ent_inc_q[TxEntries];
  logic ent_par_q[TxEntries];
  logic ent_sync_q[TxEntries];
  logic ent_pio_q[TxEntries];
  logic ent_read_q[TxEntries];
  logic ent_other_q[TxEntries];
  logic [3:0] ent_retries_q[TxEntries];
  logic ent_acked_q[TxEntries];
  logic ent_fail_q[TxEntries];
  logic ent_move_q[TxEntries];

  // Timer
  logic [TimerWidth-1:0] now_q;
  logic [TimerWidth-1:0] target_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= '0;
      target_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      target_q <= now_q + 1'b1 - cfg_i.ack_timeout;
    end
  end

  // Queue room, checked before a stage may push
  logic [QueueCountWidth-1:0] evt_count;
  logic [QueueCountWidth-1:0] upd_count;
  logic queues_room;
  assign queues_room = (evt_count <= QueueCountWidth'(QueueDepth - EvtWrites - 1)) &&
      (upd_count <= QueueCountWidth'(QueueDepth - UpdWrites - 1));

  // ACK intake from both receivers
  logic [1:0][AckWidth-1:0] ack_rec;
  logic [1:0] ack_push;
  logic ack_valid;
  logic ack_pop;
  ack_rec_t ack_head;
  logic ack_overflow;
  logic ack_parity_err;
  logic [QueueCountWidth-1:0] ack_count;

  always_comb begin
    ack_rec[0] = {
      ack_in0.node, ack_in0.seq, ack_in0.inc, ack_in0.tag[TxEntryWidth-1:0], ack_in0.status
    };
    ack_rec[1] = {
      ack_in1.node, ack_in1.seq, ack_in1.inc, ack_in1.tag[TxEntryWidth-1:0], ack_in1.status
    };
    ack_push[0] = ack_in0.valid && (ack_in0.tag[TagPortBit] == PortIndex);
    ack_push[1] = ack_in1.valid && (ack_in1.tag[TagPortBit] == PortIndex);
  end

  qtm_tx_fifo #(
      .Width (AckWidth),
      .Depth (QueueDepth),
      .Writes(2)
  ) u_ack_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(ack_push),
      .data_i(ack_rec),
      .valid_o(ack_valid),
      .pop_i(ack_pop),
      .data_o(ack_head),
      .count_o(ack_count),
      .overflow_o(ack_overflow),
      .parity_err_o(ack_parity_err)
  );

  // Match an ACK against its entry
  logic [TxEntryWidth-1:0] k1_entry;
  logic k1_live;
  logic k1_match;
  logic k1_parity_err;

  assign ack_pop = ack_valid && queues_room;
  assign k1_entry = ack_head.entry;
  assign k1_live = (ent_state_q[k1_entry] == EntSent) || (ent_state_q[k1_entry] == EntRetry);
  assign k1_match = k1_live && (ent_dst_q[k1_entry] == ack_head.node) &&
      (ent_seq_q[k1_entry] == ack_head.seq) && (ent_inc_q[k1_entry] == ack_head.inc) &&
      (ack_head.status != ack_status_e'(2'd3));
  assign k1_parity_err = ack_pop && k1_live &&
      (ent_par_q[k1_entry] != ^{ent_dst_q[k1_entry], ent_seq_q[k1_entry], ent_inc_q[k1_entry]});

  logic k2_valid_q;
  logic k2_match_q;
  ack_rec_t k2_ack_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      k2_valid_q <= 1'b0;
      k2_match_q <= 1'b0;
      k2_ack_q   <= '0;
    end else begin
      k2_valid_q <= ack_pop;
      if (ack_pop) begin
        k2_match_q <= k1_match;
        k2_ack_q   <= ack_head;
      end
    end
  end

  // Apply the ACK; the entry may have moved on since the match
  logic [TxEntryWidth-1:0] k2_entry;
  logic k2_apply;
  logic k2_ok;
  logic k2_sent;
  logic k2_stale;
  logic k2_upd;
  upd_rec_t k2_upd_rec;
  logic k2_fail_report;

  assign k2_entry = k2_ack_q.entry;
  assign k2_apply = k2_valid_q && k2_match_q &&
      ((ent_state_q[k2_entry] == EntSent) || (ent_state_q[k2_entry] == EntRetry));
  assign k2_ok = (k2_ack_q.status == ACK_OK);
  assign k2_sent = (ent_state_q[k2_entry] == EntSent);
  assign k2_stale = k2_valid_q && !k2_match_q;
  assign k2_fail_report = k2_apply && !k2_ok && k2_sent && ent_pio_q[k2_entry] &&
      ent_read_q[k2_entry];

  always_comb begin
    k2_upd = 1'b0;
    k2_upd_rec = '{op: NodeSynced, node: ent_dst_q[k2_entry], port: PortIndex};
    if (k2_apply && k2_ok && ent_sync_q[k2_entry]) begin
      k2_upd = 1'b1;
    end else if (k2_apply && !k2_ok) begin
      k2_upd = 1'b1;
      k2_upd_rec.op = NodeDown;
    end
  end

  // Find the entries whose timers ran out this cycle. Send times differ within each lane (own
  // link, peer link), so at most one entry of each lane matches.
  logic [TxEntries-1:0] expire_hits;
  logic [1:0] expire_valid;
  logic [1:0][TxEntryWidth-1:0] expire_entry;
  logic [TxEntries-1:0] ent_lane_q;

  always_comb begin
    expire_valid = '0;
    expire_entry = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      expire_hits[i] = (ent_state_q[i] == EntSent) && (ent_ts_q[i] == target_q) &&
          !(k2_apply && (k2_entry == TxEntryWidth'(i)));
    end
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (expire_hits[i] && !expire_valid[ent_lane_q[i]]) begin
        expire_valid[ent_lane_q[i]] = 1'b1;
        expire_entry[ent_lane_q[i]] = TxEntryWidth'(i);
      end
    end
  end

  // Expired entries wait for action in expiry order
  logic retry_valid;
  logic retry_pop;
  logic [TxEntryWidth-1:0] retry_head;
  logic retry_parity_err;
  logic [TxEntryWidth:0] retry_count;
  logic retry_overflow;

  qtm_tx_fifo #(
      .Width (TxEntryWidth),
      .Depth (TxEntries),
      .Writes(2)
  ) u_retry_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(expire_valid),
      .data_i(expire_entry),
      .valid_o(retry_valid),
      .pop_i(retry_pop),
      .data_o(retry_head),
      .count_o(retry_count),
      .overflow_o(retry_overflow),
      .parity_err_o(retry_parity_err)
  );

  // Packet store
  logic ram_we;
  logic [TxEntryWidth-1:0] ram_waddr;
  logic [RamWidth-1:0] ram_wdata;
  logic [RamWidth-1:0] ram_rdata;

  qtm_ram_1r1w #(
      .Width(RamWidth),
      .Depth(TxEntries)
  ) u_store (
      .clk_i(clk_i),
      .re_i(retry_pop),
      .raddr_i(retry_head),
      .rdata_o(ram_rdata),
      .we_i(ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i('1)
  );

  // Own port counts as down only while the peer port is up
  logic own_down;
  assign own_down = port_down_i && !handoff_in.port_down;

  // Action on an expired entry
  logic c1_valid_q;
  logic [TxEntryWidth-1:0] c1_entry_q;
  tx_req_t c1_req;
  logic c1_parity_err;
  action_e c1_action;
  logic c1_go;
  logic ho_valid_q;
  logic rt_valid_q;
  logic [NodeWidth-1:0] c1_dst;
  logic [3:0] c1_retries;
  logic c1_redirect;

  assign retry_pop = retry_valid && !c1_valid_q && !rt_valid_q;
  assign c1_req = ram_rdata[$bits(tx_req_t)-1:0];
  assign c1_parity_err = c1_valid_q && ((^ram_rdata[RamSplit-1:0] != ram_rdata[$bits(
      tx_req_t
  )]) || (^ram_rdata[$bits(
      tx_req_t
  )-1:RamSplit] != ram_rdata[$bits(
      tx_req_t
  )+1]));
  assign c1_dst = ent_dst_q[c1_entry_q];
  assign c1_retries = ent_retries_q[c1_entry_q];
  assign c1_redirect = ent_move_q[c1_entry_q] || own_down;

  always_comb begin
    if (ent_acked_q[c1_entry_q]) begin
      c1_action = ActFree;
    end else if (ent_fail_q[c1_entry_q]) begin
      c1_action = ActFail;
    end else if (ent_other_q[c1_entry_q]) begin
      c1_action = (c1_retries < cfg_i.other_port_retries) ? ActForeign : ActDown;
    end else if (!c1_redirect && (c1_retries < cfg_i.same_port_retries)) begin
      c1_action = ActRetry;
    end else if (cfg_i.other_port_retries != '0) begin
      c1_action = c1_redirect ? ActForeign : ActFailover;
    end else begin
      c1_action = ActDown;
    end
  end

  assign c1_go = c1_valid_q && queues_room &&
      (!ho_valid_q || ((c1_action != ActForeign) && (c1_action != ActFailover)));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_entry_q <= '0;
    end else if (retry_pop) begin
      c1_valid_q <= 1'b1;
      c1_entry_q <= retry_head;
    end else if (c1_go) begin
      c1_valid_q <= 1'b0;
    end
  end

  logic c1_free;
  logic c1_upd;
  upd_rec_t c1_upd_rec;
  logic c1_evt;
  evt_rec_t c1_evt_rec;
  logic c1_fail_report;
  logic c1_handoff;
  logic c1_to_other;

  always_comb begin
    c1_free = 1'b0;
    c1_upd = 1'b0;
    c1_upd_rec = '{op: NodeRebind, node: c1_dst, port: !PortIndex};
    c1_evt = 1'b0;
    c1_evt_rec = make_evt(EVT_RETRY, {11'd0, PortIndex, 4'd0, c1_dst});
    c1_fail_report = 1'b0;
    c1_handoff = 1'b0;
    c1_to_other = 1'b0;
    if (c1_go) begin
      case (c1_action)
        ActFree:  c1_free = 1'b1;
        ActFail: begin
          c1_free = 1'b1;
          c1_evt = 1'b1;
          c1_evt_rec = make_evt(EVT_DEST_DOWN, {12'd0, 1'b1, c1_req.ptype, c1_dst});
          c1_fail_report = 1'b1;
        end
        ActRetry: c1_evt = 1'b1;
        ActForeign: begin
          c1_handoff = 1'b1;
          c1_to_other = 1'b1;
          c1_upd = own_down && !ent_other_q[c1_entry_q];
          c1_evt = 1'b1;
        end
        ActFailover: begin
          c1_handoff = 1'b1;
          c1_to_other = 1'b1;
          c1_upd = 1'b1;
          c1_evt = 1'b1;
          c1_evt_rec = make_evt(EVT_FAILOVER, {11'd0, PortIndex, 4'd0, c1_dst});
        end
        default: begin
          c1_free = 1'b1;
          c1_upd = 1'b1;
          c1_upd_rec.op = NodeDown;
          c1_evt = 1'b1;
          c1_evt_rec = make_evt(EVT_DEST_DOWN, {12'd0, 1'b0, c1_req.ptype, c1_dst});
          c1_fail_report = 1'b1;
        end
      endcase
    end
  end

  // Retry register
  link_pkt_t rt_pkt_q;

  // New packet register
  logic np_valid_q;
  logic np_pio_q;
  link_pkt_t np_pkt_q;

  // Send queued packets of a down port on the peer port
  logic rd_go;
  logic rd_from_rt;
  logic [TxEntryWidth-1:0] rd_entry;
  link_pkt_t rd_pkt;

  assign rd_from_rt = rt_valid_q;
  assign rd_go = own_down && (rt_valid_q || np_valid_q) && queues_room && !ho_valid_q &&
      !c1_handoff;
  assign rd_entry = rd_from_rt ? rt_pkt_q.entry : np_pkt_q.entry;
  assign rd_pkt = rd_from_rt ? rt_pkt_q : np_pkt_q;

  // Handoff register
  link_pkt_t ho_pkt_q;
  link_pkt_t c1_pkt;

  assign c1_pkt = make_pkt(
      c1_req,
      ent_seq_q[c1_entry_q],
      ent_inc_q[c1_entry_q],
      ent_sync_q[c1_entry_q],
      c1_entry_q,
      cfg_i.node_id
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ho_valid_q <= 1'b0;
      ho_pkt_q   <= '0;
    end else if (c1_handoff) begin
      ho_valid_q <= 1'b1;
      ho_pkt_q   <= c1_pkt;
    end else if (rd_go) begin
      ho_valid_q <= 1'b1;
      ho_pkt_q   <= rd_pkt;
    end else if (handoff_out.ready) begin
      ho_valid_q <= 1'b0;
    end
  end

  assign handoff_out.valid = ho_valid_q;
  assign handoff_out.pkt = ho_pkt_q;
  assign handoff_out.port_down = port_down_i;
  assign handoff_out.upd_valid = upd.valid && upd.ready;
  assign handoff_out.upd_op = upd.op;
  assign handoff_out.upd_node = upd.node;
  assign handoff_out.upd_port = upd.port;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rt_valid_q <= 1'b0;
      rt_pkt_q   <= '0;
    end else if (c1_go && (c1_action == ActRetry)) begin
      rt_valid_q <= 1'b1;
      rt_pkt_q   <= c1_pkt;
    end else if (rt_take_i || (rd_go && rd_from_rt)) begin
      rt_valid_q <= 1'b0;
    end
  end

  assign rt_valid_o = rt_valid_q && !own_down;
  assign rt_pkt_o   = rt_pkt_q;

  // Packet of the peer table, sent here; dropped while this port is down so that its own timer
  // retries it
  logic fr_valid_q;
  link_pkt_t fr_pkt_q;
  logic fr_drop;

  assign fr_drop = fr_valid_q && own_down;
  assign handoff_in.ready = rst_ni && (!fr_valid_q || fr_take_i || fr_drop);
  assign handoff_in.sent_valid = fr_take_i || fr_drop;
  assign handoff_in.sent_entry = fr_pkt_q.entry;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fr_valid_q <= 1'b0;
      fr_pkt_q   <= '0;
    end else if (handoff_in.valid && handoff_in.ready) begin
      fr_valid_q <= 1'b1;
      fr_pkt_q   <= handoff_in.pkt;
    end else if (fr_take_i || fr_drop) begin
      fr_valid_q <= 1'b0;
    end
  end

  assign fr_valid_o = fr_valid_q && !own_down;
  assign fr_pkt_o   = fr_pkt_q;

  // Entry allocation for new packets
  logic [TxEntryWidth-1:0] alloc_entry_q;
  logic [TxEntryWidth:0] free_count_q;
  logic np_room;
  logic np_load;
  link_pkt_t np_pkt_in;
  tx_req_t np_req_in;

  assign np_room = rst_ni && (!np_valid_q || np_take_i || (rd_go && !rd_from_rt));
  assign txq.ready = np_room &&
      (txq.pio ? (free_count_q != '0) : (free_count_q > (TxEntryWidth + 1)'(TxPioReserved)));
  assign np_load = txq.valid && txq.ready;
  assign np_req_in = txq.req;
  assign np_pkt_in = make_pkt(txq.req, txq.seq, txq.inc, txq.sync, alloc_entry_q, cfg_i.node_id);
  assign txq_entry_o = alloc_entry_q;

  assign ram_we = np_load;
  assign ram_waddr = alloc_entry_q;
  assign ram_wdata = {^np_req_in[$bits(tx_req_t)-1:RamSplit], ^np_req_in[RamSplit-1:0], np_req_in};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      np_valid_q <= 1'b0;
      np_pio_q   <= 1'b0;
      np_pkt_q   <= '0;
    end else if (np_load) begin
      np_valid_q <= 1'b1;
      np_pio_q   <= txq.pio;
      np_pkt_q   <= np_pkt_in;
    end else if (np_take_i || (rd_go && !rd_from_rt)) begin
      np_valid_q <= 1'b0;
    end
  end

  assign np_valid_o = np_valid_q && !own_down;
  assign np_pio_o   = np_pio_q;
  assign np_pkt_o   = np_pkt_q;

  // Destination updates seen on either transmitter
  logic own_upd_seen;
  logic peer_upd_seen;
  logic [1:0] own_upd_op;

  assign own_upd_op = upd.op;

  assign own_upd_seen = upd.valid && upd.ready;
  assign peer_upd_seen = handoff_in.upd_valid;

  // Next state of every entry
  ent_state_e ent_state_d[TxEntries];
  logic [TxEntries-1:0] free_next;
  logic [TxEntryWidth:0] free_count_d;
  logic [TxEntryWidth-1:0] alloc_entry_d;
  logic peer_sent;
  logic [TxEntryWidth-1:0] peer_sent_entry;

  assign peer_sent = handoff_out.sent_valid;
  assign peer_sent_entry = handoff_out.sent_entry;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      ent_state_d[i] = ent_state_q[i];
      if ((sent_valid_i && (sent_entry_i == TxEntryWidth'(i))) ||
          (peer_sent && (peer_sent_entry == TxEntryWidth'(i)))) begin
        ent_state_d[i] = EntSent;
      end
      if (expire_valid[ent_lane_q[i]] && (expire_entry[ent_lane_q[i]] == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntRetry;
      end
      if (k2_apply && k2_sent && (k2_entry == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (c1_to_other && (c1_entry_q == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntQueued;
      end
      if (rd_go && (rd_entry == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntQueued;
      end
      if (c1_free && (c1_entry_q == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (np_load && (alloc_entry_q == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntQueued;
      end
      free_next[i] = (ent_state_d[i] == EntFree);
    end
    free_count_d  = '0;
    alloc_entry_d = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      free_count_d = free_count_d + (TxEntryWidth + 1)'(free_next[i]);
      if (free_next[i] && (free_count_d == (TxEntryWidth + 1)'(1'b1))) begin
        alloc_entry_d = TxEntryWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_count_q <= (TxEntryWidth + 1)'(TxEntries);
      alloc_entry_q <= '0;
      ent_lane_q <= '0;
      for (int unsigned i = 0; i < TxEntries; i++) begin
        ent_state_q[i] <= EntFree;
        ent_ts_q[i] <= '0;
        ent_dst_q[i] <= '0;
        ent_seq_q[i] <= '0;
        ent_inc_q[i] <= '0;
        ent_par_q[i] <= 1'b0;
        ent_sync_q[i] <= 1'b0;
        ent_pio_q[i] <= 1'b0;
        ent_read_q[i] <= 1'b0;
        ent_other_q[i] <= 1'b0;
        ent_retries_q[i] <= '0;
        ent_acked_q[i] <= 1'b0;
        ent_fail_q[i] <= 1'b0;
        ent_move_q[i] <= 1'b0;
      end
    end else begin
      free_count_q  <= free_count_d;
      alloc_entry_q <= alloc_entry_d;
      for (int unsigned i = 0; i < TxEntries; i++) begin
        ent_state_q[i] <= ent_state_d[i];

        // Start the timer
        if (sent_valid_i && (sent_entry_i == TxEntryWidth'(i))) begin
          ent_ts_q[i]   <= now_q;
          ent_lane_q[i] <= 1'b0;
        end
        if (peer_sent && (peer_sent_entry == TxEntryWidth'(i))) begin
          ent_ts_q[i]   <= now_q;
          ent_lane_q[i] <= 1'b1;
        end

        // Count retries, restarting on the other port
        if (c1_go && (c1_entry_q == TxEntryWidth'(i))) begin
          if (c1_action == ActRetry || (c1_action == ActForeign && ent_other_q[i])) begin
            ent_retries_q[i] <= ent_retries_q[i] + 1'b1;
          end else if (c1_action == ActForeign || c1_action == ActFailover) begin
            ent_retries_q[i] <= 4'd1;
            ent_other_q[i]   <= 1'b1;
          end
        end
        if (rd_go && (rd_entry == TxEntryWidth'(i)) && !ent_other_q[i]) begin
          ent_retries_q[i] <= '0;
          ent_other_q[i]   <= 1'b1;
        end

        // Flags from ACKs that meet a queued retry
        if (k2_apply && !k2_sent && (k2_entry == TxEntryWidth'(i))) begin
          if (k2_ok) begin
            ent_acked_q[i] <= 1'b1;
          end else begin
            ent_fail_q[i] <= 1'b1;
          end
        end

        // Flags from destination updates
        if (ent_state_q[i] != EntFree) begin
          if (own_upd_seen && (upd.node == ent_dst_q[i])) begin
            if (own_upd_op == NodeDown) begin
              ent_fail_q[i] <= 1'b1;
            end else if ((own_upd_op == NodeRebind) && (upd.port != PortIndex)) begin
              ent_move_q[i] <= 1'b1;
            end
          end
          if (peer_upd_seen && (handoff_in.upd_node == ent_dst_q[i])) begin
            if (handoff_in.upd_op == NodeDown) begin
              ent_fail_q[i] <= 1'b1;
            end else if ((handoff_in.upd_op == NodeRebind) &&
                         (handoff_in.upd_port != PortIndex)) begin
              ent_move_q[i] <= 1'b1;
            end
          end
        end

        if (np_load && (alloc_entry_q == TxEntryWidth'(i))) begin
          ent_dst_q[i] <= txq.req.dst;
          ent_seq_q[i] <= txq.seq;
          ent_inc_q[i] <= txq.inc;
          ent_par_q[i] <= ^{txq.req.dst, txq.seq, txq.inc};
          ent_sync_q[i] <= txq.sync;
          ent_pio_q[i] <= txq.pio;
          ent_read_q[i] <= (txq.req.ptype == PKT_READ_REQ);
          ent_other_q[i] <= 1'b0;
          ent_retries_q[i] <= '0;
          ent_acked_q[i] <= 1'b0;
          ent_fail_q[i] <= 1'b0;
          ent_move_q[i] <= 1'b0;
        end
      end
    end
  end

  // Destination updates to the table
  logic [UpdWrites-1:0] upd_push;
  logic [UpdWrites-1:0][UpdWidth-1:0] upd_data;
  upd_rec_t upd_head;
  logic upd_valid;
  logic upd_parity_err;
  logic upd_overflow;

  always_comb begin
    upd_push[0] = k2_upd;
    upd_data[0] = k2_upd_rec;
    upd_push[1] = c1_upd;
    upd_data[1] = c1_upd_rec;
    upd_push[2] = rd_go && !ent_other_q[rd_entry];
    upd_data[2] = upd_rec_t'{op: NodeRebind, node: rd_pkt.hdr.dst, port: !PortIndex};
  end

  qtm_tx_fifo #(
      .Width (UpdWidth),
      .Depth (QueueDepth),
      .Writes(UpdWrites)
  ) u_upd_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(upd_push),
      .data_i(upd_data),
      .valid_o(upd_valid),
      .pop_i(upd.ready),
      .data_o(upd_head),
      .count_o(upd_count),
      .overflow_o(upd_overflow),
      .parity_err_o(upd_parity_err)
  );

  typedef upd.node_op_e node_op_t;
  assign upd.valid = upd_valid;
  assign upd.op = node_op_t'(upd_head.op);
  assign upd.node = upd_head.node;
  assign upd.port = upd_head.port;

  // Events
  logic [EvtWrites-1:0] evt_push;
  logic [EvtWrites-1:0][EvtWidth-1:0] evt_data;
  evt_rec_t evt_head;
  logic evt_valid;
  logic evt_parity_err;
  logic evt_overflow;

  always_comb begin
    evt_push[0] = k2_stale || (k2_apply && !k2_ok);
    evt_data[0] = k2_stale ? make_evt(
      EVT_STALE_ACK,
      {4'd0, k2_ack_q.status, k2_ack_q.seq[3:0], PortIndex, k2_ack_q.entry, k2_ack_q.node}
    ) : make_evt(
      EVT_DEST_DOWN, {12'd0, 1'b0, 3'd0, k2_ack_q.node}
    );
    evt_push[1] = c1_evt;
    evt_data[1] = c1_evt_rec;
    evt_push[2] = 1'b0;
    evt_data[2] = make_evt(EVT_FAILOVER, {11'd0, PortIndex, 4'd0, rd_pkt.hdr.dst});
    evt_push[3] = stall_evt_i || ack_overflow;
    evt_data[3] = stall_evt_i ? make_evt(EVT_LINK_STALL, {23'd0, PortIndex}) :
        make_evt(EVT_NO_RESOURCE, {8'd1, 15'd0, PortIndex});
  end

  qtm_tx_fifo #(
      .Width (EvtWidth),
      .Depth (QueueDepth),
      .Writes(EvtWrites)
  ) u_evt_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(evt_push),
      .data_i(evt_data),
      .valid_o(evt_valid),
      .pop_i(1'b1),
      .data_o(evt_head),
      .count_o(evt_count),
      .overflow_o(evt_overflow),
      .parity_err_o(evt_parity_err)
  );

  assign evt.evt = '{valid: evt_valid, code: evt_head.code, info: evt_head.info};

  // Failed PIO reads
  logic fail_valid_q;
  logic [NodeWidth-1:0] fail_node_q;
  logic [SeqWidth-1:0] fail_seq_q;
  logic [TagWidth-1:0] fail_tag_q;
  logic c1_read_fail;

  assign c1_read_fail = c1_fail_report && ent_pio_q[c1_entry_q] && ent_read_q[c1_entry_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_valid_q <= 1'b0;
      fail_node_q  <= '0;
      fail_seq_q   <= '0;
      fail_tag_q   <= '0;
    end else begin
      fail_valid_q <= c1_read_fail || k2_fail_report;
      if (c1_read_fail) begin
        fail_node_q <= c1_dst;
        fail_seq_q  <= ent_seq_q[c1_entry_q];
        fail_tag_q  <= {PortIndex, c1_entry_q};
      end else begin
        fail_node_q <= ent_dst_q[k2_entry];
        fail_seq_q  <= ent_seq_q[k2_entry];
        fail_tag_q  <= {PortIndex, k2_entry};
      end
    end
  end

  assign pio_fail.valid = fail_valid_q;
  assign pio_fail.node  = fail_node_q;
  assign pio_fail.seq   = fail_seq_q;
  assign pio_fail.tag   = fail_tag_q;
  assign pio_fail.data  = '0;
  assign pio_fail.err   = 1'b1;

  // Fatal errors
  logic fatal_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= k1_parity_err || c1_parity_err || ack_parity_err || retry_parity_err ||
          upd_parity_err || evt_parity_err;
    end
  end
  assign fatal_o = fatal_q;

  // Queue overflow cannot happen here, because room is checked before every push
  logic unused;
  assign unused = ^{cfg_i, k2_ack_q.inc, ack_count, retry_count, retry_overflow, upd_overflow,
                    evt_overflow};

endmodule
