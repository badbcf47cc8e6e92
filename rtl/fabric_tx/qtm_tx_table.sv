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
    input logic started_i,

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
    output link_pkt_t nr_pkt_o,
    output logic np_behind_o,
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

    output logic [TxEntryWidth-1:0] txq_entry_o,
    output logic fatal_o
);

  typedef enum logic [3:0] {
    ActFree,
    ActFail,
    ActRetry,
    ActForeign,
    ActFailover,
    ActDown,
    ActRelay,
    ActResend
  } action_e;

  // Six parity bits make the stored word 129 bits wide, so the 32-entry store passes the
  // 4,096-bit limit of the RAM wrapper and maps to register-file macros instead of flops
  localparam int unsigned ReqWidth = unsigned'($bits(tx_req_t));
  localparam int unsigned RamParity = 6;
  localparam int unsigned ParityChunk = (ReqWidth + RamParity - 1) / RamParity;
  localparam int unsigned RamWidth = ReqWidth + RamParity;
  localparam int unsigned LinkDelay = 5;

  typedef struct packed {
    logic [1:0] op;
    logic [NodeWidth-1:0] node;
    logic port;
  } upd_rec_t;

  typedef struct packed {
    evt_code_e   code;
    logic [23:0] info;
  } evt_rec_t;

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
    if ((req.ptype == PKT_READ_REQ) || ((req.ptype == PKT_READ_RSP) && req.has_slot)) begin
      pkt.payload_bytes = '0;
    end else if (req.len > LenWidth'(PioPayloadBytes)) begin
      pkt.payload_bytes = 4'(PioPayloadBytes);
    end else begin
      pkt.payload_bytes = req.len[3:0];
    end
    pkt.has_entry = 1'b1;
    pkt.entry = entry;
    pkt.has_slot = req.has_slot && (req.ptype == PKT_READ_RSP) && (req.len != '0);
    pkt.slot = req.slot;
    return pkt;
  endfunction

  function automatic logic [RamParity-1:0] req_parity(input tx_req_t req);
    logic [RamParity*ParityChunk-1:0] padded;
    logic [RamParity-1:0] result;
    padded = (RamParity * ParityChunk)'(req);
    for (int unsigned k = 0; k < RamParity; k++) begin
      result[k] = ^padded[k*ParityChunk+:ParityChunk];
    end
    return result;
  endfunction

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
  pkt_type_e ent_type_q[TxEntries];
  logic ent_other_q[TxEntries];
  logic [3:0] ent_retries_q[TxEntries];
  logic ent_acked_q[TxEntries];
  logic ent_fail_q[TxEntries];
  logic ent_move_q[TxEntries];

  // Read response entries: slot held and not yet drained, replay asked, replay answered,
  // error verdict, and resend on the peer port
  logic ent_slot_rsp_q[TxEntries];
  logic ent_hold_q[TxEntries];
  logic [SlotWidth-1:0] ent_slot_q[TxEntries];
  logic ent_wait_q[TxEntries];
  logic ent_done_q[TxEntries];
  logic ent_err_q[TxEntries];
  logic ent_peer_q[TxEntries];

  // Timer
  logic [TimerWidth-1:0] now_q;
  logic [TimerWidth-1:0] send_time;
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

  // Count from the cycle in which the last beat of a two-beat packet leaves an idle link, five
  // cycles after its header is scheduled. Backpressure on the link makes the timeout early.
  assign send_time = now_q + TimerWidth'(LinkDelay);

  // Room in the report and slot queues, checked before a stage may push
  logic queues_room;
  logic report_room;
  logic free_room;
  logic np_load;
  logic txq_rsp;
  logic txq_flush;
  link_pkt_t np_pkt_in;
  logic rt_valid_q;
  link_pkt_t rt_pkt_q;
  logic rt_doomed;
  logic fr_valid_q;
  link_pkt_t fr_pkt_q;
  logic np_valid_q;
  link_pkt_t np_pkt_q;
  logic rt_to_nr;
  logic fr_to_nr;
  logic nr_own_q;
  link_pkt_t nr_pkt_q;
  logic nr_valid_q;
  logic nr_resend_q;
  logic cp_valid_q;
  logic cp_own_q;
  logic cp_resend_q;
  logic cp_orphan_q;
  link_pkt_t cp_pkt_q;
  logic cp_abandon;
  logic nr_redirect;
  logic nr_fr_drop;

  // ACKs from both receivers
  logic k2_apply;
  logic k2_ok;
  logic k2_sent;
  logic [TxEntryWidth-1:0] k2_entry;
  logic k2_upd;
  upd_rec_t k2_upd_rec;
  logic k2_evt;
  evt_rec_t k2_evt_rec;
  logic k2_fail_report;
  logic ack_overflow;
  logic ack_parity_err;

  qtm_tx_ack #(
      .PortIndex(PortIndex)
  ) u_ack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ack_in0(ack_in0),
      .ack_in1(ack_in1),
      .room_i(queues_room),
      .ent_state_i(ent_state_q),
      .ent_dst_i(ent_dst_q),
      .ent_seq_i(ent_seq_q),
      .ent_inc_i(ent_inc_q),
      .ent_par_i(ent_par_q),
      .ent_fail_i(ent_fail_q),
      .ent_sync_i(ent_sync_q),
      .ent_pio_i(ent_pio_q),
      .ent_read_i(ent_read_q),
      .apply_o(k2_apply),
      .ok_o(k2_ok),
      .sent_o(k2_sent),
      .entry_o(k2_entry),
      .upd_o(k2_upd),
      .upd_rec_o(k2_upd_rec),
      .evt_o(k2_evt),
      .evt_rec_o(k2_evt_rec),
      .fail_report_o(k2_fail_report),
      .overflow_o(ack_overflow),
      .parity_err_o(ack_parity_err)
  );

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
      expire_hits[i] = (ent_state_q[i] == EntSent) && !ent_fail_q[i] && (ent_ts_q[i] == target_q) &&
          !(k2_apply && (k2_entry == TxEntryWidth'(i)));
    end
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (expire_hits[i] && !expire_valid[ent_lane_q[i]]) begin
        expire_valid[ent_lane_q[i]] = 1'b1;
        expire_entry[ent_lane_q[i]] = TxEntryWidth'(i);
      end
    end
  end

  // Expired entries wait for action in expiry order, and so do entries relayed from a stalled port
  logic relay_go;
  logic [TxEntryWidth-1:0] relay_entry;
  logic retry_valid;
  logic retry_pop;
  logic [TxEntryWidth-1:0] retry_head;
  logic retry_parity_err;
  logic [TxEntryWidth:0] retry_count;
  logic retry_overflow;
  logic done_hit;
  logic [TxEntryWidth-1:0] done_entry;
  logic load_relay;
  logic [TxEntryWidth-1:0] alloc_entry_q;

  // A new read response whose destination is bound to the peer port goes through the action
  // stage as a relay
  qtm_tx_fifo #(
      .Width (TxEntryWidth),
      .Depth (TxEntries),
      .Writes(4)
  ) u_retry_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i({load_relay, relay_go, expire_valid}),
      .data_i({alloc_entry_q, relay_entry, expire_entry}),
      .valid_o(retry_valid),
      .pop_i(retry_pop),
      .data_o(retry_head),
      .count_o(retry_count),
      .overflow_o(retry_overflow),
      .parity_err_o(retry_parity_err)
  );

  // Replay verdicts wait for the action stage in their own queue, ahead of the retries
  logic resend_valid;
  logic resend_pop;
  logic [TxEntryWidth-1:0] resend_head;
  logic resend_parity_err;
  logic [TxEntryWidth:0] resend_count;
  logic resend_overflow;

  assign done_hit = replay.done_valid && (replay.done_port == PortIndex) &&
      ent_wait_q[replay.done_entry];
  assign done_entry = replay.done_entry;

  qtm_tx_fifo #(
      .Width (TxEntryWidth),
      .Depth (TxEntries),
      .Writes(1)
  ) u_resend_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(done_hit),
      .data_i(done_entry),
      .valid_o(resend_valid),
      .pop_i(resend_pop),
      .data_o(resend_head),
      .count_o(resend_count),
      .overflow_o(resend_overflow),
      .parity_err_o(resend_parity_err)
  );

  // Packet store
  logic pop;
  logic [TxEntryWidth-1:0] pop_entry;
  logic ram_we;
  logic [TxEntryWidth-1:0] ram_waddr;
  logic [RamWidth-1:0] ram_wdata;
  logic [RamWidth-1:0] ram_rdata;

  qtm_ram_1r1w #(
      .Width(RamWidth),
      .Depth(TxEntries)
  ) u_store (
      .clk_i(clk_i),
      .re_i(pop),
      .raddr_i(pop_entry),
      .rdata_o(ram_rdata),
      .we_i(ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i('1)
  );

  // Own port counts as down only while the peer port is up
  logic own_down;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_down <= 1'b0;
    end else begin
      own_down <= port_down_i && !handoff_in.port_down;
    end
  end

  // Track own packets scheduled on the link until their first beat is taken
  localparam int unsigned PipeDepth = 8;

  logic pipe_valid;
  logic pipe_pop;
  logic [TxEntryWidth-1:0] pipe_head;
  logic [$clog2(PipeDepth+1)-1:0] pipe_count;
  logic pipe_overflow;
  logic pipe_parity_err;
  logic [TxEntries-1:0] ent_relay_q;
  logic relay_busy;

  qtm_tx_fifo #(
      .Width (TxEntryWidth),
      .Depth (PipeDepth),
      .Writes(1)
  ) u_pipe_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(sent_valid_i),
      .data_i(sent_entry_i),
      .valid_o(pipe_valid),
      .pop_i(pipe_pop),
      .data_o(pipe_head),
      .count_o(pipe_count),
      .overflow_o(pipe_overflow),
      .parity_err_o(pipe_parity_err)
  );

  // Relay the packets held behind a stalled beat through the retry queue, in the order they were
  // scheduled. Queued packets wait until every relay has been handed to the peer port, so that no
  // later packet to a destination overtakes them.
  assign pipe_pop = pipe_valid && (own_down || started_i);
  assign relay_entry = pipe_head;
  assign relay_go = own_down && pipe_valid && (ent_state_q[pipe_head] == EntSent) &&
      !ent_lane_q[pipe_head] && !ent_fail_q[pipe_head] && !expire_hits[pipe_head] &&
      !(k2_apply && (k2_entry == pipe_head));
  assign relay_busy = pipe_valid || (ent_relay_q != '0);

  // Action on an expired entry
  logic c1_valid_q;
  logic [TxEntryWidth-1:0] c1_entry_q;
  logic [TxEntries-1:0] c1_select_q;
  tx_req_t c1_req;
  logic c1_parity_err;
  action_e c1_action;
  logic c1_go;
  logic ho_valid_q;
  logic [NodeWidth-1:0] c1_dst;
  logic [SeqWidth-1:0] c1_seq;
  logic [IncWidth-1:0] c1_inc;
  logic [3:0] c1_retries_q;
  logic c1_acked;
  logic c1_fail;
  logic c1_other_q;
  logic c1_relay_q;
  logic c1_move;
  logic c1_sync;
  logic c1_pio;
  logic c1_read;
  logic c1_redirect;
  logic c1_rsp;
  logic c1_hold;
  logic [SlotWidth-1:0] c1_slot;
  logic c1_done;
  logic c1_err;
  logic c1_peer;
  logic c1_replay;
  logic c1_resend_peer;
  logic c1_needs_ho;
  logic rq_valid_q;

  // A retry waits at the head of its queue while a response to the same destination waits for
  // its replay or for the link, so that it does not arrive ahead of that response and get
  // dropped out of order once more. Waiting at the head keeps the retries in expiry order.
  logic [NodeWidth-1:0] head_dst;
  logic [TxEntries-1:0] replay_hits;
  logic resend_ahead;
  logic head_blocked;

  assign head_dst = ent_dst_q[retry_head];

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      replay_hits[i] = (ent_wait_q[i] || ent_done_q[i]) && (ent_dst_q[i] == head_dst) &&
          (retry_head != TxEntryWidth'(i));
    end
  end

  assign resend_ahead = (nr_valid_q && nr_own_q && nr_resend_q &&
      (nr_pkt_q.hdr.dst == head_dst)) ||
      (cp_valid_q && cp_own_q && cp_resend_q && !cp_orphan_q && (cp_pkt_q.hdr.dst == head_dst)) ||
      (rt_valid_q && rt_pkt_q.has_slot && (rt_pkt_q.hdr.dst == head_dst));
  assign head_blocked = ((replay_hits != '0) || resend_ahead) && !ent_acked_q[retry_head] &&
      !ent_fail_q[retry_head];

  assign resend_pop = resend_valid && !c1_valid_q && !rt_valid_q;
  assign retry_pop = retry_valid && !c1_valid_q && !rt_valid_q && !resend_valid && !head_blocked;
  assign pop = resend_pop || retry_pop;
  assign pop_entry = resend_valid ? resend_head : retry_head;
  assign c1_req = ram_rdata[ReqWidth-1:0];
  assign c1_parity_err = c1_valid_q && (req_parity(c1_req) != ram_rdata[RamWidth-1:ReqWidth]);

  // Read the entry through a one-hot copy of its index, which saves the decode on the way to
  // the action
  always_comb begin
    c1_dst   = '0;
    c1_seq   = '0;
    c1_inc   = '0;
    c1_acked = 1'b0;
    c1_fail  = 1'b0;
    c1_move  = 1'b0;
    c1_sync  = 1'b0;
    c1_pio   = 1'b0;
    c1_read  = 1'b0;
    c1_rsp   = 1'b0;
    c1_hold  = 1'b0;
    c1_slot  = '0;
    c1_done  = 1'b0;
    c1_err   = 1'b0;
    c1_peer  = 1'b0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (c1_select_q[i]) begin
        c1_rsp   = c1_rsp | ent_slot_rsp_q[i];
        c1_hold  = c1_hold | ent_hold_q[i];
        c1_slot  = c1_slot | ent_slot_q[i];
        c1_done  = c1_done | ent_done_q[i];
        c1_err   = c1_err | ent_err_q[i];
        c1_peer  = c1_peer | ent_peer_q[i];
        c1_dst   = c1_dst | ent_dst_q[i];
        c1_seq   = c1_seq | ent_seq_q[i];
        c1_inc   = c1_inc | ent_inc_q[i];
        c1_acked = c1_acked | ent_acked_q[i];
        c1_fail  = c1_fail | ent_fail_q[i];
        c1_move  = c1_move | ent_move_q[i];
        c1_sync  = c1_sync | ent_sync_q[i];
        c1_pio   = c1_pio | ent_pio_q[i];
        c1_read  = c1_read | ent_read_q[i];
      end
    end
  end

  assign c1_redirect = c1_move || own_down;

  always_comb begin
    if (c1_acked) begin
      c1_action = ActFree;
    end else if (c1_fail) begin
      c1_action = ActFail;
    end else if (c1_done) begin
      c1_action = ActResend;
    end else if (c1_relay_q) begin
      c1_action = ActRelay;
    end else if (c1_other_q) begin
      c1_action = (c1_retries_q < cfg_i.other_port_retries) ? ActForeign : ActDown;
    end else if (!c1_redirect && (c1_retries_q < cfg_i.same_port_retries)) begin
      c1_action = ActRetry;
    end else if (cfg_i.other_port_retries != '0) begin
      c1_action = c1_redirect ? ActForeign : ActFailover;
    end else begin
      c1_action = ActDown;
    end
  end

  // A read response whose slot was drained is fetched again before any resend. The resend of
  // a replayed response goes to the port chosen when the replay was asked, unless this port went
  // down or the destination moved since.
  assign c1_replay = c1_rsp && !c1_hold && ((c1_action == ActRetry) ||
      (c1_action == ActForeign) || (c1_action == ActFailover) || (c1_action == ActRelay));
  assign c1_resend_peer = c1_peer || c1_redirect;
  assign c1_needs_ho = c1_replay ? 1'b0 : (((c1_action == ActForeign) ||
      (c1_action == ActFailover) || (c1_action == ActRelay)) ||
      ((c1_action == ActResend) && c1_resend_peer));

  assign c1_go = c1_valid_q && queues_room && !(c1_needs_ho && ho_valid_q) &&
      !(c1_replay && rq_valid_q);

  // Copy the retry count and the other-port and relay flags at the pop. They change only when this
  // stage acts on the entry, and the copies keep their lookup off the path to the allocation.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c1_valid_q   <= 1'b0;
      c1_entry_q   <= '0;
      c1_select_q  <= TxEntries'(1);
      c1_retries_q <= '0;
      c1_other_q   <= 1'b0;
      c1_relay_q   <= 1'b0;
    end else if (pop) begin
      c1_valid_q   <= 1'b1;
      c1_entry_q   <= pop_entry;
      c1_select_q  <= TxEntries'(1) << pop_entry;
      c1_retries_q <= ent_retries_q[pop_entry];
      c1_other_q   <= ent_other_q[pop_entry];
      c1_relay_q   <= ent_relay_q[pop_entry];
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
        ActFree: c1_free = 1'b1;
        ActFail: begin
          c1_free = 1'b1;
          c1_evt = 1'b1;
          c1_evt_rec = make_evt(EVT_DEST_DOWN, {12'd0, 1'b1, c1_req.ptype, c1_dst});
          c1_fail_report = 1'b1;
        end
        ActRetry: begin
          c1_evt = 1'b1;
          c1_to_other = c1_replay;
        end
        ActForeign: begin
          c1_handoff = !c1_replay;
          c1_to_other = 1'b1;
          c1_upd = own_down && !c1_other_q;
          c1_evt = 1'b1;
        end
        ActFailover: begin
          c1_handoff = !c1_replay;
          c1_to_other = 1'b1;
          c1_upd = 1'b1;
          c1_evt = 1'b1;
          c1_evt_rec = make_evt(EVT_FAILOVER, {11'd0, PortIndex, 4'd0, c1_dst});
        end
        ActRelay: begin
          c1_handoff  = !c1_replay;
          c1_to_other = 1'b1;
        end
        ActResend: begin
          c1_handoff  = c1_resend_peer;
          c1_to_other = 1'b1;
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

  // Ask for a replay of a read response, and free the slot of an entry that ends while it
  // still holds one
  logic [MemAddrWidth-1:0] rq_addr_q;
  logic [LenWidth-1:0] rq_len_q;
  logic [TxEntryWidth-1:0] rq_entry_q;
  logic c1_slot_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
      rq_addr_q  <= '0;
      rq_len_q   <= '0;
      rq_entry_q <= '0;
    end else if (c1_go && c1_replay) begin
      rq_valid_q <= 1'b1;
      rq_addr_q  <= c1_req.data[MemAddrWidth-1:0];
      rq_len_q   <= c1_req.len;
      rq_entry_q <= c1_entry_q;
    end else if (replay.req_ready) begin
      rq_valid_q <= 1'b0;
    end
  end

  assign replay.req_valid = rq_valid_q;
  assign replay.req_port = PortIndex;
  assign replay.req_entry = rq_entry_q;
  assign replay.req_addr = rq_addr_q;
  assign replay.req_len = rq_len_q;

  assign c1_slot_free = c1_free && c1_hold;

  // Retry register

  // New packet register
  logic np_pio_q;

  // Fail a queued packet whose destination went down before it was sent
  logic np_doomed;
  logic dp_go;
  logic dp_from_rt;
  logic [TxEntryWidth-1:0] dp_entry;
  logic dp_read_fail;

  assign rt_doomed = rt_valid_q && ent_fail_q[rt_pkt_q.entry];
  assign np_doomed = np_valid_q && ent_fail_q[np_pkt_q.entry];
  assign dp_from_rt = rt_doomed;
  assign dp_entry = dp_from_rt ? rt_pkt_q.entry : np_pkt_q.entry;
  assign dp_go = (rt_doomed || np_doomed) && queues_room && !c1_valid_q;
  assign dp_read_fail = dp_go && ent_pio_q[dp_entry] && ent_read_q[dp_entry];

  pkt_type_e dp_type;
  assign dp_type = dp_from_rt ? rt_pkt_q.hdr.ptype : np_pkt_q.hdr.ptype;

  // Send queued packets of a down port on the peer port
  logic rd_go;
  logic rd_from_rt;
  logic [TxEntryWidth-1:0] rd_entry;
  link_pkt_t rd_pkt;

  assign rd_from_rt = rt_valid_q;
  assign rd_go = own_down && (rt_valid_q || np_valid_q) && !rt_doomed && !np_doomed &&
      queues_room && !ho_valid_q && !c1_handoff && !relay_busy;
  assign rd_entry = rd_from_rt ? rt_pkt_q.entry : np_pkt_q.entry;
  assign rd_pkt = rd_from_rt ? rt_pkt_q : np_pkt_q;

  // Handoff register
  link_pkt_t ho_pkt_q;
  link_pkt_t c1_pkt;

  // A replayed response carries the verdict's slot, or no payload and the error flag
  always_comb begin
    c1_pkt = make_pkt(c1_req, c1_seq, c1_inc, c1_sync, c1_entry_q, cfg_i.node_id);
    if (c1_rsp) begin
      c1_pkt.has_slot = c1_hold;
      c1_pkt.slot = c1_slot;
      if (c1_done && c1_err) begin
        c1_pkt.hdr.len = '0;
        c1_pkt.hdr.addr[RspErrBit] = 1'b1;
      end
    end
  end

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
    end else if (nr_redirect) begin
      ho_valid_q <= 1'b1;
      ho_pkt_q   <= nr_pkt_q;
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
    end else if (c1_go && (((c1_action == ActRetry) && !c1_replay) ||
                           ((c1_action == ActResend) && !c1_resend_peer))) begin
      rt_valid_q <= 1'b1;
      rt_pkt_q   <= c1_pkt;
    end else if (rt_take_i || (rd_go && rd_from_rt) || (dp_go && dp_from_rt) || rt_to_nr) begin
      rt_valid_q <= 1'b0;
    end
  end

  assign rt_valid_o = rt_valid_q && !own_down && !rt_doomed && !rt_pkt_q.has_slot;
  assign rt_pkt_o   = rt_pkt_q;

  // Packet of the peer table, sent here; dropped while this port is down so that its own timer
  // retries it
  logic fr_drop;

  assign fr_drop = fr_valid_q && own_down;
  assign handoff_in.ready = rst_ni && (!fr_valid_q || fr_take_i || fr_drop || fr_to_nr);
  logic sent_back_q;
  logic [TxEntryWidth-1:0] sent_back_entry_q;
  logic nr_sent_back;

  // A peer response is reported sent when its first beat is scheduled, or when it is left on a
  // stalled link
  logic cp_sent_back;
  assign nr_sent_back = nr_take_i && !cp_own_q && !cp_orphan_q;
  assign cp_sent_back = nr_sent_back || (cp_abandon && !cp_own_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_back_q <= 1'b0;
      sent_back_entry_q <= '0;
    end else begin
      sent_back_q <= fr_take_i || fr_drop || cp_sent_back || nr_fr_drop;
      if (cp_sent_back) begin
        sent_back_entry_q <= cp_pkt_q.entry;
      end else if (nr_fr_drop) begin
        sent_back_entry_q <= nr_pkt_q.entry;
      end else if (fr_take_i || fr_drop) begin
        sent_back_entry_q <= fr_pkt_q.entry;
      end
    end
  end

  assign handoff_in.sent_valid = sent_back_q;
  assign handoff_in.sent_entry = sent_back_entry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fr_valid_q <= 1'b0;
      fr_pkt_q   <= '0;
    end else if (handoff_in.valid && handoff_in.ready) begin
      fr_valid_q <= 1'b1;
      fr_pkt_q   <= handoff_in.pkt;
    end else if (fr_take_i || fr_drop || fr_to_nr) begin
      fr_valid_q <= 1'b0;
    end
  end

  assign fr_valid_o = fr_valid_q && !own_down && !fr_pkt_q.has_slot;
  assign fr_pkt_o   = fr_pkt_q;

  // Response register: read responses with a payload wait here until the drain starts to read
  // their slot, whether new, replayed or from the peer table. Replays and peer packets go first.
  logic nr_free;
  logic rt_want_nr;
  logic fr_want_nr;
  logic txq_to_nr;
  logic nr_drop;

  assign nr_free = !nr_valid_q || job_take_i;
  assign rt_want_nr = rt_valid_q && rt_pkt_q.has_slot && !own_down && !rt_doomed;
  assign fr_want_nr = fr_valid_q && fr_pkt_q.has_slot && !own_down;
  assign rt_to_nr = rt_want_nr && nr_free;
  assign fr_to_nr = fr_want_nr && nr_free && !rt_want_nr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nr_valid_q <= 1'b0;
      nr_own_q <= 1'b0;
      nr_resend_q <= 1'b0;
      nr_pkt_q <= '0;
    end else begin
      if (rt_to_nr || fr_to_nr || txq_to_nr) begin
        nr_valid_q <= 1'b1;
        nr_own_q <= !fr_to_nr;
        nr_resend_q <= rt_to_nr;
        if (rt_to_nr) begin
          nr_pkt_q <= rt_pkt_q;
        end else if (fr_to_nr) begin
          nr_pkt_q <= fr_pkt_q;
        end else begin
          nr_pkt_q <= np_pkt_in;
        end
      end else if (job_take_i || nr_drop || nr_redirect || nr_fr_drop) begin
        nr_valid_q <= 1'b0;
      end
    end
  end

  // Committed response: its slot is being read and it waits for the link. One left on a stalled
  // link is given up, so that its entry times out and is replayed on the other port. It still
  // leaves if the link resumes, and is then not reported.
  assign cp_abandon = own_down && cp_valid_q && !cp_orphan_q && !nr_take_i && !sent_valid_i &&
      !fr_drop && !nr_fr_drop;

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
    end else if (nr_take_i) begin
      cp_valid_q <= 1'b0;
    end else if (cp_abandon) begin
      cp_orphan_q <= 1'b1;
    end
  end

  // Keep a new packet behind an older response to the same destination
  logic np_load_np;
  logic nr_leaving;
  logic np_after_nr_q;
  logic np_after_cp_q;

  assign np_load_np = np_load && !txq_rsp;
  assign nr_leaving = job_take_i || nr_drop || nr_redirect || nr_fr_drop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      np_after_nr_q <= 1'b0;
      np_after_cp_q <= 1'b0;
    end else begin
      if (rt_to_nr || fr_to_nr || txq_to_nr) begin
        np_after_nr_q <= np_load_np;
      end else if (np_load_np) begin
        np_after_nr_q <= nr_valid_q && !nr_leaving;
      end else if (nr_leaving) begin
        np_after_nr_q <= 1'b0;
      end
      if (job_take_i) begin
        np_after_cp_q <= np_after_nr_q || np_load_np;
      end else if (np_load_np) begin
        np_after_cp_q <= cp_valid_q && !nr_take_i;
      end else if (nr_take_i) begin
        np_after_cp_q <= 1'b0;
      end
    end
  end

  // Drop an own response whose destination went down before its slot was read. It then counts
  // as sent, so the reaper frees its entry and counts it.
  assign nr_drop = nr_valid_q && nr_own_q && ent_fail_q[nr_pkt_q.entry] && free_room;

  assign nr_valid_o = cp_valid_q;
  assign nr_own_o = cp_own_q && !cp_orphan_q;
  assign nr_pkt_o = cp_pkt_q;
  assign np_behind_o = (np_after_nr_q && nr_valid_q && (nr_pkt_q.hdr.dst == np_pkt_q.hdr.dst)) ||
      (np_after_cp_q && cp_valid_q && (cp_pkt_q.hdr.dst == np_pkt_q.hdr.dst));
  assign job_valid_o = nr_valid_q && !(nr_own_q && ent_fail_q[nr_pkt_q.entry]) && !own_down &&
      (!cp_valid_q || nr_take_i);

  // While this port is down, move an own response whose slot is not being read to the peer
  // port, and drop a peer response so that the peer's timer replays it
  assign nr_redirect = own_down && nr_valid_q && nr_own_q && !ent_fail_q[nr_pkt_q.entry] &&
      !ho_valid_q && !c1_handoff && !rd_go && !relay_busy;
  assign nr_fr_drop = own_down && nr_valid_q && !nr_own_q && free_room && !fr_drop && !nr_sent_back;
  assign job_slot_o = nr_pkt_q.slot;
  assign job_len_o = nr_pkt_q.hdr.len;
  assign rsp_room_o = rst_ni && !nr_valid_q && !rt_want_nr && !fr_want_nr;

  // Entry allocation for new packets
  logic [TxEntryWidth:0] free_count_q;
  logic np_room;
  tx_req_t np_req_in;

  assign np_room = rst_ni &&
      (!np_valid_q || np_take_i || (rd_go && !rd_from_rt) || (dp_go && !dp_from_rt));
  // A destination notice (type PKT_NONE) takes no entry and is always taken
  logic flush_seen;

  // A read response takes the entry reserved for it at acceptance, and one that failed at the
  // destination table only returns its reservation and slot. Other packets leave the
  // reservations alone.
  logic txq_rsp_fail;
  logic txq_bound_own;
  logic rsp_fail_seen;

  assign txq_rsp = (txq.req.ptype == PKT_READ_RSP) && txq.req.has_slot;
  assign txq_rsp_fail = txq_rsp && txq.req.data[RspFailBit];
  assign txq_bound_own = (txq.req.data[RspBoundBit] == PortIndex);

  always_comb begin
    if (txq_flush) begin
      txq.ready = rst_ni;
    end else if (txq_rsp_fail) begin
      txq.ready = rst_ni && free_room;
    end else if (txq_rsp) begin
      txq.ready = rst_ni && (!txq_bound_own || (nr_free && !rt_want_nr && !fr_want_nr));
    end else if (txq.pio) begin
      txq.ready = np_room && (free_count_q > reserved_i);
    end else begin
      txq.ready = np_room && (free_count_q > (TxEntryWidth + 1)'(TxPioReserved) + reserved_i);
    end
  end

  assign txq_flush = (txq.req.ptype == PKT_NONE);
  assign np_load = txq.valid && txq.ready && !txq_flush && !txq_rsp_fail;
  assign flush_seen = txq.valid && txq.ready && txq_flush;
  assign rsp_fail_seen = txq.valid && txq.ready && txq_rsp_fail;
  assign txq_to_nr = np_load && txq_rsp && txq_bound_own;
  assign load_relay = np_load && txq_rsp && !txq_bound_own;
  assign rsp_alloc_o = np_load && txq_rsp;
  assign rsp_release_o = rsp_fail_seen;
  assign free_count_o = free_count_q;
  assign np_req_in = txq.req;
  assign np_pkt_in = make_pkt(txq.req, txq.seq, txq.inc, txq.sync, alloc_entry_q, cfg_i.node_id);
  assign txq_entry_o = alloc_entry_q;

  assign ram_we = np_load;
  assign ram_waddr = alloc_entry_q;
  assign ram_wdata = {req_parity(np_req_in), np_req_in};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      np_valid_q <= 1'b0;
      np_pio_q   <= 1'b0;
      np_pkt_q   <= '0;
    end else if (np_load && !txq_rsp) begin
      np_valid_q <= 1'b1;
      np_pio_q   <= txq.pio;
      np_pkt_q   <= np_pkt_in;
    end else if (np_take_i || (rd_go && !rd_from_rt) || (dp_go && !dp_from_rt)) begin
      np_valid_q <= 1'b0;
    end
  end

  assign np_valid_o = np_valid_q && !own_down && !np_doomed;
  assign np_pio_o   = np_pio_q;
  assign np_pkt_o   = np_pkt_q;

  // Destination updates seen on either transmitter
  logic own_upd_seen;
  logic peer_upd_seen;
  logic [1:0] own_upd_op;

  assign own_upd_op = upd.op;

  assign own_upd_seen = upd.valid && upd.ready;
  assign peer_upd_seen = handoff_in.upd_valid;

  logic c1_failover;
  assign c1_failover = c1_go && (c1_action == ActFailover);

  // Fail sent packets of a down or reset destination one a cycle, without waiting for their
  // timers. Their ACKs are stale from the moment they are marked.
  logic [TxEntries-1:0] reap_hits;
  logic reap_go;
  logic [TxEntryWidth-1:0] reap_entry;
  logic reap_read_fail;

  always_comb begin
    reap_go = 1'b0;
    reap_entry = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      reap_hits[i] = (ent_state_q[i] == EntSent) && ent_fail_q[i] &&
          !(k2_apply && (k2_entry == TxEntryWidth'(i)));
    end
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (reap_hits[i] && !reap_go) begin
        reap_go = queues_room && !c1_failover;
        reap_entry = TxEntryWidth'(i);
      end
    end
  end

  assign reap_read_fail = reap_go && ent_pio_q[reap_entry] && ent_read_q[reap_entry];

  // Next state of every entry
  ent_state_e ent_state_d[TxEntries];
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
          (peer_sent && (peer_sent_entry == TxEntryWidth'(i))) ||
          (nr_drop && (nr_pkt_q.entry == TxEntryWidth'(i))) ||
          (cp_abandon && cp_own_q && (cp_pkt_q.entry == TxEntryWidth'(i)))) begin
        ent_state_d[i] = EntSent;
      end
      if (expire_hits[i] || (relay_go && (relay_entry == TxEntryWidth'(i)))) begin
        ent_state_d[i] = EntRetry;
      end
      if (k2_apply && k2_sent && (k2_entry == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (c1_to_other && c1_select_q[i]) begin
        ent_state_d[i] = EntQueued;
      end
      if (rd_go && (rd_entry == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntQueued;
      end
      if (dp_go && (dp_entry == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (c1_free && c1_select_q[i]) begin
        ent_state_d[i] = EntFree;
      end
      if (reap_go && (reap_entry == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (np_load && (alloc_entry_q == TxEntryWidth'(i))) begin
        ent_state_d[i] = load_relay ? EntRetry : EntQueued;
      end
    end
    // Count frees and allocations; the four ways to free act on distinct entries
    free_count_d = free_count_q + (TxEntryWidth + 1)'(k2_apply && k2_sent) +
        (TxEntryWidth + 1)'(c1_free) + (TxEntryWidth + 1)'(dp_go) +
        (TxEntryWidth + 1)'(reap_go) - (TxEntryWidth + 1)'(np_load);
  end

  // Allocate the lowest entry free in the next cycle. It is either the lowest one free now or
  // one of the four freed now, so the search runs on registers and the go signals only pick among
  // indices. The action stage and the reaper decide last, so their frees are taken last, and
  // np_load, which comes last of all, picks between two finished results. Nothing but np_load
  // takes a free entry.
  typedef struct packed {
    logic found;
    logic [TxEntryWidth-1:0] entry;
  } free_pick_t;

  function automatic free_pick_t lowest_of_three(input free_pick_t [2:0] picks);
    free_pick_t lowest;
    logic wins;
    lowest = '0;
    for (int unsigned j = 0; j < 3; j++) begin
      wins = picks[j].found;
      for (int unsigned k = 0; k < 3; k++) begin
        if ((k < j) && picks[k].found && (picks[k].entry <= picks[j].entry)) begin
          wins = 1'b0;
        end
        if ((k > j) && picks[k].found && (picks[k].entry < picks[j].entry)) begin
          wins = 1'b0;
        end
      end
      if (wins) begin
        lowest = picks[j];
      end
    end
    return lowest;
  endfunction

  logic [TxEntries-1:0] free_now;
  free_pick_t free_first;
  free_pick_t free_first_kept;
  free_pick_t early_pick;
  free_pick_t early_pick_kept;
  free_pick_t late_pick;
  free_pick_t late_pick_kept;
  free_pick_t k2_freed;
  free_pick_t dp_freed;
  free_pick_t c1_freed;
  free_pick_t reap_freed;

  always_comb begin
    free_first = '0;
    free_first_kept = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      free_now[i] = (ent_state_q[i] == EntFree);
      if (free_now[i] && !free_first.found) begin
        free_first = '{found: 1'b1, entry: TxEntryWidth'(i)};
      end
      if (free_now[i] && (alloc_entry_q != TxEntryWidth'(i)) && !free_first_kept.found) begin
        free_first_kept = '{found: 1'b1, entry: TxEntryWidth'(i)};
      end
    end
  end

  assign k2_freed = '{found: k2_apply && k2_sent, entry: k2_entry};
  assign dp_freed = '{found: dp_go, entry: dp_entry};
  assign c1_freed = '{found: c1_free, entry: c1_entry_q};
  assign reap_freed = '{found: reap_go, entry: reap_entry};

  assign early_pick = lowest_of_three({k2_freed, dp_freed, free_first});
  assign early_pick_kept = lowest_of_three({k2_freed, dp_freed, free_first_kept});
  assign late_pick = lowest_of_three({reap_freed, c1_freed, early_pick});
  assign late_pick_kept = lowest_of_three({reap_freed, c1_freed, early_pick_kept});
  assign alloc_entry_d = np_load ? late_pick_kept.entry : late_pick.entry;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_count_q <= (TxEntryWidth + 1)'(TxEntries);
      alloc_entry_q <= '0;
      ent_lane_q <= '0;
      ent_relay_q <= '0;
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
        ent_type_q[i] <= PKT_NONE;
        ent_other_q[i] <= 1'b0;
        ent_retries_q[i] <= '0;
        ent_acked_q[i] <= 1'b0;
        ent_fail_q[i] <= 1'b0;
        ent_move_q[i] <= 1'b0;
        ent_slot_rsp_q[i] <= 1'b0;
        ent_hold_q[i] <= 1'b0;
        ent_slot_q[i] <= '0;
        ent_wait_q[i] <= 1'b0;
        ent_done_q[i] <= 1'b0;
        ent_err_q[i] <= 1'b0;
        ent_peer_q[i] <= 1'b0;
      end
    end else begin
      free_count_q  <= free_count_d;
      alloc_entry_q <= alloc_entry_d;
      for (int unsigned i = 0; i < TxEntries; i++) begin
        ent_state_q[i] <= ent_state_d[i];

        // Start the timer
        if ((sent_valid_i && (sent_entry_i == TxEntryWidth'(i))) ||
            (cp_abandon && cp_own_q && (cp_pkt_q.entry == TxEntryWidth'(i)))) begin
          ent_ts_q[i]   <= send_time;
          ent_lane_q[i] <= 1'b0;
        end
        if (peer_sent && (peer_sent_entry == TxEntryWidth'(i))) begin
          ent_ts_q[i]   <= send_time;
          ent_lane_q[i] <= 1'b1;
        end

        // Count retries, restarting on the other port
        if (c1_go && c1_select_q[i]) begin
          if (c1_action == ActRetry || (c1_action == ActForeign && ent_other_q[i])) begin
            ent_retries_q[i] <= ent_retries_q[i] + 1'b1;
          end else if (c1_action == ActForeign || c1_action == ActFailover) begin
            ent_retries_q[i] <= 4'd1;
            ent_other_q[i]   <= 1'b1;
          end else if (c1_action == ActRelay && !ent_other_q[i]) begin
            ent_retries_q[i] <= '0;
            ent_other_q[i]   <= 1'b1;
          end
        end
        if (((rd_go && (rd_entry == TxEntryWidth'(i))) ||
             (nr_redirect && (nr_pkt_q.entry == TxEntryWidth'(i)))) && !ent_other_q[i]) begin
          ent_retries_q[i] <= '0;
          ent_other_q[i]   <= 1'b1;
        end

        // Mark relays until the action stage has handed them on
        if ((relay_go && (relay_entry == TxEntryWidth'(i))) ||
            (load_relay && (alloc_entry_q == TxEntryWidth'(i)))) begin
          ent_relay_q[i] <= 1'b1;
        end else if (c1_go && c1_select_q[i]) begin
          ent_relay_q[i] <= 1'b0;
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
        if ((ent_state_q[i] != EntFree) && flush_seen && (txq.req.dst == ent_dst_q[i])) begin
          if (!txq.req.addr[NoticeRebindBit]) begin
            ent_fail_q[i] <= 1'b1;
          end else if (txq.req.addr[NoticePortBit] != PortIndex) begin
            ent_move_q[i] <= 1'b1;
          end
        end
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

        // Follow the slot of a read response until it is drained or freed
        if (((sent_valid_i && (sent_entry_i == TxEntryWidth'(i))) ||
             (peer_sent && (peer_sent_entry == TxEntryWidth'(i))) ||
             (nr_drop && (nr_pkt_q.entry == TxEntryWidth'(i))) ||
             (cp_abandon && cp_own_q && (cp_pkt_q.entry == TxEntryWidth'(i))))) begin
          ent_hold_q[i] <= 1'b0;
        end
        if (c1_go && c1_select_q[i]) begin
          ent_done_q[i] <= 1'b0;
          if (c1_replay) begin
            ent_wait_q[i] <= 1'b1;
            ent_peer_q[i] <= (c1_action != ActRetry);
          end
        end
        if (done_hit && (done_entry == TxEntryWidth'(i))) begin
          ent_wait_q[i] <= 1'b0;
          ent_done_q[i] <= 1'b1;
          ent_err_q[i]  <= replay.done_err;
          ent_slot_q[i] <= replay.done_slot;
          ent_hold_q[i] <= !replay.done_err;
        end

        if (np_load && (alloc_entry_q == TxEntryWidth'(i))) begin
          ent_slot_rsp_q[i] <= txq_rsp;
          ent_hold_q[i] <= txq_rsp;
          ent_slot_q[i] <= txq.req.slot;
          ent_wait_q[i] <= 1'b0;
          ent_done_q[i] <= 1'b0;
          ent_err_q[i] <= 1'b0;
          ent_peer_q[i] <= 1'b0;
          ent_dst_q[i] <= txq.req.dst;
          ent_seq_q[i] <= txq.seq;
          ent_inc_q[i] <= txq.inc;
          ent_par_q[i] <= ^{txq.req.dst, txq.seq, txq.inc};
          ent_sync_q[i] <= txq.sync;
          ent_pio_q[i] <= txq.pio;
          ent_read_q[i] <= (txq.req.ptype == PKT_READ_REQ);
          ent_type_q[i] <= txq.req.ptype;
          ent_other_q[i] <= 1'b0;
          ent_retries_q[i] <= '0;
          ent_acked_q[i] <= 1'b0;
          ent_fail_q[i] <= 1'b0;
          ent_move_q[i] <= 1'b0;
        end
      end
    end
  end

  // Reports to the destination table, the register block and the voter
  logic [ReportWrites-1:0] upd_push;
  logic [ReportWrites-1:0][$bits(upd_rec_t)-1:0] upd_data;
  logic [ReportWrites-1:0] evt_push;
  logic [ReportWrites-1:0][$bits(evt_rec_t)-1:0] evt_data;
  logic c1_read_fail;
  logic report_parity_err;

  always_comb begin
    upd_push[0] = k2_upd;
    upd_data[0] = k2_upd_rec;
    upd_push[1] = c1_upd;
    upd_data[1] = c1_upd_rec;
    upd_push[2] = rd_go && rd_from_rt && !ent_other_q[rd_entry];
    upd_data[2] = upd_rec_t'{op: NodeRebind, node: rd_pkt.hdr.dst, port: !PortIndex};

    evt_push[0] = k2_evt;
    evt_data[0] = k2_evt_rec;
    evt_push[1] = c1_evt || dp_go;
    evt_data[1] = dp_go ? make_evt(EVT_DEST_DOWN, {12'd0, 1'b1, dp_type, ent_dst_q[dp_entry]}) :
        c1_evt_rec;
    evt_push[2] = stall_evt_i || ack_overflow;
    evt_data[2] = stall_evt_i ? make_evt(EVT_LINK_STALL, {23'd0, PortIndex}) :
        make_evt(EVT_NO_RESOURCE, {8'd1, 15'd0, PortIndex});

    upd_push[3] = 1'b0;
    upd_data[3] = '0;
    // The resend at a failover counts as a retry too
    evt_push[3] = reap_go || c1_failover;
    evt_data[3] = c1_failover ? make_evt(EVT_RETRY, {11'd0, PortIndex, 4'd0, c1_dst}) :
        make_evt(EVT_DEST_DOWN, {12'd0, 1'b1, ent_type_q[reap_entry], ent_dst_q[reap_entry]});
  end

  assign c1_read_fail = c1_fail_report && c1_pio && c1_read;

  // One PIO read is pending at a time, so at most one of these fails in a cycle. Read each
  // candidate's fields first and choose last, because the choice settles late.
  logic [TxEntryWidth-1:0] fail_entry;
  logic [NodeWidth-1:0] fail_node;
  logic [SeqWidth-1:0] fail_seq;

  always_comb begin
    if (c1_read_fail) begin
      fail_entry = c1_entry_q;
      fail_node  = c1_dst;
      fail_seq   = c1_seq;
    end else if (dp_read_fail) begin
      fail_entry = dp_entry;
      fail_node  = ent_dst_q[dp_entry];
      fail_seq   = ent_seq_q[dp_entry];
    end else if (reap_read_fail) begin
      fail_entry = reap_entry;
      fail_node  = ent_dst_q[reap_entry];
      fail_seq   = ent_seq_q[reap_entry];
    end else begin
      fail_entry = k2_entry;
      fail_node  = ent_dst_q[k2_entry];
      fail_seq   = ent_seq_q[k2_entry];
    end
  end

  qtm_tx_report u_report (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .upd_push_i(upd_push),
      .upd_data_i(upd_data),
      .upd(upd),
      .evt_push_i(evt_push),
      .evt_data_i(evt_data),
      .evt(evt),
      .fail_valid_i(c1_read_fail || k2_fail_report || dp_read_fail || reap_read_fail),
      .fail_node_i(fail_node),
      .fail_seq_i(fail_seq),
      .fail_tag_i({PortIndex, fail_entry}),
      .pio_fail(pio_fail),
      .room_o(report_room),
      .parity_err_o(report_parity_err)
  );

  // Slots to free, one a cycle
  localparam int unsigned FreeWrites = 6;
  localparam int unsigned FreeDepth = 8;
  localparam int unsigned FreeRoom = FreeDepth - FreeWrites - 1;

  logic [FreeWrites-1:0] free_push;
  logic [FreeWrites-1:0][SlotWidth-1:0] free_data;
  logic free_valid;
  logic [SlotWidth-1:0] free_head;
  logic [$clog2(FreeDepth+1)-1:0] free_count;
  logic free_overflow;
  logic free_parity_err;

  always_comb begin
    free_push[0] = drain_free_i;
    free_data[0] = drain_free_slot_i;
    free_push[1] = c1_slot_free;
    free_data[1] = c1_slot;
    free_push[2] = dp_go && ent_hold_q[dp_entry];
    free_data[2] = ent_slot_q[dp_entry];
    free_push[3] = fr_drop && fr_pkt_q.has_slot;
    free_data[3] = fr_pkt_q.slot;
    free_push[4] = rsp_fail_seen;
    free_data[4] = txq.req.slot;
    free_push[5] = nr_drop || nr_fr_drop;
    free_data[5] = nr_pkt_q.slot;
  end

  qtm_tx_fifo #(
      .Width (SlotWidth),
      .Depth (FreeDepth),
      .Writes(FreeWrites)
  ) u_free_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(free_push),
      .data_i(free_data),
      .valid_o(free_valid),
      .pop_i(1'b1),
      .data_o(free_head),
      .count_o(free_count),
      .overflow_o(free_overflow),
      .parity_err_o(free_parity_err)
  );

  assign free_room = (free_count <= ($clog2(FreeDepth + 1))'(FreeRoom));
  assign queues_room = report_room && free_room;
  assign slot.free_valid = free_valid;
  assign slot.free_slot = free_head;
  assign slot.alloc_ready = 1'b0;

  // Fatal errors
  logic fatal_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= c1_parity_err || ack_parity_err || retry_parity_err || report_parity_err ||
          pipe_parity_err || free_parity_err || resend_parity_err;
    end
  end
  assign fatal_o = fatal_q;

  // The retry queue holds every entry at most once, so it cannot overflow. The pipeline holds
  // fewer packets than the pipe queue has places.
  logic unused;
  assign unused = ^{cfg_i, retry_count, retry_overflow, late_pick.found, late_pick_kept.found,
                    pipe_count, pipe_overflow, free_overflow, slot.alloc_valid, slot.alloc_slot,
                    resend_count, resend_overflow};

endmodule
