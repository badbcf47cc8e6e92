// Transmit side testbench

module tb_fabric_tx;
  import qtm_pkg::*;
  import qtm_tx_pkg::*;

  import "DPI-C" function int unsigned qtm_crc32(
    input byte unsigned bytes[],
    input int len
  );

  localparam logic [NodeWidth-1:0] HubNode = 8'h05;
  localparam logic [IncWidth-1:0] IncBase = 8'h40;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int MaxPacketBytes = HeaderBytes + MaxPayloadBytes + CrcBytes;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic halt;
  logic [1:0] freeze;
  logic [1:0] tvalid;
  logic [1:0] tready;
  logic [1:0][FabDataWidth-1:0] tdata;
  logic [1:0][FabKeepWidth-1:0] tkeep;
  logic [1:0] tlast;
  logic [TxEntryWidth-1:0] txq_entry[2];

  qtm_tx_req_if pio_req ();
  qtm_tx_req_if rsp_req ();
  qtm_txq_if txq0 ();
  qtm_txq_if txq1 ();
  qtm_node_upd_if upd0 ();
  qtm_node_upd_if upd1 ();
  qtm_node_upd_if sw_upd ();
  qtm_rdrsp_if node_fail ();
  qtm_rdrsp_if pio_fail0 ();
  qtm_rdrsp_if pio_fail1 ();
  qtm_evt_if node_evt ();
  qtm_evt_if evt0 ();
  qtm_evt_if evt1 ();
  qtm_check_if node_check ();
  qtm_check_if check0 ();
  qtm_check_if check1 ();
  qtm_ack_req_if ack_req0 ();
  qtm_ack_req_if ack_req1 ();
  qtm_ack_rx_if ack_in0 ();
  qtm_ack_rx_if ack_in1 ();
  qtm_buf_if drain0 ();
  qtm_buf_if drain1 ();
  qtm_slot_if slot0 ();
  qtm_slot_if slot1 ();
  qtm_tx_handoff_if hand01 ();
  qtm_tx_handoff_if hand10 ();
  qtm_port_ctl_if port_ctl0 ();
  qtm_port_ctl_if port_ctl1 ();
  qtm_rd_credit_if credit0 ();
  qtm_rd_credit_if credit1 ();
  qtm_replay_if replay0 ();
  qtm_replay_if replay1 ();
  logic [1:0] rsp_room;
  logic [NumNodes-1:0] bound;

  // Code of the packet request, as the voter sends it
  logic pio_bad_parity;
  logic pio_drop_valid_b;
  logic pio_valid_b;
  logic pio_parity;
  logic pio_phase;
  logic [1:0] pio_rail;
  logic [1:0][1:0] txq_rails;
  logic txq_bad_parity;

  assign pio_valid_b = pio_req.valid && !pio_drop_valid_b;
  assign pio_parity  = (^pio_req.req) ^ pio_bad_parity;

  always @(posedge clk) begin
    pio_phase <= rst_n ? !pio_phase : 1'b0;
  end

  qtm_tx_node u_node (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .halt_i(halt),
      .pio_req(pio_req),
      .pio_valid_b_i(pio_valid_b),
      .pio_parity_i(pio_parity),
      .phase_i(pio_phase),
      .phase_n_i(!pio_phase),
      .pio_rail_o(pio_rail),
      .rsp_req(rsp_req),
      .txq0(txq0),
      .txq1(txq1),
      .txq0_entry_i(txq_entry[0]),
      .txq1_entry_i(txq_entry[1]),
      .rsp_room_i(rsp_room),
      .bound_o(bound),
      .upd0(upd0),
      .upd1(upd1),
      .sw_upd(sw_upd),
      .fail(node_fail),
      .evt(node_evt),
      .check(node_check)
  );

  qtm_fabric_tx #(
      .PortIndex(1'b0)
  ) u_tx0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .freeze_i(freeze[0]),
      .tx_tvalid(tvalid[0]),
      .tx_tready(tready[0]),
      .tx_tdata(tdata[0]),
      .tx_tkeep(tkeep[0]),
      .tx_tlast(tlast[0]),
      .txq(txq0),
      .phase_i(pio_phase),
      .phase_n_i(!pio_phase),
      .txq_rail_o(txq_rails[0]),
      .txq_entry_o(txq_entry[0]),
      .ack_req(ack_req0),
      .ack_in0(ack_in0),
      .ack_in1(ack_in1),
      .upd(upd0),
      .pio_fail(pio_fail0),
      .drain(drain0),
      .slot(slot0),
      .credit(credit0),
      .replay(replay0),
      .rsp_room_o(rsp_room[0]),
      .handoff_out(hand01),
      .handoff_in(hand10),
      .evt(evt0),
      .port_ctl(port_ctl0),
      .check(check0)
  );

  qtm_fabric_tx #(
      .PortIndex(1'b1)
  ) u_tx1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .freeze_i(freeze[1]),
      .tx_tvalid(tvalid[1]),
      .tx_tready(tready[1]),
      .tx_tdata(tdata[1]),
      .tx_tkeep(tkeep[1]),
      .tx_tlast(tlast[1]),
      .txq(txq1),
      .phase_i(pio_phase),
      .phase_n_i(!pio_phase),
      .txq_rail_o(txq_rails[1]),
      .txq_entry_o(txq_entry[1]),
      .ack_req(ack_req1),
      .ack_in0(ack_in0),
      .ack_in1(ack_in1),
      .upd(upd1),
      .pio_fail(pio_fail1),
      .drain(drain1),
      .slot(slot1),
      .credit(credit1),
      .replay(replay1),
      .rsp_room_o(rsp_room[1]),
      .handoff_out(hand10),
      .handoff_in(hand01),
      .evt(evt1),
      .port_ctl(port_ctl1),
      .check(check1)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int cycle;
  int errors;
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: %0d cycles", WatchdogCycles);
    $display("TEST FAILED tb_fabric_tx");
    $finish;
  end

  function automatic void fail_check(input string what);
    errors++;
    $error("%s", what);
  endfunction

  // Requests issued and packets delivered, per destination
  typedef struct packed {
    pkt_type_e ptype;
    logic [FabAddrWidth-1:0] addr;
    logic [LenWidth-1:0] len;
    logic [PioDataWidth-1:0] data;
  } op_t;

  op_t issued[int][$];
  op_t delivered[int][$];
  int accepted_reqs;
  int done_count;
  int done_pio_count;

  // Peer receive records
  bit rec_synced[int];
  logic [IncWidth-1:0] rec_inc[int];
  logic [SeqWidth-1:0] rec_exp[int];

  // Loss and answer policies per node
  int drop_packets[int];
  int drop_acks[int];
  int drop_copies[longint];
  int drop_ack_copies[longint];
  ack_status_e force_status[int];
  int force_count[int];
  bit hold_acks;
  int double_acks;
  int forbid_node;
  logic [IncWidth-1:0] forbid_inc;
  int forbid_after;
  int loss_permille;
  bit strict_order;
  int ack_delay_max;
  bit ack_port_random;
  int ready_percent[2];
  bit expect_fatal;
  int fatal_seen[3];
  bit [1:0] ready_forced_low;

  // Every copy of one (node, incarnation, sequence) must be identical
  typedef struct packed {
    pkt_hdr_t hdr;
    logic [PioDataWidth-1:0] payload;
  } copy_t;
  copy_t first_copy[longint];
  bit rsp_delivered[logic [31:0]];
  byte unsigned rx_bytes[2][$];
  int rx_beats[2];
  int copy_end[longint];
  int copy_cycle[longint];
  int retry_gaps[$];
  int next_new_seq[longint];
  bit sync_acked[longint];
  int copies_seen[2];
  int packets_seen[2];
  int new_seen_cycle[int];
  int new_seen_port[int];
  int acks_seen[2];
  pkt_type_e wire_order[2][$];

  // Copies and out-of-window drops of every packet, and the order of second copies to one node
  int copies_of[longint];
  int oow_of[longint];
  int resend_order[$];
  int resend_node = -1;

  // ACK requests the testbench asked to send, per port
  typedef struct {
    logic [NodeWidth-1:0] node;
    logic [SeqWidth-1:0] seq;
    logic [IncWidth-1:0] inc;
    logic [TagWidth-1:0] tag;
    ack_status_e status;
  } ack_t;
  ack_t ack_expect[2][$];

  // ACKs on their way back from the peer
  typedef struct {
    int   due;
    int   port;
    ack_t ack;
  } pending_ack_t;
  pending_ack_t pending[$];
  int acks_delivered;
  int acks_paired;
  bit last_ack_valid[2];
  ack_t last_ack[2];

  function automatic bit same_ack(input ack_t a, input ack_t b);
    return a.node == b.node && a.seq == b.seq && a.inc == b.inc && a.tag == b.tag &&
        a.status == b.status;
  endfunction

  // Events and failures
  int evt_count[evt_code_e];
  int fail_reports;
  int link_stall_cycle;
  logic [SeqWidth-1:0] last_fail_seq;
  logic [NodeWidth-1:0] last_fail_node;
  logic [TagWidth-1:0] last_fail_tag;
  typedef struct {
    logic [SeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
  } done_t;
  done_t dones[$];
  int pio_taken;

  // Latency probes
  int last_pio_fire;
  int last_txq_fire;
  int first_tvalid_after_txq[2];

  // Latest run-out of an ACK timeout after the last beat: nine ticks of an eighth plus one
  function automatic int timeout_longest();
    return TimerTicks * (int'(cfg.ack_timeout >> TickShift) + 1);
  endfunction

  function automatic int events(input evt_code_e code);
    return evt_count.exists(code) ? evt_count[code] : 0;
  endfunction

  function automatic longint key_of(input logic [NodeWidth-1:0] node,
                                    input logic [IncWidth-1:0] inc, input logic [SeqWidth-1:0] seq);
    return (longint'(node) << 24) | (longint'(inc) << 16) | longint'(seq);
  endfunction

  function automatic longint stream_of(input logic [NodeWidth-1:0] node,
                                       input logic [IncWidth-1:0] inc);
    return (longint'(node) << 8) | longint'(inc);
  endfunction

  // Next sequence number of the first incarnation of a node, once its sync packet has left
  function automatic int next_seq_of(input logic [NodeWidth-1:0] node);
    longint stream;
    stream = stream_of(node, IncBase);
    return next_new_seq.exists(stream) ? next_new_seq[stream] : 0;
  endfunction

  function automatic int payload_of(input pkt_hdr_t hdr);
    if (hdr.ptype == PKT_READ_REQ || hdr.ptype == PKT_ACK) return 0;
    return int'(hdr.len);
  endfunction

  function automatic bit newer(input logic [IncWidth-1:0] a, input logic [IncWidth-1:0] b);
    logic [IncWidth-1:0] diff;
    diff = a - b;
    return (diff >= 1) && (diff <= 127);
  endfunction

  // Queue an ACK from the peer
  function automatic void send_ack(input int port, input pkt_hdr_t hdr, input ack_status_e status);
    pending_ack_t item;
    int delay;
    delay = 1 + $urandom_range(0, ack_delay_max);
    item.due = cycle + delay;
    item.port = ack_port_random ? $urandom_range(0, 1) : port;
    item.ack.node = hdr.dst;
    item.ack.seq = hdr.seq;
    item.ack.inc = hdr.inc;
    item.ack.tag = hdr.tag;
    item.ack.status = status;
    pending.push_back(item);

    // Answer twice, on the same port or on the other one
    if (double_acks != 0) begin
      if (double_acks == 2) item.port = 1 - item.port;
      pending.push_back(item);
    end
  endfunction

  // Far-end receiver for one packet to node hdr.dst
  function automatic void peer_receive(input int port, input pkt_hdr_t hdr,
                                       input logic [PioDataWidth-1:0] payload);
    int node;
    longint key;
    longint stream;
    copy_t copy;
    op_t op;
    logic [SeqWidth-1:0] behind;
    node = int'(hdr.dst);
    key = key_of(hdr.dst, hdr.inc, hdr.seq);
    stream = stream_of(hdr.dst, hdr.inc);
    copies_seen[port]++;
    copy_cycle[key] = cycle;
    copies_of[key] = copies_of.exists(key) ? copies_of[key] + 1 : 1;
    if (node == resend_node && copies_of[key] == 2) resend_order.push_back(int'(hdr.seq));
    if (node == forbid_node && hdr.inc == forbid_inc && cycle > forbid_after) begin
      fail_check($sformatf(
                 "node %0h seq %0d of a reset incarnation sent after the reset", node, hdr.seq));
    end

    // Compare every copy with the first, and time the first retry from the end of the first copy
    copy.hdr = hdr;
    copy.payload = payload;
    if (first_copy.exists(key) && copy_end[key] >= 0) begin
      retry_gaps.push_back(cycle - (rx_beats[port] - 1) - copy_end[key]);
      copy_end[key] = -1;
    end
    // A resent read response is fetched again, so only its header fields stay the same
    if (first_copy.exists(key) && is_slot_rsp(hdr)) begin
      if (first_copy[key].hdr.dst != hdr.dst || first_copy[key].hdr.tag != hdr.tag ||
          first_copy[key].hdr.ptype != hdr.ptype || rsp_key(
              first_copy[key].hdr.addr
          ) != rsp_key(
              hdr.addr
          )) begin
        fail_check($sformatf("resent response to %0h seq %0d differs from the first", node, hdr.seq
                   ));
      end
    end else if (first_copy.exists(key)) begin
      if (first_copy[key] != copy) begin
        fail_check($sformatf("copy of node %0h seq %0d differs from the first", node, hdr.seq));
      end
    end else begin
      first_copy[key] = copy;
      copy_end[key]   = cycle;
      packets_seen[port]++;
      new_seen_cycle[int'(node)] = cycle;
      new_seen_port[int'(node)] = port;
      if (!next_new_seq.exists(stream)) begin
        if (!hdr.sync || hdr.seq != 0) begin
          fail_check(
              $sformatf(
              "first packet to %0h inc %0h: sync %0d seq %0d", node, hdr.inc, hdr.sync, hdr.seq));
        end
        next_new_seq[stream] = 0;
      end else if (hdr.sync) begin
        fail_check($sformatf("sync on later packet to %0h seq %0d", node, hdr.seq));
      end
      if (strict_order && int'(hdr.seq) != next_new_seq[stream]) begin
        fail_check($sformatf(
                   "node %0h new seq %0d, expected %0d", node, hdr.seq, next_new_seq[stream]));
      end
      if (hdr.seq != 0 && !sync_acked[stream]) begin
        fail_check($sformatf(
                   "node %0h seq %0d sent before its sync packet was acknowledged", node, hdr.seq));
      end
      if (int'(hdr.seq) >= next_new_seq[stream]) next_new_seq[stream] = int'(hdr.seq) + 1;
    end

    // Forced answers
    if (force_count.exists(node) && force_count[node] != 0) begin
      force_count[node]--;
      send_ack(port, hdr, force_status[node]);
      return;
    end

    // Lose the packet
    if ($urandom_range(0, 999) < loss_permille) return;
    if (drop_copies.exists(key) && drop_copies[key] != 0) begin
      drop_copies[key]--;
      return;
    end
    if (drop_packets.exists(node) && drop_packets[node] != 0) begin
      if (drop_packets[node] > 0) drop_packets[node]--;
      return;
    end

    // Incarnation and sequence, as a go-back-N receiver
    if (hdr.sync && (!rec_synced.exists(
            node
        ) || !rec_synced[node] || newer(
            hdr.inc, rec_inc[node]
        ))) begin
      rec_synced[node] = 1'b1;
      rec_inc[node] = hdr.inc;
      rec_exp[node] = hdr.seq;
    end
    if (!rec_synced.exists(node) || rec_inc[node] != hdr.inc) begin
      send_ack(port, hdr, ACK_RESYNC);
      return;
    end
    behind = rec_exp[node] - hdr.seq;
    if (behind == 0) begin
      rec_exp[node]++;
      op.ptype = hdr.ptype;
      op.addr  = hdr.addr;
      op.len   = hdr.len;
      op.data  = payload;
      delivered[node].push_back(op);
      if (is_slot_rsp(hdr)) rsp_delivered[rsp_key(hdr.addr)] = 1'b1;
    end else if (behind > 16'd32768) begin
      oow_of[key] = oow_of.exists(key) ? oow_of[key] + 1 : 1;
      return;
    end
    if (drop_ack_copies.exists(key) && drop_ack_copies[key] != 0) begin
      drop_ack_copies[key]--;
      return;
    end
    if (drop_acks.exists(node) && drop_acks[node] != 0) begin
      if (drop_acks[node] > 0) drop_acks[node]--;
      return;
    end
    if ($urandom_range(0, 999) < loss_permille) return;
    send_ack(port, hdr, ACK_OK);
  endfunction

  function automatic void note_sync_ack(input ack_t ack);
    longint key;
    key = key_of(ack.node, ack.inc, ack.seq);
    if (first_copy.exists(key) && first_copy[key].hdr.sync) begin
      sync_acked[stream_of(ack.node, ack.inc)] = 1'b1;
    end
  endfunction

  // Collect and check packets on both links

  task automatic check_packet(input int port);
    byte unsigned bytes[MaxPacketBytes];
    pkt_hdr_t hdr;
    logic [PioDataWidth-1:0] payload;
    int total;
    int plen;
    int unsigned crc;
    int unsigned sent_crc;
    ack_t expect_ack;
    total = rx_bytes[port].size();
    bytes = '{default: 8'h00};
    for (int i = 0; i < total && i < MaxPacketBytes; i++) bytes[i] = rx_bytes[port][i];
    rx_bytes[port].delete();
    if (total < 16 || total > MaxPacketBytes) begin
      fail_check($sformatf("port %0d: packet of %0d bytes", port, total));
      return;
    end
    for (int i = 0; i < HeaderBytes; i++) hdr[8*i+:8] = bytes[i];
    plen = payload_of(hdr);
    if (total != HeaderBytes + plen + CrcBytes) begin
      fail_check($sformatf("port %0d: %0d bytes for payload %0d", port, total, plen));
      return;
    end
    if (rx_beats[port] != (16 + plen + 15) / 16) begin
      fail_check($sformatf("port %0d: %0d beats for payload %0d", port, rx_beats[port], plen));
    end
    crc = qtm_crc32(bytes, HeaderBytes + plen);
    sent_crc = {bytes[total-1], bytes[total-2], bytes[total-3], bytes[total-4]};
    if (crc != sent_crc) begin
      fail_check($sformatf("port %0d: CRC %08h, expected %08h", port, sent_crc, crc));
    end
    if (hdr.src != HubNode || hdr.rsvd != 0) begin
      fail_check($sformatf("port %0d: src %0h rsvd %0h", port, hdr.src, hdr.rsvd));
    end
    payload = '0;
    for (int i = 0; i < plen && i < 8; i++) payload[8*i+:8] = bytes[HeaderBytes+i];
    if (is_slot_rsp(hdr)) check_rsp_payload(port, hdr, bytes);
    wire_order[port].push_back(hdr.ptype);
    if (hdr.ptype == PKT_ACK) begin
      acks_seen[port]++;
      if (ack_expect[port].size() == 0) begin
        fail_check($sformatf("port %0d: unexpected ACK", port));
        return;
      end
      expect_ack = ack_expect[port].pop_front();
      if (hdr.dst != expect_ack.node || hdr.seq != expect_ack.seq || hdr.inc != expect_ack.inc ||
          hdr.tag != expect_ack.tag || hdr.addr != {30'd0, expect_ack.status} ||
          hdr.len != 0 || hdr.sync) begin
        fail_check($sformatf("port %0d: ACK fields differ", port));
      end
      return;
    end
    peer_receive(port, hdr, payload);
  endtask

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst_n && tvalid[p] && tready[p]) begin
        for (int i = 0; i < BeatBytes; i++) begin
          if (tkeep[p][i]) rx_bytes[p].push_back(tdata[p][8*i+:8]);
        end
        rx_beats[p]++;
        if (tlast[p]) begin
          check_packet(p);
          rx_beats[p] = 0;
        end
      end
    end
  end

  // Link ready, ACK return and event collection
  always @(negedge clk) begin
    int chosen[2];
    for (int p = 0; p < 2; p++) begin
      tready[p] <= !ready_forced_low[p] && ($urandom_range(1, 100) <= ready_percent[p]);
    end
    chosen[0] = -1;
    chosen[1] = -1;
    if (!hold_acks) begin
      foreach (pending[i]) begin
        if (pending[i].due <= cycle && chosen[pending[i].port] < 0) chosen[pending[i].port] = i;
      end
    end
    ack_in0.valid <= 1'b0;
    ack_in1.valid <= 1'b0;
    if (chosen[0] >= 0) begin
      ack_in0.valid <= 1'b1;
      ack_in0.node <= pending[chosen[0]].ack.node;
      ack_in0.seq <= pending[chosen[0]].ack.seq;
      ack_in0.inc <= pending[chosen[0]].ack.inc;
      ack_in0.tag <= pending[chosen[0]].ack.tag;
      ack_in0.status <= pending[chosen[0]].ack.status;
    end
    if (chosen[1] >= 0) begin
      ack_in1.valid <= 1'b1;
      ack_in1.node <= pending[chosen[1]].ack.node;
      ack_in1.seq <= pending[chosen[1]].ack.seq;
      ack_in1.inc <= pending[chosen[1]].ack.inc;
      ack_in1.tag <= pending[chosen[1]].ack.tag;
      ack_in1.status <= pending[chosen[1]].ack.status;
    end
    // A sync packet counts as acknowledged once its ACK reaches the hub
    for (int p = 0; p < 2; p++) begin
      if (chosen[p] >= 0 && pending[chosen[p]].ack.status == ACK_OK) begin
        note_sync_ack(pending[chosen[p]].ack);
      end
    end
    // Count identical ACKs on one port in consecutive cycles, or on both ports in one cycle
    for (int p = 0; p < 2; p++) begin
      if (chosen[p] >= 0) begin
        acks_delivered++;
        if (last_ack_valid[p] && same_ack(last_ack[p], pending[chosen[p]].ack)) acks_paired++;
      end
    end
    if (chosen[0] >= 0 && chosen[1] >= 0 && same_ack(pending[chosen[0]].ack, pending[chosen[1]].ack)) begin
      acks_paired++;
    end
    for (int p = 0; p < 2; p++) begin
      last_ack_valid[p] = (chosen[p] >= 0);
      if (chosen[p] >= 0) last_ack[p] = pending[chosen[p]].ack;
    end
    if (chosen[0] >= 0 && chosen[1] >= 0) begin
      pending.delete(chosen[0] > chosen[1] ? chosen[0] : chosen[1]);
      pending.delete(chosen[0] > chosen[1] ? chosen[1] : chosen[0]);
    end else if (chosen[0] >= 0) begin
      pending.delete(chosen[0]);
    end else if (chosen[1] >= 0) begin
      pending.delete(chosen[1]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (node_evt.evt.valid) evt_count[node_evt.evt.code]++;
      if (evt0.evt.valid) evt_count[evt0.evt.code]++;
      if (evt1.evt.valid) evt_count[evt1.evt.code]++;
      if (evt0.evt.valid && evt0.evt.code == EVT_LINK_STALL) link_stall_cycle = cycle;
      if (expect_fatal) begin
        if (node_check.fatal) fatal_seen[2]++;
        if (check0.fatal) fatal_seen[0]++;
        if (check1.fatal) fatal_seen[1]++;
      end else if (node_check.fatal || check0.fatal || check1.fatal) begin
        fail_check("fatal check raised");
      end
      if (node_fail.valid || pio_fail0.valid || pio_fail1.valid) begin
        fail_reports++;
        if (node_fail.valid) begin
          last_fail_node = node_fail.node;
          last_fail_seq  = node_fail.seq;
          last_fail_tag  = node_fail.tag;
        end else if (pio_fail0.valid) begin
          last_fail_node = pio_fail0.node;
          last_fail_seq  = pio_fail0.seq;
          last_fail_tag  = pio_fail0.tag;
        end else begin
          last_fail_node = pio_fail1.node;
          last_fail_seq  = pio_fail1.seq;
          last_fail_tag  = pio_fail1.tag;
        end
      end
      if (pio_req.done_valid) begin
        done_pio_count++;
        dones.push_back('{pio_req.done_seq, pio_req.done_tag});
      end
      if (rsp_req.done_valid) done_count++;
      if (pio_req.valid && pio_req.ready) last_pio_fire = cycle;
      if (!pio_bad_parity && !pio_drop_valid_b && (pio_rail == 2'b00 || pio_rail == 2'b11)) begin
        fail_check("request check flagged a good code");
      end
      for (int p = 0; p < 2; p++) begin
        if (!txq_bad_parity && (txq_rails[p] == 2'b00 || txq_rails[p] == 2'b11)) begin
          fail_check($sformatf("transmitter %0d check flagged a good code", p));
        end
      end
      for (int p = 0; p < 2; p++) begin
        if ((p == 0 ? (txq0.valid && txq0.ready) : (txq1.valid && txq1.ready))) begin
          last_txq_fire = cycle;
          first_tvalid_after_txq[p] = -1;
        end
        if (tvalid[p] && first_tvalid_after_txq[p] < 0) first_tvalid_after_txq[p] = cycle;
      end
    end
  end

  // Request drivers
  task automatic issue(input bit pio, input pkt_type_e ptype, input logic [NodeWidth-1:0] node,
                       input int len, input bit expect_delivery = 1'b1);
    op_t op;
    op.ptype = ptype;
    op.addr  = $urandom();
    op.len   = LenWidth'(len);
    op.data  = {$urandom(), $urandom()};
    for (int i = len; i < 8; i++) op.data[8*i+:8] = 8'h00;
    if (ptype == PKT_READ_REQ) op.data = '0;
    @(negedge clk);
    if (pio) begin
      pio_req.valid <= 1'b1;
      pio_req.pio <= 1'b1;
      pio_req.req <= '{
          ptype: ptype,
          dst: node,
          addr: op.addr,
          len: op.len,
          data: op.data,
          has_slot: 1'b0,
          slot: '0
      };
      @(posedge clk);
      while (!pio_req.ready) @(posedge clk);
      pio_req.valid <= 1'b0;
      pio_taken++;
    end else begin
      rsp_req.valid <= 1'b1;
      rsp_req.pio <= 1'b0;
      rsp_req.req <= '{
          ptype: ptype,
          dst: node,
          addr: op.addr,
          len: op.len,
          data: op.data,
          has_slot: 1'b0,
          slot: '0
      };
      @(posedge clk);
      while (!rsp_req.ready) @(posedge clk);
      rsp_req.valid <= 1'b0;
    end
    accepted_reqs++;
    if (expect_delivery) issued[int'(node)].push_back(op);
  endtask

  task automatic request_ack(input int port);
    ack_t ack;
    ack.node = 8'($urandom());
    ack.seq = 16'($urandom());
    ack.inc = 8'($urandom());
    ack.tag = 6'($urandom());
    ack.status = ack_status_e'($urandom_range(0, 2));
    @(negedge clk);
    if (port == 0) begin
      ack_req0.valid <= 1'b1;
      ack_req0.node <= ack.node;
      ack_req0.seq <= ack.seq;
      ack_req0.inc <= ack.inc;
      ack_req0.tag <= ack.tag;
      ack_req0.status <= ack.status;
      @(posedge clk);
      while (!ack_req0.ready) @(posedge clk);
      ack_req0.valid <= 1'b0;
    end else begin
      ack_req1.valid <= 1'b1;
      ack_req1.node <= ack.node;
      ack_req1.seq <= ack.seq;
      ack_req1.inc <= ack.inc;
      ack_req1.tag <= ack.tag;
      ack_req1.status <= ack.status;
      @(posedge clk);
      while (!ack_req1.ready) @(posedge clk);
      ack_req1.valid <= 1'b0;
    end
    ack_expect[port].push_back(ack);
  endtask

  task automatic node_command(input logic [1:0] op, input logic [NodeWidth-1:0] node,
                              input logic port);
    @(negedge clk);
    sw_upd.valid <= 1'b1;
    if (!$cast(sw_upd.op, op)) fail_check("bad node command");
    sw_upd.node <= node;
    sw_upd.port <= port;
    @(posedge clk);
    while (!sw_upd.ready) @(posedge clk);
    sw_upd.valid <= 1'b0;
  endtask

  // Wait until nothing is left in flight
  task automatic drain(input int limit = 20000);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 400; i++) begin
      @(posedge clk);
      if (pending.size() == 0 && !tvalid[0] && !tvalid[1] &&
          u_tx0.u_table.free_count_q == TxEntries && u_tx1.u_table.free_count_q == TxEntries)
        quiet++;
      else quiet = 0;
    end
    if (quiet < 400) fail_check("traffic did not drain");
  endtask

  // Compare delivered operations with the issued ones
  task automatic check_delivery();
    foreach (issued[node]) begin
      if (!delivered.exists(node)) begin
        fail_check($sformatf("node %0h: nothing delivered of %0d", node, issued[node].size()));
        continue;
      end
      if (delivered[node].size() != issued[node].size()) begin
        fail_check(
            $sformatf(
            "node %0h: %0d delivered, %0d issued", node, delivered[node].size(), issued[node].size()
            ));
        continue;
      end
      for (int i = 0; i < issued[node].size(); i++) begin
        if (issued[node][i] != delivered[node][i]) begin
          fail_check($sformatf("node %0h op %0d differs", node, i));
        end
      end
    end
    foreach (delivered[node]) begin
      if (!issued.exists(node)) fail_check($sformatf("node %0h: delivery not issued", node));
    end
    if (ack_expect[0].size() != 0 || ack_expect[1].size() != 0) begin
      fail_check("requested ACKs not sent");
    end
  endtask

  // Check that every PIO request was reported once, and that every PIO read sent was reported
  // with its own seq and tag. A write or interrupt is reported before it has a tag.
  task automatic check_dones();
    if (dones.size() != pio_taken) begin
      fail_check($sformatf("%0d PIO reports for %0d PIO requests", dones.size(), pio_taken));
    end
    foreach (first_copy[key]) begin
      bit found;
      if (first_copy[key].hdr.ptype != PKT_READ_REQ) continue;
      found = 1'b0;
      foreach (dones[i]) begin
        if (first_copy[key].hdr.seq == dones[i].seq && first_copy[key].hdr.tag == dones[i].tag)
          found = 1'b1;
      end
      if (!found)
        fail_check($sformatf("read to %0h seq %0d tag %0h never reported",
                             first_copy[key].hdr.dst, first_copy[key].hdr.seq,
                             first_copy[key].hdr.tag));
    end
  endtask

  task automatic reset_hub(input int timeout, input int stall_limit);
    rst_n <= 1'b0;
    cfg <= '0;
    halt <= 1'b0;
    freeze <= '0;
    pio_req.valid <= 1'b0;
    pio_req.pio <= 1'b0;
    pio_req.req <= '0;
    pio_bad_parity <= 1'b0;
    pio_drop_valid_b <= 1'b0;
    txq_bad_parity <= 1'b0;
    rsp_req.valid <= 1'b0;
    rsp_req.pio <= 1'b0;
    rsp_req.req <= '0;
    sw_upd.valid <= 1'b0;
    sw_upd.node <= '0;
    sw_upd.port <= 1'b0;
    ack_req0.valid <= 1'b0;
    ack_req1.valid <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cfg.enable <= 1'b1;
    cfg.node_id <= HubNode;
    cfg.inc_base <= IncBase;
    cfg.ack_timeout <= TimerWidth'(timeout);
    cfg.same_port_retries <= 4'd2;
    cfg.other_port_retries <= 4'd2;
    cfg.link_stall_limit <= TimerWidth'(stall_limit);
    repeat (3) @(posedge clk);
  endtask

  // Tests
  task automatic test_latency(); /*verilator no_inline_task*/
    int txq_cycle;
    $display("latency: one PIO write to an idle port");
    issue(1'b1, PKT_WRITE, 8'h20, 8);
    repeat (3) @(posedge clk);
    if (last_txq_fire - last_pio_fire != 1) begin
      fail_check($sformatf("pio_req to txq: %0d cycles", last_txq_fire - last_pio_fire));
    end
    txq_cycle = last_txq_fire;
    wait (first_tvalid_after_txq[0] >= 0);
    $display("latency: txq handshake to first flit %0d cycles (budget 5)",
             first_tvalid_after_txq[0] - txq_cycle);
    if (first_tvalid_after_txq[0] - txq_cycle != 5) fail_check("transmit latency is not 5");
    drain();
    issue(1'b1, PKT_READ_REQ, 8'h20, 8);
    repeat (3) @(posedge clk);
    txq_cycle = last_txq_fire;
    wait (first_tvalid_after_txq[0] >= 0);
    $display("latency: READ_REQ %0d cycles", first_tvalid_after_txq[0] - txq_cycle);
    if (first_tvalid_after_txq[0] - txq_cycle != 5) fail_check("READ_REQ latency is not 5");
    drain();

    $display("latency: a PIO packet goes ahead of queued ACKs");
    ready_forced_low[0] = 1'b1;
    issue(1'b1, PKT_WRITE, 8'h20, 8);
    repeat (20) @(posedge clk);
    for (int i = 0; i < 4; i++) request_ack(0);
    issue(1'b1, PKT_WRITE, 8'h20, 8);
    repeat (10) @(posedge clk);
    wire_order[0].delete();
    ready_forced_low[0] = 1'b0;
    drain();
    if (wire_order[0].size() != 6 || wire_order[0][1] != PKT_WRITE) begin
      fail_check($sformatf(
                 "PIO packet not first at the boundary (%0d packets)", wire_order[0].size()));
    end
  endtask

  task automatic test_random(input int count); /*verilator no_inline_task*/
    $display("random: %0d requests, ACKs delayed up to %0d cycles", count, ack_delay_max);
    fork
      begin
        for (int i = 0; i < count; i++) begin
          int kind;
          logic [NodeWidth-1:0] node;
          node = 8'($urandom_range(16, 31));
          kind = $urandom_range(0, 9);
          if (kind < 5) issue(1'b1, PKT_WRITE, node, $urandom_range(1, 8));
          else if (kind < 7) issue(1'b1, PKT_READ_REQ, node, 8);
          else if (kind < 8) issue(1'b1, PKT_INTERRUPT, node, $urandom_range(1, 8));
          else issue(1'b0, PKT_READ_RSP, node, $urandom_range(0, 8));
          if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 6)) @(posedge clk);
        end
      end
      begin
        for (int i = 0; i < count / 8; i++) begin
          request_ack($urandom_range(0, 1));
          repeat ($urandom_range(0, 20)) @(posedge clk);
        end
      end
    join
    drain();
  endtask

  task automatic test_back_to_back(); /*verilator no_inline_task*/
    int start;
    int gaps;
    int beats;
    $display("back-to-back: no idle beat between queued packets");
    for (int n = 0; n < 4; n++) issue(1'b1, PKT_WRITE, 8'(8'h40 + 2 * n), 4);
    drain();
    gaps  = 0;
    beats = 0;
    fork
      begin
        for (int i = 0; i < 24; i++) issue(1'b1, PKT_READ_REQ, 8'(8'h40 + 2 * (i % 4)), 8);
      end
      begin
        wait (tvalid[0]);
        start = cycle;
        while (beats < 24) begin
          @(posedge clk);
          if (tvalid[0] && tready[0] && !tlast[0]) fail_check("READ_REQ with more than one beat");
          if (tvalid[0] && tready[0]) beats++;
          else gaps++;
        end
      end
    join
    $display("back-to-back: 24 packets in %0d cycles, %0d idle", cycle - start, gaps);
    if (gaps > 1) fail_check("idle beats between queued packets");
    drain();
  endtask

  task automatic test_full(); /*verilator no_inline_task*/
    int outstanding;
    $display("full table: ACKs held back");
    for (int n = 0; n < 3; n++) issue(1'b1, PKT_WRITE, 8'(8'h50 + 2 * n), 1);
    drain();
    hold_acks = 1'b1;
    fork
      for (int i = 0; i < 40; i++) issue(1'b1, PKT_WRITE, 8'(8'h50 + 2 * (i % 3)), 8);
    join_none
    repeat (400) @(posedge clk);
    outstanding = TxEntries - int'(u_tx0.u_table.free_count_q);
    $display("full table: %0d entries of port 0 in use", outstanding);
    if (outstanding != TxEntries) fail_check("PIO packets did not fill the table");
    if (packets_seen[0] < 32) fail_check("fewer than 32 packets on the wire");
    hold_acks = 1'b0;
    wait fork;
    drain();
    $display("full table: read responses keep four entries free");
    hold_acks = 1'b1;
    fork
      for (int i = 0; i < 32; i++) issue(1'b0, PKT_READ_RSP, 8'(8'h50 + 2 * (i % 3)), 4);
    join_none
    repeat (400) @(posedge clk);
    outstanding = TxEntries - int'(u_tx0.u_table.free_count_q);
    if (outstanding != TxEntries - TxPioReserved) begin
      fail_check($sformatf("%0d entries used by read responses", outstanding));
    end
    hold_acks = 1'b0;
    wait fork;
    drain();
  endtask

  task automatic test_retry(); /*verilator no_inline_task*/
    int before_fail;
    int retries_before;
    $display("retry: three copies lost, then delivered on the other port");
    issue(1'b1, PKT_WRITE, 8'h60, 4);
    drain();
    drop_packets[8'h60] = 3;
    retries_before = events(EVT_RETRY);
    retry_gaps.delete();
    issue(1'b1, PKT_WRITE, 8'h60, 8);
    drain();
    $display("retry: first retry starts %0d cycles after the last beat (ACK timeout %0d, at most %0d)",
             retry_gaps[0], cfg.ack_timeout, timeout_longest());
    if (retry_gaps[0] < int'(cfg.ack_timeout) || retry_gaps[0] > timeout_longest() + 16) begin
      fail_check("retry not one ACK timeout after the last beat");
    end
    issue(1'b1, PKT_WRITE, 8'h60, 2);
    drain();
    if (events(EVT_FAILOVER) != 1 || events(EVT_RETRY) - retries_before != 3) begin
      fail_check($sformatf(
                 "%0d failovers and %0d retries, expected 1 and 3",
                 events(
                     EVT_FAILOVER
                 ),
                 events(
                     EVT_RETRY
                 ) - retries_before
                 ));
    end
    $display("retry: lost ACKs, duplicates answered");
    drop_acks[8'h62] = 2;
    issue(1'b1, PKT_WRITE, 8'h62, 8);
    drain();
    $display("retry: every copy lost, destination down");
    issue(1'b1, PKT_WRITE, 8'h64, 3);
    drain();
    drop_packets[8'h64] = -1;
    before_fail = fail_reports;
    issue(1'b1, PKT_READ_REQ, 8'h64, 8, 1'b0);
    drain();
    if (evt_count[EVT_DEST_DOWN] < 1) fail_check("no destination down event");
    if (fail_reports != before_fail + 1) fail_check("failed read not reported");
    if (last_fail_node != 8'h64 || last_fail_seq != 16'd1 || last_fail_tag != first_copy[key_of(
            8'h64, IncBase, 16'd1
        )].hdr.tag) begin
      fail_check("failed read fields");
    end
    issue(1'b1, PKT_READ_REQ, 8'h64, 8, 1'b0);
    repeat (10) @(posedge clk);
    if (fail_reports != before_fail + 2) fail_check("read to a down node not failed at once");
    if (events(EVT_DEST_DOWN) != 2) fail_check("one destination down event for each failed read");
    drop_packets[8'h64] = 0;
    $display("retry: software reset brings the destination back");
    node_command(NodeReset, 8'h64, 1'b0);
    issue(1'b1, PKT_WRITE, 8'h64, 5);
    drain();
  endtask

  task automatic test_answers(); /*verilator no_inline_task*/
    int before_fail;
    int stale_before;
    $display("answers: RESYNC and DENIED take the destination down");
    issue(1'b1, PKT_WRITE, 8'h70, 4);
    issue(1'b1, PKT_WRITE, 8'h71, 4);
    drain();
    force_status[8'h70] = ACK_RESYNC;
    force_count[8'h70] = 1;
    force_status[8'h71] = ACK_DENIED;
    force_count[8'h71] = -1;
    before_fail = fail_reports;
    issue(1'b1, PKT_READ_REQ, 8'h70, 8, 1'b0);
    drain();
    issue(1'b1, PKT_WRITE, 8'h71, 8, 1'b0);
    drain();
    if (fail_reports != before_fail + 1) fail_check("RESYNC read not reported");
    if (evt_count[EVT_DEST_DOWN] < 2) fail_check("too few destination down events");
    issue(1'b1, PKT_WRITE, 8'h71, 8, 1'b0);
    drain();
    force_count[8'h71] = 0;

    $display("answers: a queued read fails at once when its destination goes down");
    issue(1'b1, PKT_WRITE, 8'h72, 4);
    issue(1'b1, PKT_WRITE, 8'h74, 4);
    drain();
    force_status[8'h72] = ACK_DENIED;
    force_count[8'h72]  = 1;
    drop_packets[8'h72] = -1;
    wire_order[0].delete();
    issue(1'b1, PKT_WRITE, 8'h72, 8, 1'b0);
    issue(1'b1, PKT_WRITE, 8'h74, 8);
    issue(1'b1, PKT_WRITE, 8'h74, 8);
    wait (wire_order[0].size() >= 1);
    ready_forced_low[0] = 1'b1;
    before_fail = fail_reports;
    issue(1'b1, PKT_READ_REQ, 8'h72, 8, 1'b0);
    repeat (100) @(posedge clk);
    if (fail_reports != before_fail + 1) fail_check("queued read not failed while the port waits");
    ready_forced_low[0] = 1'b0;
    drain();
    drop_packets[8'h72] = 0;

    $display("answers: a software reset fails the packets still outstanding");
    issue(1'b1, PKT_WRITE, 8'h76, 4);
    drain();
    hold_acks = 1'b1;
    before_fail = fail_reports;
    stale_before = evt_count.exists(EVT_STALE_ACK) ? evt_count[EVT_STALE_ACK] : 0;
    issue(1'b1, PKT_WRITE, 8'h76, 8);
    issue(1'b1, PKT_READ_REQ, 8'h76, 8);
    repeat (60) @(posedge clk);
    forbid_node  = 8'h76;
    forbid_inc   = IncBase;
    forbid_after = cycle + 10;
    node_command(NodeReset, 8'h76, 1'b0);
    repeat (20) @(posedge clk);
    if (fail_reports != before_fail + 1) fail_check("read to a reset destination not failed");
    hold_acks = 1'b0;
    drain();
    if (evt_count[EVT_STALE_ACK] - stale_before != 2) begin
      fail_check("ACKs of failed packets not stale");
    end
    issue(1'b1, PKT_WRITE, 8'h76, 6);
    drain();

    // One count for each failed packet: 0x70 read, two 0x71 writes, 0x72 write and read, 0x76
    // write and read
    if (events(EVT_DEST_DOWN) != 7) begin
      fail_check($sformatf("%0d destination down events, expected 7", events(EVT_DEST_DOWN)));
    end

    node_command(NodeReset, 8'h70, 1'b0);
    node_command(NodeReset, 8'h71, 1'b1);
    issue(1'b1, PKT_WRITE, 8'h70, 6);
    issue(1'b1, PKT_WRITE, 8'h71, 6);
    drain();
  endtask

  task automatic test_stale(); /*verilator no_inline_task*/
    int stale_before;
    $display("stale: ACKs that match no entry are dropped and counted");
    hold_acks = 1'b1;
    issue(1'b1, PKT_WRITE, 8'h30, 8);
    issue(1'b1, PKT_WRITE, 8'h31, 8);
    repeat (40) @(posedge clk);
    stale_before = evt_count.exists(EVT_STALE_ACK) ? evt_count[EVT_STALE_ACK] : 0;
    foreach (pending[i]) begin
      pending_ack_t bad;
      bad = pending[i];
      bad.due = 0;
      bad.ack.seq = bad.ack.seq + 1'b1;
      pending.push_front(bad);
      bad.ack.seq = bad.ack.seq - 1'b1;
      bad.ack.inc = bad.ack.inc + 1'b1;
      pending.push_front(bad);
      bad.ack.inc  = bad.ack.inc - 1'b1;
      bad.ack.node = bad.ack.node + 8'd7;
      pending.push_front(bad);
      break;
    end
    hold_acks = 1'b0;
    drain();
    if (evt_count[EVT_STALE_ACK] - stale_before != 3) begin
      fail_check($sformatf(
                 "%0d stale ACK events, expected 3", evt_count[EVT_STALE_ACK] - stale_before));
    end
  endtask

  task automatic test_double_ack(); /*verilator no_inline_task*/
    int stale_before;
    int acks_before;
    $display("double ACK: the sync packet first, answered once");
    issue(1'b1, PKT_WRITE, 8'h34, 4);
    drain();

    $display("double ACK: six writes, each answered twice back to back on its port");
    stale_before = events(EVT_STALE_ACK);
    acks_before  = acks_delivered;
    double_acks  = 1;
    for (int i = 0; i < 6; i++) issue(1'b1, PKT_WRITE, 8'h34, 8);
    drain();
    $display("double ACK: %0d ACKs taken, %0d back to back, EVT_STALE_ACK %0d",
             acks_delivered - acks_before, acks_paired, events(EVT_STALE_ACK) - stale_before);
    if (acks_delivered - acks_before != 12) fail_check("not every packet answered twice");
    if (acks_paired < 6) fail_check("duplicate ACKs not back to back");
    if (events(EVT_STALE_ACK) - stale_before != 6) begin
      fail_check($sformatf("%0d stale ACK events, expected 6", events(EVT_STALE_ACK) - stale_before));
    end

    $display("double ACK: six writes, each answered on both ports in one cycle");
    stale_before = events(EVT_STALE_ACK);
    acks_before  = acks_delivered;
    acks_paired  = 0;
    double_acks  = 2;
    for (int i = 0; i < 6; i++) issue(1'b1, PKT_WRITE, 8'h34, 8);
    drain();
    double_acks = 0;
    $display("double ACK: %0d ACKs taken, %0d pairs in one cycle, EVT_STALE_ACK %0d",
             acks_delivered - acks_before, acks_paired, events(EVT_STALE_ACK) - stale_before);
    if (acks_delivered - acks_before != 12) fail_check("not every packet answered twice");
    if (acks_paired < 6) fail_check("duplicate ACKs not in one cycle");
    if (events(EVT_STALE_ACK) - stale_before != 6) begin
      fail_check($sformatf("%0d stale ACK events, expected 6", events(EVT_STALE_ACK) - stale_before));
    end
  endtask

  task automatic test_freeze(); /*verilator no_inline_task*/
    $display("freeze: tvalid drops in mid-packet");
    ready_percent[0] = 100;
    issue(1'b1, PKT_WRITE, 8'h22, 8);
    wait (tvalid[0]);
    @(negedge clk);
    if (!tvalid[0]) fail_check("packet ended before the freeze");
    freeze[0] <= 1'b1;
    @(posedge clk);
    if (tvalid[0]) fail_check("tvalid high under freeze");
    repeat (20) begin
      @(posedge clk);
      if (tvalid[0]) fail_check("tvalid high under freeze");
    end
  endtask

  // A beat held by tready low changes one data bit for a cycle, which the output checker's stream
  // check must catch
  // Keep the forced beat outside the task, because Verilator cannot force from a task's variable
  logic [FabDataWidth-1:0] held_beat;

  task automatic inject_stream_change(); /*verilator no_inline_task*/
    $display("fault_stream: a held beat changes its data");
    ready_forced_low[0] = 1'b1;
    issue(1'b1, PKT_WRITE, 8'h24, 8);
    wait (tvalid[0]);
    repeat (4) @(negedge clk);
    if (!tvalid[0] || tready[0]) fail_check("no beat held on port 0");
    held_beat = tdata[0];
    force u_tx0.tx_tdata = held_beat ^ FabDataWidth'(1);
    @(negedge clk);
    release u_tx0.tx_tdata;
    @(negedge clk);
    ready_forced_low[0] = 1'b0;
    drain();
  endtask

  // While both new packet registers hold packets to one node, the older one is shown as not ready
  // and the younger one may pass, with only the queue checker's pass check on. The checker must
  // fire. The sequence order check is off, because the younger packet leaves first.
  // Offer a request with a bad parity, then with its second valid low, and
  // check that the destination table holds it with a non-code word on the
  // check's pair in every cycle, and takes it once the code is good
  task automatic inject_request_code(); /*verilator no_inline_task*/
    op_t op;
    $display("fault_request_code: a request with a bad code is held and flagged");
    for (int kind = 0; kind < 2; kind++) begin
      op.ptype = PKT_WRITE;
      op.addr  = $urandom();
      op.len   = 10'd8;
      op.data  = {$urandom(), $urandom()};

      // Present the request with a bad code
      @(negedge clk);
      pio_bad_parity <= (kind == 0);
      pio_drop_valid_b <= (kind == 1);
      pio_req.valid <= 1'b1;
      pio_req.pio <= 1'b1;
      pio_req.req <= '{
          ptype: op.ptype,
          dst: 8'(8'h30 + kind),
          addr: op.addr,
          len: op.len,
          data: op.data,
          has_slot: 1'b0,
          slot: '0
      };

      // Check that it is held and flagged in every cycle
      repeat (8) begin
        @(negedge clk);
        if (pio_req.ready) fail_check($sformatf("request with bad code %0d taken", kind));
        if (pio_rail != 2'b00 && pio_rail != 2'b11) begin
          fail_check($sformatf("bad code %0d not flagged on the check's pair", kind));
        end
      end

      // Mend the code and check that the request is taken unchanged
      pio_bad_parity <= 1'b0;
      pio_drop_valid_b <= 1'b0;
      @(posedge clk);
      while (!pio_req.ready) @(posedge clk);
      pio_req.valid <= 1'b0;
      accepted_reqs++;
      issued[int'(8'h30+kind)].push_back(op);
    end
    drain();
  endtask

  // Invert the parity of a packet on its way from the destination table to
  // its transmitter, and check that the transmitter refuses it with a
  // non-code word on its check's pair in every cycle, then takes it unchanged
  // once the parity is mended
  task automatic inject_txq_code(); /*verilator no_inline_task*/
    int port;
    $display("fault_txq_code: a packet with a bad parity is refused by its transmitter");
    fork
      issue(1'b1, PKT_WRITE, 8'h44, 8);
      begin
        @(negedge clk);
        while (!txq0.valid && !txq1.valid) @(negedge clk);
        port = txq0.valid ? 0 : 1;
        txq_bad_parity <= 1'b1;
        // Force constants, because the Verilator build failed on a task variable
        // named like the forced member
        if (port == 0) begin
          if (txq0.parity) force txq0.parity = 1'b0;
          else force txq0.parity = 1'b1;
        end else begin
          if (txq1.parity) force txq1.parity = 1'b0;
          else force txq1.parity = 1'b1;
        end
        repeat (8) begin
          @(negedge clk);
          if (port == 0 ? txq0.ready : txq1.ready) begin
            fail_check($sformatf("transmitter %0d took a packet with a bad parity", port));
          end
          if (txq_rails[port] != 2'b00 && txq_rails[port] != 2'b11) begin
            fail_check($sformatf("bad parity not flagged on transmitter %0d's pair", port));
          end
        end
        release txq0.parity;
        release txq1.parity;
        txq_bad_parity <= 1'b0;
      end
    join
    drain();
  endtask

  task automatic inject_pass_same(); /*verilator no_inline_task*/
    $display("fault_pass_same: a younger packet passes an older one to its own node");
    $assertoff(0);
    $asserton(0, u_tx0.u_table.u_sched.u_queue.u_checker.a_np_pass_other);
    sync_nodes(8'h50, 1);
    strict_order = 1'b0;
    ready_forced_low[0] = 1'b1;
    force u_tx0.u_table.u_sched.u_queue.np_pass = u_tx0.u_table.u_sched.u_queue.np_valid_q == '1;
    force u_tx0.u_table.u_sched.u_queue.np_head_ok =
        u_tx0.u_table.u_sched.u_queue.np_ready[u_tx0.u_table.u_sched.u_queue.np_head] &&
        u_tx0.u_table.u_sched.u_queue.np_valid_q != '1;
    fork
      for (int i = 0; i < 3; i++) issue(1'b1, PKT_WRITE, 8'h50, 4, 1'b0);
      begin
        bit both = 1'b0;
        repeat (40) begin
          @(posedge clk);
          if (u_tx0.u_table.u_sched.u_queue.np_valid_q == '1) both = 1'b1;
        end
        if (!both) fail_check("the new packet registers were never both loaded");
      end
    join
    ready_forced_low[0] = 1'b0;
    repeat (100) @(posedge clk);
    release u_tx0.u_table.u_sched.u_queue.np_pass;
    release u_tx0.u_table.u_sched.u_queue.np_head_ok;
  endtask

  task automatic test_stall(); /*verilator no_inline_task*/
    int stall_start;
    $display("stall: port 0 holds tready low, its packets leave on port 1");
    issue(1'b1, PKT_WRITE, 8'h80, 4);
    issue(1'b1, PKT_WRITE, 8'h82, 4);
    drain();
    ready_forced_low[0] = 1'b1;
    fork
      for (int i = 0; i < 12; i++) issue(1'b1, PKT_WRITE, 8'(8'h80 + 2 * (i % 2)), 8);
    join_none
    wait (tvalid[0]);
    stall_start = cycle;
    repeat (3000) @(posedge clk);
    wait fork;
    if (evt_count[EVT_LINK_STALL] != 1) fail_check("no link stall event");
    $display("stall: event %0d cycles after the stall began (limit %0d)",
             link_stall_cycle - stall_start, cfg.link_stall_limit);
    if (link_stall_cycle - stall_start < int'(cfg.link_stall_limit) ||
        link_stall_cycle - stall_start > int'(cfg.link_stall_limit) + 4) begin
      fail_check("link stall not detected at its limit");
    end
    $display("stall: port 0 resumes");
    ready_forced_low[0] = 1'b0;
    drain();
  endtask

  task automatic test_stall_queue(); /*verilator no_inline_task*/
    int before0;
    int before1;
    int retries;
    int waited;
    int stalled;
    $display("stall_queue: packets queued behind a stalled ACK on port 0 move to port 1 in order");
    issue(1'b1, PKT_WRITE, 8'h20, 4);
    issue(1'b1, PKT_WRITE, 8'h22, 4);
    drain();
    before0 = packets_seen[0];
    before1 = packets_seen[1];
    retries = events(EVT_RETRY);

    // Stall port 0 on an ACK, then queue packets behind it
    ready_forced_low[0] = 1'b1;
    request_ack(0);
    wait (tvalid[0]);
    fork
      for (int i = 0; i < 6; i++) issue(1'b1, PKT_WRITE, 8'(8'h20 + 2 * (i / 4)), 2 * (i % 4) + 1);
    join_none
    waited  = 0;
    stalled = 0;
    while (stalled == 0 && waited < 1000) begin
      @(posedge clk);
      waited++;
      stalled = events(EVT_LINK_STALL);
    end
    if (events(EVT_LINK_STALL) != 1) fail_check("no link stall event");
    $display("stall_queue: port 0 down after %0d cycles, %0d packets already on port 1", waited,
             packets_seen[1] - before1);

    // Newer packets to the same destinations must not overtake the queued ones
    wait fork;
    for (int i = 0; i < 6; i++) issue(1'b1, PKT_WRITE, 8'(8'h20 + 2 * (i % 2)), 8 - i);
    waited = 0;
    while (packets_seen[1] - before1 < 12 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    $display("stall_queue: %0d new packets on port 1 while port 0 is stalled",
             packets_seen[1] - before1);
    if (packets_seen[1] - before1 != 12) fail_check("queued packets not sent on port 1");
    if (events(EVT_RETRY) != retries) fail_check("packets queued at the stall were retried");

    // The stalled ACK goes out when the link resumes, later copies are duplicates
    $display("stall_queue: port 0 resumes");
    ready_forced_low[0] = 1'b0;
    drain();
    if (packets_seen[0] != before0) fail_check("a new packet was first sent on the stalled port");
  endtask

  task automatic test_control(); /*verilator no_inline_task*/
    int before0;
    int before1;
    int accepted;
    $display("control: software rebinds a destination to the other port");
    issue(1'b1, PKT_WRITE, 8'h90, 4);
    drain();
    node_command(NodeRebind, 8'h90, 1'b1);
    before0 = packets_seen[0];
    before1 = packets_seen[1];
    for (int i = 0; i < 3; i++) issue(1'b1, PKT_WRITE, 8'h90, 8);
    drain();
    if (packets_seen[1] - before1 != 3 || packets_seen[0] != before0) begin
      fail_check("rebound destination not sent on port 1");
    end
    $display("control: a packet sent before a software rebind is retried on the new port");
    issue(1'b1, PKT_WRITE, 8'h94, 4);
    drain();
    drop_packets[8'h94] = 1;
    before0 = copies_seen[0];
    before1 = copies_seen[1];
    issue(1'b1, PKT_WRITE, 8'h94, 8);
    repeat (40) @(posedge clk);
    node_command(NodeRebind, 8'h94, 1'b1);
    drain();
    if (copies_seen[0] - before0 != 1 || copies_seen[1] - before1 != 1) begin
      fail_check("retry after a software rebind not on the new port");
    end
    if (events(EVT_FAILOVER) != 0) fail_check("software rebind counted as a failover");

    $display("control: halt holds back new requests");
    halt <= 1'b1;
    accepted = accepted_reqs;
    fork
      issue(1'b1, PKT_WRITE, 8'h92, 8);
    join_none
    repeat (50) @(posedge clk);
    if (accepted_reqs != accepted) fail_check("request accepted under halt");
    halt <= 1'b0;
    wait fork;
    drain();
  endtask

  // State parity errors on a destination that is down, forced in cycles that fail a packet.
  // The forced value is kept outside the task, because Verilator cannot force from a task's local.
  node_state_t node_fault_state;

  task automatic test_node_parity(); /*verilator no_inline_task*/
    int down_before;
    int flips = 0;
    int fatal_events = 0;
    int waited = 0;
    logic [23:0] fatal_info = '0;
    $display("node_parity: two parity errors on failed packets to a down destination");
    issue(1'b1, PKT_WRITE, 8'h35, 4);
    drain();
    node_command(NodeDown, 8'h35, 1'b0);
    repeat (10) @(posedge clk);
    down_before = events(EVT_DEST_DOWN);
    expect_fatal = 1'b1;
    fork
      for (int i = 0; i < 8; i++) issue(1'b1, PKT_WRITE, 8'h35, 4, 1'b0);
      begin
        // Flip the parity of the entry as the second and the sixth packet fail
        int fails = 0;
        while (flips < 2 && waited < 2000) begin
          @(negedge clk);
          waited++;
          if (u_node.b_fail && !u_node.bypass_hit_q && !u_node.old_hit_q && u_node.init_q[8'h35]) begin
            fails++;
            if (fails == 2 || fails == 6) begin
              node_fault_state = u_node.raw_state;
              node_fault_state.parity = !node_fault_state.parity;
              force u_node.raw_state = node_fault_state;
              flips++;
              @(negedge clk);
              release u_node.raw_state;
            end
          end
        end
      end
      begin
        // Record the fatal events
        repeat (400) begin
          @(posedge clk);
          if (node_evt.evt.valid && node_evt.evt.code == EVT_PARITY_FATAL) begin
            fatal_events++;
            fatal_info = node_evt.evt.info;
          end
        end
      end
    join
    expect_fatal = 1'b0;
    $display("node_parity: %0d flips, %0d fatal events, information word %06h, %0d destination down events",
             flips, fatal_events, fatal_info, events(EVT_DEST_DOWN) - down_before);
    if (flips != 2) fail_check("the parity was not flipped twice");
    if (fatal_seen[2] == 0) fail_check("no fatal flag from the destination table");
    if (fatal_events != 1) fail_check($sformatf("%0d fatal events, expected 1", fatal_events));
    if (fatal_info != 24'h010035) fail_check($sformatf("fatal information word %06h, expected 010035", fatal_info));
    if (events(EVT_DEST_DOWN) - down_before != 8)
      fail_check($sformatf("%0d destination down events, expected 8", events(EVT_DEST_DOWN) - down_before));
    drain();
  endtask

  task automatic test_reset(); /*verilator no_inline_task*/
    bit in_reset_ready;
    $display("reset: hub reset in mid-traffic");
    for (int n = 16; n < 24; n++) issue(1'b1, PKT_WRITE, 8'(n), 2);
    drain();
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          issue(1'b1, PKT_WRITE, 8'($urandom_range(16, 23)), $urandom_range(1, 8));
        end
      end
    join_none
    repeat (120) @(posedge clk);
    disable fork;

    // Present a transfer on every input while reset is low
    @(negedge clk);
    rst_n <= 1'b0;
    cfg.inc_base <= IncBase + 8'h10;
    pio_req.valid <= 1'b1;
    pio_req.req.dst <= 8'h10;
    rsp_req.valid <= 1'b1;
    sw_upd.valid <= 1'b1;
    ack_req0.valid <= 1'b1;
    ack_req1.valid <= 1'b1;
    in_reset_ready = 1'b0;
    repeat (6) begin
      @(posedge clk);
      if (pio_req.ready || rsp_req.ready || sw_upd.ready || ack_req0.ready || ack_req1.ready ||
          u_tx0.txq.ready || u_tx1.txq.ready)
        in_reset_ready = 1'b1;
    end
    if (in_reset_ready) fail_check("a port accepted a transfer in reset");

    // Forget what was in flight
    issued.delete();
    delivered.delete();
    pending.delete();
    dones.delete();
    pio_taken = 0;
    rx_bytes[0].delete();
    rx_bytes[1].delete();
    rx_beats = '{0, 0};
    ack_expect[0].delete();
    ack_expect[1].delete();
    @(negedge clk);
    pio_req.valid <= 1'b0;
    rsp_req.valid <= 1'b0;
    sw_upd.valid <= 1'b0;
    ack_req0.valid <= 1'b0;
    ack_req1.valid <= 1'b0;
    rst_n <= 1'b1;

    // Request in the first cycle after reset
    $display("reset: request in the first cycle after reset");
    issue_now(8'h12);
    for (int i = 0; i < 60; i++) issue(1'b1, PKT_WRITE, 8'($urandom_range(16, 23)), 8);
    drain();
  endtask

  // Drop the reset while port 0 holds a beat against tready low. The link samples tvalid at the
  // first edge with rst_n low, where the output register still holds the beat.
  task automatic test_reset_tvalid(); /*verilator no_inline_task*/
    int guard;
    $display("reset_tvalid: hub reset while port 0 holds a beat");
    ready_forced_low[0] = 1'b1;
    issue(1'b1, PKT_WRITE, 8'h20, 8);
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!tvalid[0] && guard < 100);
    if (!tvalid[0]) begin
      fail_check("no beat held on port 0");
      return;
    end
    if (tready[0]) fail_check("tready high with the link forced low");

    // Drop the reset just after the edge, as a synchronous reset does
    rst_n <= 1'b0;
    cfg.inc_base <= IncBase + 8'h10;
    @(posedge clk);
    if (!u_tx0.u_out.main_valid_q) fail_check("output register did not hold its beat");
    if (tvalid[0] || tvalid[1]) fail_check("tvalid high in the first reset cycle");
    else $display("reset_tvalid: tvalid low in the first reset cycle");
    repeat (3) @(posedge clk);

    // Forget what was in flight
    issued.delete();
    delivered.delete();
    pending.delete();
    dones.delete();
    pio_taken = 0;
    rx_bytes[0].delete();
    rx_bytes[1].delete();
    rx_beats = '{0, 0};
    ack_expect[0].delete();
    ack_expect[1].delete();
    ready_forced_low[0] = 1'b0;
    @(negedge clk);
    rst_n <= 1'b1;

    // Send again after the reset
    $display("reset_tvalid: traffic after the reset");
    for (int i = 0; i < 10; i++) issue(1'b1, PKT_WRITE, 8'($urandom_range(16, 23)), 8);
    drain();
  endtask

  // Present a request in the cycle that follows this one, without waiting for a clock edge
  task automatic issue_now(input logic [NodeWidth-1:0] node);
    op_t op;
    op.ptype = PKT_WRITE;
    op.addr  = $urandom();
    op.len   = 10'd8;
    op.data  = {$urandom(), $urandom()};
    pio_req.valid <= 1'b1;
    pio_req.pio <= 1'b1;
    pio_req.req <= '{
        ptype: op.ptype,
        dst: node,
        addr: op.addr,
        len: op.len,
        data: op.data,
        has_slot: 1'b0,
        slot: '0
    };
    @(posedge clk);
    if (!pio_req.ready) fail_check("request in the first cycle after reset not accepted");
    while (!pio_req.ready) @(posedge clk);
    pio_req.valid <= 1'b0;
    pio_taken++;
    accepted_reqs++;
    issued[int'(node)].push_back(op);
  endtask

  task automatic test_ack_timer(); /*verilator no_inline_task*/
    int stall_cycles;
    $display("ack_timer: the ACK timeout counts from the last beat under backpressure");
    issue(1'b1, PKT_WRITE, 8'h24, 4);
    drain();
    drop_packets[8'h24] = 1;
    retry_gaps.delete();
    ready_forced_low[0] = 1'b1;
    issue(1'b1, PKT_WRITE, 8'h24, 8);
    stall_cycles = int'(cfg.ack_timeout) * 3 / 4;
    repeat (stall_cycles) @(posedge clk);
    ready_forced_low[0] = 1'b0;
    drain();
    if (retry_gaps.size() != 1) begin
      fail_check($sformatf("%0d retries of the lost packet, expected 1", retry_gaps.size()));
    end else begin
      $display("ack_timer: link held %0d cycles, retry starts %0d cycles after the last beat",
               stall_cycles, retry_gaps[0]);
      if (retry_gaps[0] < int'(cfg.ack_timeout) || retry_gaps[0] > timeout_longest() + 16) begin
        fail_check("retry not one ACK timeout after the last beat");
      end
    end
  endtask

  // Wait until both tables and the destination table's queues are empty
  task automatic wait_tables_free(input int limit, output int waited);
    waited = 0;
    while (waited < limit && !(u_tx0.u_table.free_count_q == TxEntries &&
                               u_tx1.u_table.free_count_q == TxEntries &&
                               u_node.hold_count_q == '0 && u_node.txq_reg_valid_q == '0 &&
                               !u_node.b_valid_q)) begin
      @(posedge clk);
      waited++;
    end
    // Let the last reports leave the report queues
    repeat (20) @(posedge clk);
  endtask

  task automatic test_dead_links(); /*verilator no_inline_task*/
    int bound;
    int waited;
    int before_fail;
    int before_down;
    int count;
    $display("dead_links: both ports stall, every packet ends failed in bounded time");
    for (int n = 0; n < 4; n++) issue(1'b1, PKT_WRITE, 8'(8'hA0 + n), 4);
    drain();
    before_fail = fail_reports;
    before_down = events(EVT_DEST_DOWN);
    ready_forced_low = 2'b11;
    count = 0;
    for (int i = 0; i < 64; i++) begin
      issue(1'b1, PKT_WRITE, 8'(8'hA0 + i % 4), 8, 1'b0);
      count++;
    end
    issue(1'b1, PKT_READ_REQ, 8'hA1, 8, 1'b0);
    count++;

    // Stall limit, then per send one ACK timeout and a full retry queue at three cycles an entry,
    // then one cycle an entry to fail the rest
    bound = int'(cfg.link_stall_limit) + (1 + int'(cfg.same_port_retries) +
        int'(cfg.other_port_retries)) * (timeout_longest() + 3 * TxEntries + 8) + TxEntries + 40;
    wait_tables_free(bound, waited);
    $display("dead_links: %0d packets failed after %0d cycles (bound %0d)", events(EVT_DEST_DOWN
             ) - before_down, waited, bound);
    if (waited >= bound) fail_check("packets still outstanding at the bound");
    if (!port_ctl0.down || !port_ctl1.down) fail_check("ports not marked down");
    if (events(EVT_DEST_DOWN) - before_down != count) begin
      fail_check(
          $sformatf(
          "%0d destination down events, expected %0d", events(EVT_DEST_DOWN) - before_down, count));
    end
    if (fail_reports != before_fail + 1) fail_check("read to a dead link not failed");
  endtask

  task automatic test_handoff_fail(); /*verilator no_inline_task*/
    longint held[$];
    int waited;
    int reset_cycle;
    int before_down;
    $display("handoff_fail: packets held for the other port fail when their destination resets");
    issue(1'b1, PKT_WRITE, 8'h66, 4);
    drain();
    drop_packets[8'h66] = -1;
    for (int i = 0; i < 5; i++) issue(1'b1, PKT_WRITE, 8'h66, 8, 1'b0);
    ready_forced_low[1] = 1'b1;
    waited = 0;
    while (!(u_tx0.u_table.u_sched.ho_valid_q && u_tx1.u_table.u_peer.fr_valid_q) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!(u_tx0.u_table.u_sched.ho_valid_q && u_tx1.u_table.u_peer.fr_valid_q)) begin
      fail_check("no packet held in the handoff register");
      return;
    end
    held.push_back(key_of(8'h66, IncBase, u_tx0.u_table.u_sched.ho_pkt_q.hdr.seq));
    held.push_back(key_of(8'h66, IncBase, u_tx1.u_table.u_peer.fr_pkt_q.hdr.seq));
    $display("handoff_fail: seq %0d in the handoff register, seq %0d at port 1",
             u_tx0.u_table.u_sched.ho_pkt_q.hdr.seq, u_tx1.u_table.u_peer.fr_pkt_q.hdr.seq);
    before_down = events(EVT_DEST_DOWN);
    node_command(NodeReset, 8'h66, 1'b0);
    reset_cycle = cycle;
    repeat (50) @(posedge clk);
    ready_forced_low[1] = 1'b0;
    drain();
    foreach (held[k]) begin
      if (copy_cycle.exists(held[k]) && copy_cycle[held[k]] > reset_cycle) begin
        fail_check($sformatf("held packet seq %0d sent after the reset", held[k] & 16'hffff));
      end
    end
    if (events(EVT_DEST_DOWN) - before_down != 5) begin
      fail_check($sformatf(
                 "%0d destination down events, expected 5", events(EVT_DEST_DOWN) - before_down));
    end
    drop_packets[8'h66] = 0;
    issue(1'b1, PKT_WRITE, 8'h66, 6);
    drain();
  endtask

  task automatic pulse_up_req();
    @(negedge clk);
    port_ctl0.up_req <= 1'b1;
    @(negedge clk);
    port_ctl0.up_req <= 1'b0;
  endtask

  // Wait for port 0 to go down, then for its event to be counted
  task automatic wait_port_down(output int waited);
    waited = 0;
    while (!port_ctl0.down && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic test_port_return(); /*verilator no_inline_task*/
    int before0;
    int waited;
    $display("port_return: software returns a stalled port to service");
    issue(1'b1, PKT_WRITE, 8'h28, 4);
    drain();
    ready_forced_low[0] = 1'b1;
    issue(1'b1, PKT_WRITE, 8'h28, 8);
    wait_port_down(waited);
    if (!port_ctl0.down || events(EVT_LINK_STALL) != 1) fail_check("port 0 not down after a stall");
    ready_forced_low[0] = 1'b0;
    drain();
    if (!port_ctl0.down) fail_check("port 0 left the down state without a request");

    $display("port_return: up request, destination rebound to port 0 by software");
    pulse_up_req();
    @(posedge clk);
    if (port_ctl0.down) fail_check("port 0 still down after the up request");
    node_command(NodeRebind, 8'h28, 1'b0);
    before0 = packets_seen[0];
    for (int i = 0; i < 4; i++) issue(1'b1, PKT_WRITE, 8'h28, 8);
    drain();
    if (packets_seen[0] - before0 != 4) fail_check("returned port not used");

    $display("port_return: a second stall marks the port down again");
    ready_forced_low[0] = 1'b1;
    issue(1'b1, PKT_WRITE, 8'h28, 8);
    wait (tvalid[0]);
    wait_port_down(waited);
    $display("port_return: down again %0d cycles after the stall began", waited);
    if (waited < int'(cfg.link_stall_limit) || events(EVT_LINK_STALL) != 2) begin
      fail_check("second stall not detected at its limit");
    end

    $display("port_return: up request while the link is still stalled");
    pulse_up_req();
    @(posedge clk);
    if (port_ctl0.down) fail_check("port 0 still down after the up request");
    wait_port_down(waited);
    $display("port_return: down again %0d cycles after the request", waited);
    if (waited < int'(cfg.link_stall_limit) - 2 || events(EVT_LINK_STALL) != 3) begin
      fail_check("stalled link not marked down again at its limit");
    end
    ready_forced_low[0] = 1'b0;
    drain();
  endtask

  task automatic test_stall_order(); /*verilator no_inline_task*/
    int prior;
    $display("stall_order: a destination rebound during a link stall keeps its packets in order");
    issue(1'b1, PKT_WRITE, 8'h2e, 4);
    drain();
    drop_packets[8'h2e] = 1;
    prior = copies_seen[0];
    issue(1'b1, PKT_WRITE, 8'h2e, 8);
    wait (copies_seen[0] != prior);
    ready_forced_low[0] = 1'b1;
    for (int i = 0; i < 120; i++) begin
      issue(1'b1, PKT_WRITE, 8'h2e, 1 + i % 8);
      repeat (2) @(posedge clk);
    end
    $display("stall_order: %0d failovers, %0d retries while port 0 was down", events(EVT_FAILOVER),
             events(EVT_RETRY));
    ready_forced_low[0] = 1'b0;
    drain();
  endtask

  // A write to 2a waits in port 0's queue register of the destination table behind writes to 2e
  // on a stalled link, and 2a is rebound to port 1. The next write to 2a must not overtake it.
  task automatic test_rebind_register(); /*verilator no_inline_task*/
    int waited;
    $display("rebind_register: a write in the other port's register keeps its place");
    issue(1'b1, PKT_WRITE, 8'h2a, 4);
    issue(1'b1, PKT_WRITE, 8'h2e, 4);
    drain();
    strict_order = 1'b1;
    ready_forced_low[0] = 1'b1;
    waited = 0;
    while (txq0.ready && waited < 8) begin
      issue(1'b1, PKT_WRITE, 8'h2e, 8);
      repeat (4) @(posedge clk);
      waited++;
    end
    if (txq0.ready) fail_check("port 0 still takes packets behind the stall");
    issue(1'b1, PKT_WRITE, 8'h2a, 8);
    repeat (2) @(posedge clk);
    if (!u_node.txq_reg_valid_q[0] || u_node.txq_reg_q[0].req.dst != 8'h2a)
      fail_check("write to 2a not waiting in port 0's register");
    node_command(NodeRebind, 8'h2a, 1'b1);
    issue(1'b1, PKT_WRITE, 8'h2a, 8);
    $display("rebind_register: 2a rebound with a write in port 0's register");
    repeat (200) @(posedge clk);
    ready_forced_low[0] = 1'b0;
    drain();
  endtask

  // Writes to 2a park in port 0's table behind a packet that waits to be sent again, and the
  // table fills, so the last write waits at port 0's input. The failover of 2a turns it into a
  // relay to port 1, which must not start before the parked writes.
  task automatic test_relay_order(); /*verilator no_inline_task*/
    int start;
    int failovers;
    int waited;
    $display("relay_order: a write relayed after a failover keeps its place behind parked writes");
    cfg.same_port_retries <= 4'd1;
    issue(1'b1, PKT_WRITE, 8'h2a, 4);
    drain();
    strict_order = 1'b1;
    drop_packets[8'h2a] = -1;
    failovers = events(EVT_FAILOVER);

    // Lose two writes half a timeout apart, so the younger waits for the older one's next round,
    // which is the failover
    start = cycle;
    issue(1'b1, PKT_WRITE, 8'h2a, 8);
    repeat (int'(cfg.ack_timeout) / 2) @(posedge clk);
    issue(1'b1, PKT_WRITE, 8'h2a, 8);
    while (cycle - start < int'(cfg.ack_timeout) * 8 / 5) @(posedge clk);

    // Fill the table with parked writes and leave one more at the port's input
    fork
      for (int i = 0; i < TxEntries; i++) issue(1'b1, PKT_WRITE, 8'h2a, 1 + i % 8);
    join_none
    waited = 0;
    while (!(u_node.txq_reg_valid_q[0] && !txq0.ready) && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (!u_node.txq_reg_valid_q[0]) fail_check("no write waiting at port 0's input");
    $display("relay_order: %0d writes issued, the last waits at port 0's input", accepted_reqs);

    // Let copies through once 2a fails over to port 1
    waited = 0;
    while (events(EVT_FAILOVER) == failovers && waited < 8 * int'(cfg.ack_timeout)) begin
      @(posedge clk);
      waited++;
    end
    drop_packets[8'h2a] = 0;
    if (events(EVT_FAILOVER) == failovers) fail_check("2a did not fail over");
    else $display("relay_order: 2a failed over at cycle %0d", cycle);
    drain();
  endtask

  // Writes to 2a park in port 0's table behind a packet that waits for the round that fails 2a
  // over, and one more waits at port 0's input while port 0's link is held. The failover makes
  // that one a relay. A write to 2c queued behind it must be taken while port 0 still holds the
  // older writes to 2a, because the relay waits for them in its entry and not at the input.
  task automatic test_relay_other(); /*verilator no_inline_task*/
    int start;
    int failovers;
    int waited;
    int moved_at;
    int held;
    $display("relay_other: a write to another node does not wait behind a relay at the input");
    cfg.same_port_retries <= 4'd1;
    issue(1'b1, PKT_WRITE, 8'h2a, 4);
    issue(1'b1, PKT_WRITE, 8'h2c, 4);
    drain();
    strict_order = 1'b1;
    drop_packets[8'h2a] = -1;
    failovers = events(EVT_FAILOVER);

    // Lose two writes half a timeout apart, so the younger waits for the failover round
    start = cycle;
    issue(1'b1, PKT_WRITE, 8'h2a, 8);
    repeat (int'(cfg.ack_timeout) / 2) @(posedge clk);
    issue(1'b1, PKT_WRITE, 8'h2a, 8);
    while (cycle - start < int'(cfg.ack_timeout) * 8 / 5) @(posedge clk);

    // Park writes to 2a behind them
    for (int i = 0; i < 8; i++) issue(1'b1, PKT_WRITE, 8'h2a, 1 + i);
    repeat (20) @(posedge clk);

    // Hold port 0's link until its input stops, then queue a write to 2a and one to 2c
    ready_forced_low[0] = 1'b1;
    waited = 0;
    while (txq0.ready && waited < 8) begin
      issue(1'b1, PKT_WRITE, 8'h2c, 8);
      repeat (4) @(posedge clk);
      waited++;
    end
    if (txq0.ready) fail_check("port 0 still takes packets behind its held link");
    fork
      begin
        issue(1'b1, PKT_WRITE, 8'h2a, 8);
        issue(1'b1, PKT_WRITE, 8'h2c, 8);
      end
    join_none
    repeat (20) @(posedge clk);
    if (!u_node.txq_reg_valid_q[0] || u_node.txq_reg_q[0].req.dst != 8'h2a)
      fail_check("write to 2a not waiting in port 0's register");

    // Release the link at the failover and let copies to 2a through
    waited = 0;
    while (events(EVT_FAILOVER) == failovers && waited < 8 * int'(cfg.ack_timeout)) begin
      @(posedge clk);
      waited++;
    end
    if (events(EVT_FAILOVER) == failovers) fail_check("2a did not fail over");
    moved_at = cycle;
    ready_forced_low[0] = 1'b0;
    drop_packets[8'h2a] = 0;
    $display("relay_other: 2a failed over at cycle %0d", moved_at);

    // Measure the wait of the write to 2c, and count the writes to 2a still held at port 0
    waited = 0;
    while (!(txq0.valid && txq0.ready && txq0.req.dst == 8'h2c) && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 4000) fail_check("write to 2c never taken by port 0");
    held = 0;
    for (int i = 0; i < TxEntries; i++) begin
      if ((u_tx0.u_table.ent_state_q[i] == EntQueued || u_tx0.u_table.ent_state_q[i] == EntRetry) &&
          !u_tx0.u_table.ent_fail_q[i] && u_tx0.u_table.ent_dst_q[i] == 8'h2a)
        held++;
    end
    $display("relay_other: write to 2c taken %0d cycles after the failover, %0d writes to 2a held",
             cycle - moved_at, held);
    if (held < 2) fail_check("write to 2c waited until port 0 had handed over the older writes");
    drain();
  endtask

  // A write to 2a waits in the destination table behind the old port's packets after a rebind,
  // and software resets 2a. The waiting write must fail, not leave in the new incarnation.
  task automatic test_hold_reset(); /*verilator no_inline_task*/
    int down;
    int reset_at;
    $display("hold_reset: a write waiting in the destination table fails at a reset");
    issue(1'b1, PKT_WRITE, 8'h2a, 4);
    drain();
    hold_acks = 1'b1;
    issue(1'b1, PKT_WRITE, 8'h2a, 8);
    repeat (40) @(posedge clk);
    node_command(NodeRebind, 8'h2a, 1'b1);
    issue(1'b1, PKT_WRITE, 8'h2a, 8, 1'b0);
    repeat (20) @(posedge clk);
    if (u_node.hold_count_q == '0) fail_check("write to 2a not waiting after the rebind");
    down = events(EVT_DEST_DOWN);
    node_command(NodeReset, 8'h2a, 1'b1);
    reset_at = cycle;
    repeat (200) @(posedge clk);
    if (new_seen_cycle.exists(8'h2a) && new_seen_cycle[8'h2a] > reset_at)
      fail_check("write waiting at the reset left in the new incarnation");
    $display("hold_reset: %0d packets failed at the reset", events(EVT_DEST_DOWN) - down);
    if (events(EVT_DEST_DOWN) - down < 2) fail_check("waiting write not failed at the reset");
    hold_acks = 1'b0;
    issue(1'b1, PKT_WRITE, 8'h2a, 4);
    drain();
  endtask

  // Tell whether a report names the seq and tag of the read sent to a node
  function automatic bit read_named_by(input done_t done, input logic [NodeWidth-1:0] node);
    foreach (first_copy[key]) begin
      if (first_copy[key].hdr.dst == node && first_copy[key].hdr.ptype == PKT_READ_REQ &&
          first_copy[key].hdr.seq == done.seq && first_copy[key].hdr.tag == done.tag)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A PIO read to a healthy node leaves while a write to another node waits for its sync ACK
  task automatic test_read_past_held(); /*verilator no_inline_task*/
    localparam logic [NodeWidth-1:0] HeldNode = 8'h2d;
    localparam logic [NodeWidth-1:0] ReadNode = 8'h2c;
    int reads_reported;
    int issued_at;

    $display("read_past_held: a write to %0h waits in the table for its sync ACK", HeldNode);
    drop_acks[HeldNode] = -1;
    issue(1'b1, PKT_WRITE, HeldNode, 8);
    issue(1'b1, PKT_WRITE, HeldNode, 4);
    repeat (20) @(posedge clk);
    if (u_node.hold_count_q == '0) fail_check("second write to the unsynchronized node not held");

    // Send the read to another node and wait for it on the link
    $display("read_past_held: a read to %0h on the other port passes it", ReadNode);
    issue(1'b1, PKT_READ_REQ, ReadNode, 8);
    issued_at = cycle;
    while (!new_seen_cycle.exists(int'(ReadNode)) && cycle - issued_at < 200) @(posedge clk);
    if (!new_seen_cycle.exists(int'(ReadNode))) begin
      fail_check("read to the healthy node waited behind the held write");
    end else begin
      $display("read_past_held: read on port %0d %0d cycles after its request",
               new_seen_port[int'(ReadNode)], new_seen_cycle[int'(ReadNode)] - issued_at);
    end
    repeat (10) @(posedge clk);
    if (u_node.hold_count_q == '0) fail_check("held write left before its sync ACK");
    if (dones.size() != 3) begin
      fail_check("held write or read not reported when first decided");
    end else if (!read_named_by(dones[2], ReadNode)) begin
      fail_check("third report does not name the read's seq and tag");
    end

    // Send a read to the held node, which must stay behind its write
    $display("read_past_held: a read to %0h stays behind the held write", HeldNode);
    reads_reported = dones.size();
    issue(1'b1, PKT_READ_REQ, HeldNode, 8);
    repeat (100) @(posedge clk);
    if (dones.size() != reads_reported) fail_check("read to the held node reported early");

    // Let the sync ACK through, then everything leaves in order
    drop_acks[HeldNode] = 0;
    drain();
    if (dones.size() != reads_reported + 1) begin
      fail_check("read to the held node not reported once");
    end else if (!read_named_by(dones[reads_reported], HeldNode)) begin
      fail_check("last report does not name the read to the held node");
    end
    if (events(EVT_DEST_DOWN) != 0) fail_check("a destination went down");
  endtask

  // Flip a parity bit, expect the fatal check of that transmitter, then restore it
  task automatic flip_expect(input string name, input int port);
    int seen;
    seen = fatal_seen[port];
    repeat (6) @(posedge clk);
    if (fatal_seen[port] == seen) fail_check({"no fatal check for ", name});
    else $display("parity: %s flip raised the fatal check", name);
  endtask

  // Inlined: its blocking writes into design registers are refused in a separate function
  task automatic test_parity();
    int waited;
    int prior;
    $display("parity: the new packet and retry registers");
    issue(1'b1, PKT_WRITE, 8'h2a, 4);
    issue(1'b1, PKT_WRITE, 8'h2e, 4);
    drain();
    drop_packets[8'h2a] = 1;
    prior = copies_seen[0];
    issue(1'b1, PKT_WRITE, 8'h2a, 8, 1'b0);
    wait (copies_seen[0] != prior);
    ready_forced_low[0] = 1'b1;
    // Packets to another node wait in the new packet registers, those to 2a would be parked
    fork
      for (int i = 0; i < 6; i++) issue(1'b1, PKT_WRITE, 8'h2e, 8);
    join_none
    waited = 0;
    while (!(u_tx0.u_table.u_sched.np_valid_q && u_tx0.u_table.rt_valid_q) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!(u_tx0.u_table.u_sched.np_valid_q && u_tx0.u_table.rt_valid_q)) begin
      fail_check($sformatf(
                 "packet registers not loaded (new %0d, retry %0d)",
                 u_tx0.u_table.u_sched.np_valid_q,
                 u_tx0.u_table.rt_valid_q
                 ));
      return;
    end
    expect_fatal = 1'b1;
    @(negedge clk);
    u_tx0.u_table.u_sched.u_queue.np_par_q[0] = !u_tx0.u_table.u_sched.u_queue.np_par_q[0];
    flip_expect("new packet register", 0);
    @(negedge clk);
    u_tx0.u_table.u_sched.u_queue.np_par_q[0] = !u_tx0.u_table.u_sched.u_queue.np_par_q[0];
    repeat (4) @(posedge clk);
    prior = fatal_seen[0];
    repeat (4) @(posedge clk);
    if (fatal_seen[0] != prior) fail_check("fatal check stays after the restore");
    u_tx0.u_table.u_sched.u_queue.rt_par_q = !u_tx0.u_table.u_sched.u_queue.rt_par_q;
    flip_expect("retry register", 0);
    @(negedge clk);
    u_tx0.u_table.u_sched.u_queue.rt_par_q = !u_tx0.u_table.u_sched.u_queue.rt_par_q;
    repeat (4) @(posedge clk);
    expect_fatal = 1'b0;

    $display("parity: the handoff register and the packet it hands over");
    node_command(NodeDown, 8'h2a, 1'b0);
    ready_forced_low[0] = 1'b0;
    wait fork;
    drain();
    drop_packets[8'h2a] = 0;
    issue(1'b1, PKT_WRITE, 8'h2c, 4);
    drain();
    drop_packets[8'h2c] = -1;
    for (int i = 0; i < 5; i++) issue(1'b1, PKT_WRITE, 8'h2c, 8, 1'b0);
    ready_forced_low[1] = 1'b1;
    waited = 0;
    while (!(u_tx0.u_table.u_sched.ho_valid_q && u_tx1.u_table.u_peer.fr_valid_q) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!(u_tx0.u_table.u_sched.ho_valid_q && u_tx1.u_table.u_peer.fr_valid_q)) begin
      fail_check("handoff registers not loaded");
      return;
    end
    expect_fatal = 1'b1;
    @(negedge clk);
    u_tx0.u_table.u_sched.u_queue.ho_par_q = !u_tx0.u_table.u_sched.u_queue.ho_par_q;
    flip_expect("handoff register", 0);
    @(negedge clk);
    u_tx0.u_table.u_sched.u_queue.ho_par_q = !u_tx0.u_table.u_sched.u_queue.ho_par_q;
    u_tx1.u_table.u_peer.fr_par_q = !u_tx1.u_table.u_peer.fr_par_q;
    flip_expect("handed-over packet", 1);
    @(negedge clk);
    u_tx1.u_table.u_peer.fr_par_q = !u_tx1.u_table.u_peer.fr_par_q;
    repeat (4) @(posedge clk);
    expect_fatal = 1'b0;
    node_command(NodeDown, 8'h2c, 1'b0);
    ready_forced_low[1] = 1'b0;
    drain();
    drop_packets[8'h2c] = 0;
  endtask
  `include "tb_fabric_tx_read.svh"
  `include "tb_fabric_tx_round.svh"
  `include "tb_fabric_tx_retired.svh"
  `include "tb_fabric_tx_fail.svh"
  `include "tb_fabric_tx_reset.svh"

  string test_name;

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    accepted_reqs = 0;
    pio_taken = 0;
    hold_acks = 1'b0;
    double_acks = 0;
    acks_delivered = 0;
    acks_paired = 0;
    last_ack_valid = '{1'b0, 1'b0};
    expect_fatal = 1'b0;
    fatal_seen = '{0, 0, 0};
    forbid_node = -1;
    strict_order = 1'b1;
    ack_delay_max = 30;
    ack_port_random = 1'b0;
    ready_percent[0] = 100;
    ready_percent[1] = 100;
    ready_forced_low = '0;
    first_tvalid_after_txq[0] = 0;
    first_tvalid_after_txq[1] = 0;
    tready = '0;
    port_ctl0.up_req = 1'b0;
    port_ctl1.up_req = 1'b0;
    ack_in0.valid = 1'b0;
    ack_in1.valid = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_fabric_tx: test %s", test_name);
    case (test_name)
      "latency": begin
        reset_hub(200, 0);
        test_latency();
        test_back_to_back();
      end
      "random": begin
        reset_hub(300, 0);
        ready_percent[0] = 80;
        ready_percent[1] = 70;
        ack_port_random  = 1'b1;
        test_random(400);
        ack_delay_max = 2;
        test_random(200);
      end
      "lossy": begin
        reset_hub(200, 0);
        cfg.same_port_retries  <= 4'd4;
        cfg.other_port_retries <= 4'd4;
        ready_percent[0] = 90;
        ready_percent[1] = 90;
        ack_port_random = 1'b1;
        ack_delay_max = 20;
        loss_permille = 20;
        test_random(300);
        if (evt_count[EVT_RETRY] == 0) fail_check("no retries under loss");
      end
      "full": begin
        reset_hub(2000, 0);
        test_full();
      end
      "retry": begin
        reset_hub(150, 0);
        ack_delay_max = 10;
        test_retry();
        test_stale();
      end
      "answers": begin
        reset_hub(150, 0);
        ack_delay_max = 10;
        test_answers();
      end
      "stall": begin
        reset_hub(300, 60);
        ack_delay_max = 10;
        test_stall();
      end
      "stall_queue": begin
        reset_hub(600, 60);
        ack_delay_max = 10;
        test_stall_queue();
      end
      "rebind_register": begin
        reset_hub(600, 60);
        ack_delay_max = 10;
        test_rebind_register();
      end
      "reset_register": begin
        reset_hub(600, 60);
        ack_delay_max = 10;
        test_reset_register();
      end
      "reset_after_denied": begin
        reset_hub(600, 0);
        ack_delay_max = 10;
        test_reset_after_denied();
      end
      "relay_order": begin
        reset_hub(600, 0);
        ack_delay_max = 10;
        test_relay_order();
      end
      "relay_other": begin
        reset_hub(600, 0);
        ack_delay_max = 10;
        test_relay_other();
      end
      "hold_reset": begin
        reset_hub(2000, 0);
        ack_delay_max = 10;
        test_hold_reset();
      end
      "control": begin
        reset_hub(300, 0);
        test_control();
      end
      "reset": begin
        reset_hub(300, 0);
        ack_delay_max = 5;
        test_reset();
      end
      "node_parity": begin
        reset_hub(300, 0);
        test_node_parity();
      end
      "reset_tvalid": begin
        reset_hub(300, 0);
        ack_delay_max = 5;
        test_reset_tvalid();
      end
      "ack_timer": begin
        reset_hub(150, 0);
        ack_delay_max = 10;
        test_ack_timer();
      end
      "dead_links": begin
        reset_hub(200, 60);
        ack_delay_max = 10;
        test_dead_links();
      end
      "handoff_fail": begin
        reset_hub(150, 0);
        ack_delay_max = 10;
        test_handoff_fail();
      end
      "port_return": begin
        reset_hub(300, 60);
        ack_delay_max = 10;
        test_port_return();
      end
      "stall_order": begin
        reset_hub(300, 60);
        ack_delay_max = 10;
        test_stall_order();
      end
      "resend_round": begin
        reset_hub(400, 0);
        ack_delay_max = 10;
        strict_order = 1'b1;
        test_resend_round();
      end
      "round_other": begin
        reset_hub(400, 0);
        ack_delay_max = 10;
        test_round_other();
      end
      "ack_boundary": begin
        reset_hub(400, 0);
        test_ack_boundary();
      end
      "parity": begin
        reset_hub(150, 0);
        ack_delay_max = 10;
        test_parity();
      end
      "read": begin
        reset_hub(400, 0);
        ready_percent[0]  = 90;
        ready_percent[1]  = 85;
        buf_ready_percent = 70;
        ack_port_random   = 1'b1;
        test_read_mixed(300);
      end
      "read_lossy": begin
        reset_hub(400, 0);
        cfg.same_port_retries  <= 4'd4;
        cfg.other_port_retries <= 4'd4;
        ready_percent[0] = 90;
        ready_percent[1] = 90;
        buf_ready_percent = 80;
        ack_port_random = 1'b1;
        ack_delay_max = 20;
        loss_permille = 20;
        test_read_mixed(200);
        if (replays_asked == 0) fail_check("no replays under loss");
      end
      "read_rate": begin
        reset_hub(400, 0);
        test_read_rate(40);
      end
      "read_rate_short": begin
        reset_hub(400, 0);
        test_read_rate(40, 64);
      end
      "read_pio": begin
        reset_hub(400, 0);
        test_read_pio();
      end
      "read_past_held": begin
        reset_hub(400, 0);
        ack_delay_max = 10;
        test_read_past_held();
      end
      "read_pio_other": begin
        reset_hub(400, 0);
        test_read_pio_other();
      end
      "read_pio_other_burst": begin
        reset_hub(400, 0);
        test_read_pio_other(2);
      end
      "read_replay": begin
        reset_hub(300, 0);
        ack_delay_max = 10;
        test_read_replay();
      end
      "read_down": begin
        reset_hub(300, 0);
        ack_delay_max = 10;
        test_read_down();
      end
      "read_reset_waiting": begin
        reset_hub(300, 0);
        ack_delay_max = 10;
        test_read_reset_waiting();
      end
      "read_reset_stalled": begin
        reset_hub(300, 0);
        ack_delay_max = 10;
        test_read_reset_stalled();
      end
      "read_handoff": begin
        reset_hub(300, 0);
        ack_delay_max = 10;
        test_read_handoff();
      end
      "read_rebind_wait": begin
        reset_hub(300, 0);
        ack_delay_max = 10;
        test_read_rebind_wait();
      end
      "read_reset": begin
        reset_hub(300, 0);
        ack_delay_max = 5;
        test_read_reset();
      end
      "read_stall": begin
        reset_hub(600, 60);
        ack_delay_max = 10;
        test_read_stall();
      end
      "read_stall_drain": begin
        reset_hub(600, 60);
        ack_delay_max = 10;
        test_read_stall_drain();
      end
      "read_rebind_live": begin
        reset_hub(600, 0);
        ack_delay_max = 10;
        strict_order = 1'b1;
        test_read_rebind_live();
      end
      "read_stall_behind": begin
        reset_hub(600, 60);
        ack_delay_max = 10;
        strict_order = 1'b1;
        test_read_stall_behind();
      end
      "read_stall_fetch": begin
        reset_hub(600, 60);
        ack_delay_max = 10;
        test_read_stall_fetch();
      end
      "read_parity": begin
        reset_hub(300, 0);
        test_read_parity();
      end
      "read_credit": begin
        reset_hub(300, 0);
        test_read_credit();
      end
      "double_ack": begin
        reset_hub(300, 0);
        ack_delay_max = 0;
        test_double_ack();
      end
      "retry_double_ack": begin
        reset_hub(2000, 20000);
        ack_delay_max = 10;
        test_retry_double_ack();
      end
      "freeze": begin
        reset_hub(300, 0);
        test_freeze();
      end
      "fail_held_rsp": begin
        reset_hub(3000, 0);
        ack_delay_max = 10;
        test_fail_held_rsp();
      end
      "fail_rebound_rsp": begin
        reset_hub(3000, 0);
        ack_delay_max = 10;
        test_fail_rebound_rsp();
      end
      "fail_retry_rsp": begin
        reset_hub(600, 0);
        ack_delay_max = 10;
        test_fail_retry_rsp();
      end
      "fault_stream": begin
        reset_hub(300, 0);
        inject_stream_change();
      end
      "fault_request_code": begin
        reset_hub(300, 0);
        inject_request_code();
      end
      "fault_txq_code": begin
        reset_hub(300, 0);
        inject_txq_code();
      end
      "fault_pass_same": begin
        reset_hub(400, 0);
        inject_pass_same();
      end
      default: fail_check({"unknown test ", test_name});
    endcase
    if (test_name != "freeze" && test_name != "read_parity" && test_name != "fault_pass_same") check_delivery();
    if (test_name == "random" || test_name == "latency" || test_name == "full" ||
        test_name == "stall" || test_name == "stall_queue" || test_name == "read" ||
        test_name == "read_rate" || test_name == "read_rate_short" ||
        test_name == "read_past_held") begin
      check_dones();
    end
    $display("tb_fabric_tx: packets %0d/%0d new, copies %0d/%0d, ACKs sent %0d/%0d, requests %0d",
             packets_seen[0], packets_seen[1], copies_seen[0], copies_seen[1], acks_seen[0],
             acks_seen[1], accepted_reqs);
    foreach (evt_count[code]) $display("tb_fabric_tx: event %s x%0d", code.name(), evt_count[code]);
    if (errors == 0) begin
      $display("TEST PASSED tb_fabric_tx");
    end else begin
      $display("TEST FAILED tb_fabric_tx (%0d errors)", errors);
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [65:0] control_bits;

  assign control_bits = {
      pio_req.valid,
      pio_req.ready,
      pio_req.done_valid,
      rsp_req.valid,
      rsp_req.ready,
      rsp_req.done_valid,
      txq0.valid,
      txq0.ready,
      txq1.valid,
      txq1.ready,
      upd0.valid,
      upd0.ready,
      upd1.valid,
      upd1.ready,
      sw_upd.valid,
      sw_upd.ready,
      node_fail.valid,
      pio_fail0.valid,
      pio_fail1.valid,
      node_evt.evt.valid,
      evt0.evt.valid,
      evt1.evt.valid,
      node_check.fatal,
      check0.fatal,
      check1.fatal,
      ack_req0.valid,
      ack_req0.ready,
      ack_req1.valid,
      ack_req1.ready,
      ack_in0.valid,
      ack_in1.valid,
      drain0.req_valid,
      drain0.req_ready,
      drain0.rsp_valid,
      drain1.req_valid,
      drain1.req_ready,
      drain1.rsp_valid,
      slot0.alloc_valid,
      slot0.alloc_ready,
      slot0.free_valid,
      slot1.alloc_valid,
      slot1.alloc_ready,
      slot1.free_valid,
      hand01.valid,
      hand01.ready,
      hand01.sent_valid,
      hand01.done_valid,
      hand01.upd_valid,
      hand10.valid,
      hand10.ready,
      hand10.sent_valid,
      hand10.done_valid,
      hand10.upd_valid,
      replay0.req_valid,
      replay0.req_ready,
      replay0.done_valid,
      replay1.req_valid,
      replay1.req_ready,
      replay1.done_valid,
      tvalid,
      tready,
      freeze,
      halt
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail_check($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end

  // Check that both links show tvalid low at each edge that samples reset
  always @(posedge clk) begin
    if (!rst_n && tvalid != '0) fail_check("tvalid high while rst_n is low");
  end
endmodule
