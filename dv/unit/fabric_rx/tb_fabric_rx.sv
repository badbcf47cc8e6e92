// Fabric receiver testbench

module tb_fabric_rx;
  import qtm_pkg::*;

  import "DPI-C" function int unsigned qtm_crc32(
    input byte unsigned bytes[],
    input int len
  );

  localparam int unsigned WatchdogCycles = 400000;
  localparam logic [NodeWidth-1:0] OwnNode = 8'h42;

  // Outcome a packet must have
  typedef enum int {
    O_HDR,
    O_ACK,
    O_CRC,
    O_MALFORMED,
    O_BAD_DST,
    O_DROP,
    O_OFF
  } outcome_e;

  typedef struct {
    int id;
    int port;
    pkt_hdr_t hdr;
    byte unsigned payload[];
    outcome_e outcome;
    logic drop_allowed;
  } pkt_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0] keep;
    logic last;
  } beat_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic halt;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Stream inputs
  logic [  1:0] tvalid;
  logic [  1:0] tready;
  logic [127:0] tdata  [2];
  logic [ 15:0] tkeep  [2];
  logic [  1:0] tlast;

  qtm_rx_hdr_if hdr0 ();
  qtm_rx_hdr_if hdr1 ();
  qtm_ack_rx_if ack_rx0 ();
  qtm_ack_rx_if ack_rx1 ();
  qtm_rx_stage_if stage0 ();
  qtm_rx_stage_if stage1 ();
  qtm_evt_if evt0 ();
  qtm_evt_if evt1 ();
  qtm_check_if check0 ();
  qtm_check_if check1 ();
  qtm_buf_if buffer ();
  qtm_slot_if slot ();

  qtm_fabric_rx #(
      .PortIndex(1'b0)
  ) u_rx0 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cfg_i    (cfg),
      .halt_i   (halt),
      .rx_tvalid(tvalid[0]),
      .rx_tready(tready[0]),
      .rx_tdata (tdata[0]),
      .rx_tkeep (tkeep[0]),
      .rx_tlast (tlast[0]),
      .hdr      (hdr0),
      .ack_out  (ack_rx0),
      .stage    (stage0),
      .evt      (evt0),
      .check    (check0)
  );

  qtm_fabric_rx #(
      .PortIndex(1'b1)
  ) u_rx1 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cfg_i    (cfg),
      .halt_i   (halt),
      .rx_tvalid(tvalid[1]),
      .rx_tready(tready[1]),
      .rx_tdata (tdata[1]),
      .rx_tkeep (tkeep[1]),
      .rx_tlast (tlast[1]),
      .hdr      (hdr1),
      .ack_out  (ack_rx1),
      .stage    (stage1),
      .evt      (evt1),
      .check    (check1)
  );

  qtm_rx_stage u_stage (
      .clk_i (clk),
      .rst_ni(rst_n),
      .stage0(stage0),
      .stage1(stage1),
      .buffer   (buffer),
      .slot     (slot),
      .reclaim_i(1'b0)
  );

  function automatic void fail(string text);
    $error("%0d: %s", cycle, text);
    errors++;
  endfunction

  // Buffer and slot allocator models
  logic [255:0] memory[NumSlots][WordsPerSlot];
  logic [NumSlots-1:0] slot_out;
  int free_pool[$];
  int buffer_ready_percent;
  logic starve;
  logic buffer_ready;

  assign buffer.req_ready = buffer_ready;
  assign buffer.rsp_valid = 1'b0;
  assign buffer.rsp_rdata = '0;
  assign buffer.rsp_rpar = '0;
  assign buffer.rsp_corrected = 1'b0;
  assign buffer.rsp_uncorrectable = 1'b0;

  logic alloc_valid;
  logic [SlotWidth-1:0] alloc_slot;

  assign slot.alloc_valid = alloc_valid;
  assign slot.alloc_slot  = alloc_slot;

  // Acceptance model
  int hdr_ready_percent;
  logic [1:0] hdr_ready;

  assign hdr0.ready = hdr_ready[0];
  assign hdr1.ready = hdr_ready[1];

  // Packets sent and not yet resolved, by port and id
  pkt_t pending[2][int];
  beat_t beats[2][$];
  int gap_percent;
  int tready_low[2];
  int resolved[7];
  int next_id;

  function automatic void resolve(int port, int id, outcome_e seen, string what);
    pkt_t pkt;
    if (!pending[port].exists(id)) begin
      fail($sformatf("port %0d: %s for unknown packet %0d", port, what, id));
      return;
    end
    pkt = pending[port][id];
    if (seen != pkt.outcome && !(seen == O_DROP && pkt.drop_allowed)) begin
      fail($sformatf(
           "port %0d packet %0d: %s (%s), expected %s",
           port,
           id,
           what,
           seen.name(),
           pkt.outcome.name()
           ));
    end
    resolved[int'(seen)]++;
    pending[port].delete(id);
  endfunction

  // Check a header record against its packet
  task automatic check_hdr(int port, pkt_hdr_t hdr_in, logic has_slot, logic [4:0] slot_in,
                           logic [127:0] data, logic [15:0] data_par);
    pkt_t pkt;
    int   id;
    int   len;
    id = int'(hdr_in.seq);
    if (!pending[port].exists(id)) begin
      fail($sformatf("port %0d: header for unknown packet %0d", port, id));
      return;
    end
    pkt = pending[port][id];
    len = pkt.payload.size();
    if (hdr_in !== pkt.hdr) fail($sformatf("packet %0d: header fields", id));
    if (has_slot !== (len > 16)) fail($sformatf("packet %0d: has_slot %b", id, has_slot));
    if (byte_parity128(data) !== data_par) fail($sformatf("packet %0d: short data parity", id));
    if (has_slot) begin
      if (!slot_out[slot_in]) fail($sformatf("packet %0d: slot %0d not allocated", id, slot_in));
      for (int i = 0; i < len; i++) begin
        if (memory[slot_in][i/32][8*(i%32)+:8] !== pkt.payload[i]) begin
          fail($sformatf(
               "packet %0d: staged byte %0d is %h, expected %h",
               id,
               i,
               memory[slot_in][i/32][8*(i%32)+:8],
               pkt.payload[i]
               ));
          break;
        end
      end
    end else begin
      for (int i = 0; i < len; i++) begin
        if (data[8*i+:8] !== pkt.payload[i]) begin
          fail($sformatf("packet %0d: short byte %0d", id, i));
          break;
        end
      end
    end
    resolve(port, id, O_HDR, "header");
  endtask

  function automatic outcome_e event_outcome(evt_code_e code);
    case (code)
      EVT_CRC: return O_CRC;
      EVT_MALFORMED: return O_MALFORMED;
      EVT_BAD_DST: return O_BAD_DST;
      EVT_RX_DROP: return O_DROP;
      default: return O_OFF;
    endcase
  endfunction

  // Monitor and drive every cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Buffer writes with byte parity
      if (buffer.req_valid && buffer_ready) begin
        if (!buffer.req_write) fail("buffer read from staging");
        if (byte_parity256(buffer.req_wdata) !== buffer.req_wpar) fail("buffer write parity");
        if (!slot_out[buffer.req_addr[8:4]]) fail("write to a slot not allocated");
        memory[buffer.req_addr[8:4]][buffer.req_addr[3:0]] = buffer.req_wdata;
      end

      // Slot allocation and release
      if (alloc_valid && slot.alloc_ready) begin
        slot_out[alloc_slot] = 1'b1;
        void'(free_pool.pop_front());
      end
      if (slot.free_valid) begin
        if (!slot_out[slot.free_slot]) fail($sformatf("slot %0d released twice", slot.free_slot));
        slot_out[slot.free_slot] = 1'b0;
        free_pool.push_back(int'(slot.free_slot));
      end

      // Header records taken by acceptance, which releases the slot
      if (hdr0.valid && hdr_ready[0]) begin
        check_hdr(0, hdr0.hdr, hdr0.has_slot, hdr0.slot, hdr0.data, hdr0.data_par);
        if (hdr0.has_slot) begin
          slot_out[hdr0.slot] = 1'b0;
          free_pool.push_back(int'(hdr0.slot));
        end
      end
      if (hdr1.valid && hdr_ready[1]) begin
        check_hdr(1, hdr1.hdr, hdr1.has_slot, hdr1.slot, hdr1.data, hdr1.data_par);
        if (hdr1.has_slot) begin
          slot_out[hdr1.slot] = 1'b0;
          free_pool.push_back(int'(hdr1.slot));
        end
      end

      // Received ACKs
      if (ack_rx0.valid) resolve(0, int'(ack_rx0.seq), O_ACK, "ACK");
      if (ack_rx1.valid) resolve(1, int'(ack_rx1.seq), O_ACK, "ACK");

      // Events, identified by the source node, which carries the packet id
      if (evt0.evt.valid) begin
        if ($test$plusargs("trace"))
          $display("%0d: port 0 event %s info %h", cycle, evt0.evt.code.name(), evt0.evt.info);
        resolve(0, find_id(0, evt0.evt.info[7:0]), event_outcome(evt0.evt.code),
                evt0.evt.code.name());
        if (evt0.evt.info[19] !== 1'b0) fail("event port bit");
      end
      if (evt1.evt.valid) begin
        resolve(1, find_id(1, evt1.evt.info[7:0]), event_outcome(evt1.evt.code),
                evt1.evt.code.name());
        if (evt1.evt.info[19] !== 1'b1) fail("event port bit");
      end
      if (check0.fatal !== 1'b0 || check1.fatal !== 1'b0) fail("fatal check raised");

      // Stream handshakes
      for (int p = 0; p < 2; p++) begin
        if (tvalid[p] && tready[p]) void'(beats[p].pop_front());
        if (tvalid[p] && !tready[p]) tready_low[p]++;
      end
    end

    // Drive the streams, holding a beat until it is taken
    for (int p = 0; p < 2; p++) begin
      logic hold;
      hold = tvalid[p] && !tready[p];
      if (!rst_n) begin
        tvalid[p] <= 1'b0;
      end else if (!hold) begin
        if (beats[p].size() != 0 && $urandom_range(99) >= gap_percent) begin
          tvalid[p] <= 1'b1;
          tdata[p]  <= beats[p][0].data;
          tkeep[p]  <= beats[p][0].keep;
          tlast[p]  <= beats[p][0].last;
        end else begin
          tvalid[p] <= 1'b0;
          tdata[p]  <= {4{$urandom}};
        end
      end
    end
    buffer_ready <= $urandom_range(99) < buffer_ready_percent;
    hdr_ready[0] <= $urandom_range(99) < hdr_ready_percent;
    hdr_ready[1] <= $urandom_range(99) < hdr_ready_percent;
    alloc_valid  <= !starve && (free_pool.size() != 0);
    if (free_pool.size() != 0) alloc_slot <= free_pool[0][4:0];
  end

  function automatic int find_id(int port, logic [7:0] src);
    foreach (pending[port][id]) begin
      if (pending[port][id].hdr.src == src) return id;
    end
    return -1;
  endfunction

  // Build a packet, its CRC and its beats
  typedef enum int {
    F_NONE,
    F_CRC,
    F_SHORT,
    F_LONG,
    F_KEEP
  } fault_e;

  task automatic send(int port, pkt_type_e ptype, int len, outcome_e outcome,
                      fault_e fault = F_NONE, int dst = OwnNode, int field_len = -1,
                      logic [3:0] rsvd = 4'h0, logic [2:0] raw_type = 3'd0,
                      logic drop_allowed = 1'b0);
    pkt_t pkt;
    byte unsigned bytes[1024];
    int unsigned crc;
    int total;
    int sent_len;
    pkt.id = next_id;
    pkt.port = port;
    next_id = (next_id + 1) % 65536;
    pkt.hdr = '0;
    pkt.hdr.dst = dst[7:0];
    pkt.hdr.src = pkt.id[7:0];
    pkt.hdr.ptype = (raw_type != 3'd0) ? pkt_type_e'(raw_type) : ptype;
    pkt.hdr.rsvd = rsvd;
    pkt.hdr.sync = 1'($urandom);
    pkt.hdr.inc = 8'($urandom);
    pkt.hdr.seq = pkt.id[15:0];
    pkt.hdr.tag = 6'($urandom);
    pkt.hdr.len = (field_len >= 0) ? field_len[9:0] : len[9:0];
    pkt.hdr.addr = (ptype == PKT_ACK) ? {30'($urandom), 2'($urandom_range(2))} : $urandom;
    sent_len = (ptype == PKT_READ_REQ && field_len < 0) ? 0 : len;
    if (fault == F_SHORT) sent_len = len - 17;
    if (fault == F_LONG) sent_len = len + 16;

    // Same beat count, wider last keep
    if (fault == F_KEEP) sent_len = len + 4;
    pkt.payload = new[(ptype == PKT_READ_REQ) ? 0 : len];
    foreach (pkt.payload[i]) pkt.payload[i] = 8'($urandom);
    pkt.outcome = outcome;
    pkt.drop_allowed = drop_allowed;

    // Header, payload and CRC bytes
    total = HeaderBytes + sent_len + CrcBytes;
    for (int i = 0; i < HeaderBytes; i++) bytes[i] = pkt.hdr[8*i+:8];
    for (int i = 0; i < sent_len; i++) begin
      bytes[HeaderBytes+i] = (i < pkt.payload.size()) ? pkt.payload[i] : 8'($urandom);
    end
    crc = qtm_crc32(bytes, HeaderBytes + sent_len);
    for (int i = 0; i < CrcBytes; i++) bytes[HeaderBytes+sent_len+i] = crc[8*i+:8];
    if (fault == F_CRC) begin
      int at;
      at = $urandom_range(total - 1, 2);
      bytes[at] = bytes[at] ^ (8'h1 << $urandom_range(7));
    end

    // Pack into beats
    pending[port][pkt.id] = pkt;
    for (int b = 0; b < (total + 15) / 16; b++) begin
      beat_t beat;
      beat.data = {4{$urandom}};
      beat.keep = '0;
      for (int i = 0; i < 16; i++) begin
        if (16 * b + i < total) begin
          beat.data[8*i+:8] = bytes[16*b+i];
          beat.keep[i] = 1'b1;
        end
      end
      beat.last = (b == (total + 15) / 16 - 1);
      beats[port].push_back(beat);
    end
  endtask

  // Spread a packet over the given tkeep beats, which mark exactly its bytes. A null first beat
  // carries the header in its unmarked lanes, so that its event can be matched to the packet.
  task automatic send_keeps(int port, pkt_type_e ptype, int len, outcome_e outcome,
                            logic [15:0] keeps[], bit corrupt = 1'b0);
    pkt_t pkt;
    byte unsigned bytes[1024];
    int unsigned crc;
    int marked;
    int sent_len;
    int next_byte;
    pkt.id = next_id;
    pkt.port = port;
    next_id = (next_id + 1) % 65536;
    pkt.hdr = '0;
    pkt.hdr.dst = OwnNode;
    pkt.hdr.src = pkt.id[7:0];
    pkt.hdr.ptype = ptype;
    pkt.hdr.sync = 1'($urandom);
    pkt.hdr.inc = 8'($urandom);
    pkt.hdr.seq = pkt.id[15:0];
    pkt.hdr.tag = 6'($urandom);
    pkt.hdr.len = len[9:0];
    pkt.hdr.addr = (ptype == PKT_ACK) ? {30'($urandom), 2'($urandom_range(2))} : $urandom;
    pkt.payload = new[len];
    foreach (pkt.payload[i]) pkt.payload[i] = 8'($urandom);
    pkt.outcome = outcome;
    pkt.drop_allowed = 1'b0;

    // Header, payload and a CRC over the marked bytes, if there is room for them
    marked = 0;
    foreach (keeps[b]) marked += $countones(keeps[b]);
    sent_len = marked - HeaderBytes - CrcBytes;
    for (int i = 0; i < HeaderBytes; i++) bytes[i] = pkt.hdr[8*i+:8];
    if (sent_len >= 0) begin
      for (int i = 0; i < sent_len; i++) begin
        bytes[HeaderBytes+i] = (i < len) ? pkt.payload[i] : 8'($urandom);
      end
      crc = qtm_crc32(bytes, HeaderBytes + sent_len);
      for (int i = 0; i < CrcBytes; i++) bytes[HeaderBytes+sent_len+i] = crc[8*i+:8];
    end
    if (corrupt) begin
      int at;
      at = $urandom_range(marked - 1, 2);
      bytes[at] = bytes[at] ^ (8'h1 << $urandom_range(7));
    end

    // Fill the marked lanes in order
    pending[port][pkt.id] = pkt;
    next_byte = 0;
    foreach (keeps[b]) begin
      beat_t beat;
      beat.data = {4{$urandom}};
      if (b == 0 && keeps[b] == '0) begin
        for (int i = 0; i < 16; i++) beat.data[8*i+:8] = bytes[i];
      end
      for (int i = 0; i < 16; i++) begin
        if (keeps[b][i]) begin
          beat.data[8*i+:8] = bytes[next_byte];
          next_byte++;
        end
      end
      beat.keep = keeps[b];
      beat.last = (b == keeps.size() - 1);
      beats[port].push_back(beat);
    end
  endtask

  task automatic drain(int limit = 20000);
    int waited;
    waited = 0;
    while ((pending[0].size() != 0 || pending[1].size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("%0d packets unresolved", pending[0].size() + pending[1].size()));
      foreach (pending[0][id])
      $display("  port 0 packet %0d %s", id, pending[0][id].outcome.name());
      foreach (pending[1][id])
      $display("  port 1 packet %0d %s", id, pending[1][id].outcome.name());
      pending[0].delete();
      pending[1].delete();
    end
    repeat (10) @(posedge clk);
  endtask

  // Sizes that cross every beat and word boundary case
  int sizes[] = '{
      1,
      4,
      5,
      15,
      16,
      17,
      20,
      28,
      31,
      32,
      33,
      44,
      48,
      60,
      64,
      65,
      100,
      255,
      496,
      500,
      511,
      512
  };

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: %0d cycles", WatchdogCycles);
    $display("TEST FAILED tb_fabric_rx");
    $finish;
  end

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    gap_percent = 20;
    buffer_ready_percent = 100;
    hdr_ready_percent = 100;
    starve = 1'b0;
    halt = 1'b0;
    cfg = '0;
    cfg.node_id = OwnNode;
    cfg.enable = 1'b1;
    tvalid = '0;
    tlast = '0;
    tready_low = '{0, 0};
    slot_out = '0;
    alloc_valid = 1'b0;
    for (int i = 0; i < NumSlots; i++) free_pool.push_back(i);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("tb_fabric_rx: reset released");

    // Good packets of every type and size on both ports
    $display("tb_fabric_rx: good packets");
    for (int p = 0; p < 2; p++) begin
      send(p, PKT_READ_REQ, 8, O_HDR);
      send(p, PKT_ACK, 0, O_ACK);
      foreach (sizes[i]) send(p, PKT_WRITE, sizes[i], O_HDR);
      send(p, PKT_READ_RSP, 8, O_HDR);
      send(p, PKT_INTERRUPT, 8, O_HDR);
      send(p, PKT_INTERRUPT, 9, O_MALFORMED);
      send(p, PKT_READ_RSP, 0, O_HDR);
    end
    drain();

    // CRC errors anywhere in the packet
    $display("tb_fabric_rx: corrupted packets");
    for (int i = 0; i < 40; i++) begin
      send(i % 2, PKT_WRITE, sizes[$urandom_range(sizes.size()-1)], O_CRC, F_CRC);
      send(i % 2, PKT_WRITE, 24, O_HDR);
      send(i % 2, PKT_ACK, 0, (i % 4 == 0) ? O_ACK : O_CRC, (i % 4 == 0) ? F_NONE : F_CRC);
    end
    drain();

    // Malformed headers and wrong destination
    $display("tb_fabric_rx: malformed headers");
    for (int p = 0; p < 2; p++) begin
      send(p, PKT_WRITE, 8, O_MALFORMED, F_NONE, OwnNode, -1, 4'h0, 3'd6);
      send(p, PKT_WRITE, 8, O_MALFORMED, F_NONE, OwnNode, -1, 4'h0, 3'd7);
      send(p, PKT_NONE, 8, O_MALFORMED);
      send(p, PKT_WRITE, 8, O_MALFORMED, F_NONE, OwnNode, -1, 4'h8);
      send(p, PKT_WRITE, 100, O_MALFORMED, F_SHORT);
      send(p, PKT_WRITE, 100, O_MALFORMED, F_LONG);
      send(p, PKT_WRITE, 20, O_MALFORMED, F_KEEP);
      send(p, PKT_WRITE, 0, O_MALFORMED);
      send(p, PKT_WRITE, 520, O_MALFORMED);
      send(p, PKT_READ_REQ, 0, O_MALFORMED);
      send(p, PKT_INTERRUPT, 0, O_MALFORMED);
      send(p, PKT_READ_REQ, 8, O_MALFORMED, F_NONE, OwnNode, 8, 4'h0, 3'd0);
      send(p, PKT_ACK, 4, O_MALFORMED);
      send(p, PKT_WRITE, 40, O_BAD_DST, F_NONE, OwnNode + 1);
      send(p, PKT_ACK, 0, O_BAD_DST, F_NONE, 0);
      send(p, PKT_WRITE, 40, O_HDR);
    end
    drain();

    // Marked bytes out of the layout. A gap ahead of a marked byte is malformed whatever the
    // CRC, and null beats and a wrong length leave the CRC check first.
    $display("tb_fabric_rx: tkeep patterns");
    for (int p = 0; p < 2; p++) begin
      for (int bad = 0; bad < 2; bad++) begin
        send_keeps(p, PKT_WRITE, 24, O_MALFORMED, '{16'h7fff, 16'h0001, 16'hffff, 16'h00ff}, bad);
        send_keeps(p, PKT_WRITE, 100, O_MALFORMED,
                   '{16'hffff, 16'hffff, 16'h00ff, 16'hffff, 16'hffff, 16'hffff, 16'hffff,
                     16'h0fff}, bad);
        send_keeps(p, PKT_WRITE, 24, O_MALFORMED, '{16'hffff, 16'hffff, 16'h0f0f}, bad);
        send_keeps(p, PKT_WRITE, 24, O_MALFORMED, '{16'hffff, 16'hfff0, 16'h0fff}, bad);
        send_keeps(p, PKT_WRITE, 24, O_MALFORMED, '{16'h0fff, 16'hffff, 16'h0fff}, bad);
        send_keeps(p, PKT_WRITE, 24, O_MALFORMED, '{16'hffff, 16'h00ff, 16'h0000, 16'hffff}, bad);
        send_keeps(p, PKT_WRITE, 24, bad ? O_CRC : O_MALFORMED,
                   '{16'hffff, 16'h0000, 16'hffff, 16'h00ff}, bad);
        send_keeps(p, PKT_WRITE, 24, bad ? O_CRC : O_MALFORMED,
                   '{16'hffff, 16'hffff, 16'h00ff, 16'h0000}, bad);
        send_keeps(p, PKT_WRITE, 24, bad ? O_CRC : O_MALFORMED,
                   '{16'h0000, 16'hffff, 16'hffff, 16'h00ff}, bad);
        send_keeps(p, PKT_WRITE, 24, bad ? O_CRC : O_MALFORMED, '{16'hffff, 16'hffff, 16'h000f},
                   bad);
        send_keeps(p, PKT_WRITE, 24, bad ? O_CRC : O_MALFORMED, '{16'hffff, 16'hffff, 16'h0fff},
                   bad);
        send_keeps(p, PKT_ACK, 0, bad ? O_CRC : O_MALFORMED, '{16'hffff, 16'h0000}, bad);
        send_keeps(p, PKT_WRITE, 24, O_HDR, '{16'hffff, 16'hffff, 16'h00ff}, 1'b0);
      end

      // A lone null beat holds no CRC
      send_keeps(p, PKT_ACK, 0, O_CRC, '{16'h0000});
      send_keeps(p, PKT_ACK, 0, O_ACK, '{16'hffff});
    end
    drain();

    // Backpressure on the buffer port
    $display("tb_fabric_rx: buffer backpressure");
    buffer_ready_percent = 25;
    gap_percent = 0;
    for (int i = 0; i < 60; i++) begin
      send(i % 2, PKT_WRITE, $urandom_range(17, 512), O_HDR);
    end
    drain();
    if (tready_low[0] == 0 || tready_low[1] == 0) fail("buffer backpressure never reached tready");
    $display("tb_fabric_rx: tready low for %0d and %0d beats", tready_low[0], tready_low[1]);
    buffer_ready_percent = 100;

    // No free slot: staged packets dropped, short ones pass
    $display("tb_fabric_rx: no free slot");
    starve = 1'b1;
    repeat (20) @(posedge clk);
    begin
      int drops_before;
      drops_before = resolved[int'(O_DROP)];
      for (int i = 0; i < 12; i++) begin
        send(i % 2, PKT_WRITE, 200, O_HDR, F_NONE, OwnNode, -1, 4'h0, 3'd0, 1'b1);
        send(i % 2, PKT_WRITE, 8, O_HDR);
      end
      drain();
      if (resolved[int'(O_DROP)] - drops_before < 8) fail("too few drops without a free slot");
    end
    starve = 1'b0;

    // Header queue full at packet start
    $display("tb_fabric_rx: header queue full");
    hdr_ready_percent = 0;
    begin
      int drops_before;
      drops_before = resolved[int'(O_DROP)];
      for (int i = 0; i < 20; i++) begin
        send(i % 2, PKT_WRITE, 4 + 40 * (i % 3), O_HDR, F_NONE, OwnNode, -1, 4'h0, 3'd0, 1'b1);
      end
      repeat (400) @(posedge clk);
      hdr_ready_percent = 100;
      drain();
      if (resolved[int'(O_DROP)] - drops_before < 4)
        fail("too few drops with the header queue full");
    end

    // One-beat packets back to back: none dropped, tready held high
    $display("tb_fabric_rx: one-beat packets at line rate");
    gap_percent = 0;
    begin
      int low_before[2];
      low_before = tready_low;
      for (int i = 0; i < 40; i++) begin
        send(0, PKT_READ_REQ, 8, O_HDR);
        send(1, PKT_READ_REQ, 8, O_HDR);
      end
      drain();
      if (tready_low[0] != low_before[0] || tready_low[1] != low_before[1])
        fail("tready low during one-beat packets");
    end
    gap_percent = 20;

    // Disabled and halted: discarded without events
    $display("tb_fabric_rx: disabled and halted");
    cfg.enable <= 1'b0;
    @(posedge clk);
    for (int i = 0; i < 6; i++) send(i % 2, PKT_WRITE, 100, O_OFF);
    repeat (600) @(posedge clk);
    foreach (pending[0][id]) if (pending[0][id].outcome == O_OFF) pending[0].delete(id);
    foreach (pending[1][id]) if (pending[1][id].outcome == O_OFF) pending[1].delete(id);
    cfg.enable <= 1'b1;
    halt <= 1'b1;
    @(posedge clk);
    for (int i = 0; i < 6; i++) send(i % 2, PKT_ACK, 0, O_OFF);
    repeat (300) @(posedge clk);
    foreach (pending[0][id]) if (pending[0][id].outcome == O_OFF) pending[0].delete(id);
    foreach (pending[1][id]) if (pending[1][id].outcome == O_OFF) pending[1].delete(id);
    halt <= 1'b0;
    @(posedge clk);
    send(0, PKT_WRITE, 64, O_HDR);
    send(1, PKT_WRITE, 64, O_HDR);
    drain();

    // Random mix with random readiness
    $display("tb_fabric_rx: random mix");
    buffer_ready_percent = 70;
    hdr_ready_percent = 60;
    gap_percent = 10;
    for (int i = 0; i < 600; i++) begin
      int pick;
      int port;
      pick = $urandom_range(99);
      port = $urandom_range(1);
      if (pick < 10) send(port, PKT_ACK, 0, O_ACK);
      else if (pick < 20) send(port, PKT_WRITE, $urandom_range(1, 512), O_CRC, F_CRC);
      else if (pick < 25) send(port, PKT_WRITE, 64, O_MALFORMED, F_SHORT);
      else
        send(port, PKT_WRITE, $urandom_range(1, 512), O_HDR, F_NONE, OwnNode, -1, 4'h0, 3'd0, 1'b1);
      while (beats[0].size() + beats[1].size() > 200) @(posedge clk);
    end
    drain(100000);

    // Reset in mid-traffic, then a packet in the first cycle after it
    $display("tb_fabric_rx: reset in mid-traffic");
    buffer_ready_percent = 80;
    hdr_ready_percent = 80;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 40; i++) begin
        send(i % 2, PKT_WRITE, $urandom_range(1, 512), O_HDR, F_NONE, OwnNode, -1, 4'h0, 3'd0,
             1'b1);
      end
      repeat ($urandom_range(40, 400)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      pending[0].delete();
      pending[1].delete();
      beats[0].delete();
      beats[1].delete();
      free_pool.delete();
      for (int i = 0; i < NumSlots; i++) free_pool.push_back(i);
      slot_out = '0;
      repeat (3) @(posedge clk);
      if (tready !== 2'b00) fail("tready high in reset");
      rst_n <= 1'b1;
      send(0, PKT_WRITE, 100, O_HDR);
      send(1, PKT_ACK, 0, O_ACK);
      drain();
    end

    // Every slot returns apart from those held ready for the receivers
    repeat (20) @(posedge clk);
    if ($countones(slot_out) > 2) fail($sformatf("%0d slots not returned", $countones(slot_out)));

    $display("tb_fabric_rx: headers %0d ACKs %0d CRC %0d malformed %0d bad destination %0d",
             resolved[int'(O_HDR)], resolved[int'(O_ACK)], resolved[int'(O_CRC)],
             resolved[int'(O_MALFORMED)], resolved[int'(O_BAD_DST)]);
    $display("tb_fabric_rx: dropped for resources %0d", resolved[int'(O_DROP)]);
    if (errors == 0) begin
      $display("TEST PASSED tb_fabric_rx");
    end else begin
      $display("TEST FAILED tb_fabric_rx: %0d errors", errors);
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [30:0] control_bits;

  assign control_bits = {
      hdr0.valid,
      hdr0.ready,
      hdr1.valid,
      hdr1.ready,
      ack_rx0.valid,
      ack_rx1.valid,
      stage0.hw_valid,
      stage0.hw_ready,
      stage0.slot_valid,
      stage0.free_valid,
      stage0.free_ready,
      stage1.hw_valid,
      stage1.hw_ready,
      stage1.slot_valid,
      stage1.free_valid,
      stage1.free_ready,
      evt0.evt.valid,
      evt1.evt.valid,
      check0.fatal,
      check1.fatal,
      buffer.req_valid,
      buffer.req_ready,
      buffer.rsp_valid,
      slot.alloc_valid,
      slot.alloc_ready,
      slot.free_valid,
      tvalid,
      tready,
      halt
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
