// Read response models and tests of the transmit testbench

// Buffer model: 32 slots of 16 words shared by both drain ports
logic [MemDataWidth-1:0] slot_mem[NumSlots][WordsPerSlot];
bit slot_busy[NumSlots];
int slots_used;
int buf_ready_percent;
int slot_frees;
logic rd_valid[2][BufReadLatency];
logic [MemDataWidth-1:0] rd_data[2][BufReadLatency];
logic rd_flip[2][BufReadLatency];
int flip_reads;  // port 0 reads whose byte 0 parity is flipped

function automatic int fatal_total();
  return fatal_seen[0] + fatal_seen[1] + fatal_seen[2];
endfunction

// Responses issued: payload bytes, node and request ID by their address field
byte unsigned rsp_payload[logic [31:0]][$];
logic [NodeWidth-1:0] rsp_node[logic [31:0]];
logic [31:0] rsp_of_entry[2][TxEntries];
bit rsp_entry_known[2][TxEntries];
logic [31:0] rsp_first_tag[logic [31:0]];
bit [1:0] rsp_ports[logic [31:0]];
int rsp_id;
typedef byte unsigned payload_q[$];
payload_q rsp_old_payload[logic [31:0]][$];
logic [31:0] rsp_release_order[$];
int rsp_packets_seen;
int taken_credits[2];

// Replay model
typedef struct {
  int due;
  logic port;
  logic [TxEntryWidth-1:0] entry;
  logic err;
  logic [SlotWidth-1:0] slot;
} replay_done_t;
replay_done_t replay_pending[$];
int replay_mode;  // 0: good data, 1: error verdict
int replay_delay;
int replays_asked;
int replays_err;

function automatic logic [31:0] rsp_key(input logic [31:0] addr);
  return addr & ~(32'd1 << RspErrBit);
endfunction

function automatic bit is_slot_rsp(input pkt_hdr_t hdr);
  return (hdr.ptype == PKT_READ_RSP) && rsp_node.exists(rsp_key(hdr.addr));
endfunction

// Fill a slot with new random data and note it as the response's payload
function automatic void fill_slot(input logic [SlotWidth-1:0] slot, input logic [31:0] key,
                                  input int len);
  if (rsp_payload.exists(key) && rsp_payload[key].size() != 0) begin
    rsp_old_payload[key].push_back(rsp_payload[key]);
  end
  rsp_payload[key].delete();
  for (int w = 0; w < int'(WordsPerSlot); w++) begin
    for (int b = 0; b < int'(MemStrbWidth); b++) begin
      slot_mem[slot][w][8*b+:8] = 8'($urandom());
      if (w * int'(MemStrbWidth) + b < len) rsp_payload[key].push_back(slot_mem[slot][w][8*b+:8]);
    end
  end
endfunction

function automatic logic [PioDataWidth-1:0] first_bytes(input logic [31:0] key);
  logic [PioDataWidth-1:0] value;
  value = '0;
  for (int i = 0; i < 8 && i < rsp_payload[key].size(); i++) value[8*i+:8] = rsp_payload[key][i];
  return value;
endfunction

function automatic int free_slot_pick();
  int picks[$];
  for (int s = 0; s < int'(NumSlots); s++) if (!slot_busy[s]) picks.push_back(s);
  if (picks.size() == 0) return -1;
  return picks[$urandom_range(0, picks.size()-1)];
endfunction

// Check the payload of a response taken from a slot
function automatic void check_rsp_payload(input int port, input pkt_hdr_t hdr,
                                          input byte unsigned bytes[MaxPacketBytes]);
  logic [31:0] key;
  key = rsp_key(hdr.addr);
  rsp_packets_seen++;
  rsp_ports[key] |= 2'(1 << port);
  rsp_of_entry[hdr.tag[TagPortBit]][hdr.tag[TxEntryWidth-1:0]] = key;
  rsp_entry_known[hdr.tag[TagPortBit]][hdr.tag[TxEntryWidth-1:0]] = 1'b1;
  if (!rsp_first_tag.exists(key)) begin
    rsp_first_tag[key] = 32'(hdr.tag);
  end else if (rsp_first_tag[key] != 32'(hdr.tag)) begin
    fail_check($sformatf(
               "port %0d: response %08h resent with tag %0h, first %0h",
               port,
               key,
               hdr.tag,
               rsp_first_tag[key]
               ));
  end
  if (hdr.addr[RspErrBit]) begin
    if (hdr.len != 0) fail_check($sformatf("port %0d: error response with length", port));
    return;
  end
  if (int'(hdr.len) != rsp_payload[key].size()) begin
    fail_check(
        $sformatf(
        "port %0d: response %08h len %0d, expected %0d", port, key, hdr.len, rsp_payload[key].size()
        ));
    return;
  end
  // A copy that left a stalled link late carries the data of its first fetch
  if (rsp_old_payload.exists(key)) begin
    foreach (rsp_old_payload[key][v]) begin
      bit same;
      same = (rsp_old_payload[key][v].size() == int'(hdr.len));
      for (int i = 0; i < int'(hdr.len) && same; i++) begin
        if (bytes[HeaderBytes+i] != rsp_old_payload[key][v][i]) same = 1'b0;
      end
      if (same) return;
    end
  end
  for (int i = 0; i < int'(hdr.len); i++) begin
    if (bytes[HeaderBytes+i] != rsp_payload[key][i]) begin
      fail_check($sformatf(
                 "port %0d: response %08h byte %0d is %02h, expected %02h",
                 port,
                 key,
                 i,
                 bytes[HeaderBytes+i],
                 rsp_payload[key][i]
                 ));
      return;
    end
  end
endfunction

// Learn the table entry of each response from its allocation result
always @(posedge clk) begin
  logic [31:0] key;
  if (rst_n && rsp_req.done_valid && rsp_release_order.size() != 0) begin
    key = rsp_release_order.pop_front();
    rsp_of_entry[rsp_req.done_tag[TagPortBit]][rsp_req.done_tag[TxEntryWidth-1:0]] = key;
    rsp_entry_known[rsp_req.done_tag[TagPortBit]][rsp_req.done_tag[TxEntryWidth-1:0]] = 1'b1;
  end
end

// Drain ports: ready at random, data BufReadLatency cycles after the handshake. A test can hold
// port 0's slot reads.
bit drain0_held;

always @(negedge clk) begin
  drain0.req_ready  <= !drain0_held && ($urandom_range(1, 100) <= buf_ready_percent);
  drain1.req_ready  <= ($urandom_range(1, 100) <= buf_ready_percent);
  replay0.req_ready <= 1'b1;
  replay1.req_ready <= 1'b1;
end

always @(posedge clk) begin
  logic [SlotWidth-1:0] slot;
  logic [WordIndexWidth-1:0] word;
  if (!rst_n) begin
    for (int p = 0; p < 2; p++)
    for (int k = 0; k < int'(BufReadLatency); k++) rd_valid[p][k] <= 1'b0;
  end else begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 1; k < int'(BufReadLatency); k++) begin
        rd_valid[p][k] <= rd_valid[p][k-1];
        rd_data[p][k]  <= rd_data[p][k-1];
        rd_flip[p][k]  <= rd_flip[p][k-1];
      end
    end
    rd_valid[0][0] <= drain0.req_valid && drain0.req_ready;
    rd_valid[1][0] <= drain1.req_valid && drain1.req_ready;
    rd_flip[0][0]  <= (flip_reads > 0);
    rd_flip[1][0]  <= 1'b0;
    if (drain0.req_valid && drain0.req_ready && flip_reads > 0) flip_reads--;
    {slot, word} = drain0.req_addr;
    rd_data[0][0] <= slot_mem[slot][word];
    if (drain0.req_valid && drain0.req_ready && (!slot_busy[slot] || drain0.req_write)) begin
      fail_check($sformatf("port 0 drain reads slot %0d, which is not in use", slot));
    end
    {slot, word} = drain1.req_addr;
    rd_data[1][0] <= slot_mem[slot][word];
    if (drain1.req_valid && drain1.req_ready && (!slot_busy[slot] || drain1.req_write)) begin
      fail_check($sformatf("port 1 drain reads slot %0d, which is not in use", slot));
    end

    // Slot frees
    if (slot0.free_valid) release_slot(0, slot0.free_slot);
    if (slot1.free_valid) release_slot(1, slot1.free_slot);
  end
end

assign drain0.rsp_valid = rd_valid[0][BufReadLatency-1];
assign drain0.rsp_rdata = rd_data[0][BufReadLatency-1];
assign drain0.rsp_rpar = byte_parity256(
    drain0.rsp_rdata
) ^ MemStrbWidth'(rd_flip[0][BufReadLatency-1]);
assign drain0.rsp_corrected = 1'b0;
assign drain0.rsp_uncorrectable = 1'b0;
assign drain1.rsp_valid = rd_valid[1][BufReadLatency-1];
assign drain1.rsp_rdata = rd_data[1][BufReadLatency-1];
assign drain1.rsp_rpar = byte_parity256(drain1.rsp_rdata);
assign drain1.rsp_corrected = 1'b0;
assign drain1.rsp_uncorrectable = 1'b0;
assign slot0.alloc_valid = 1'b0;
assign slot0.alloc_slot = '0;
assign slot1.alloc_valid = 1'b0;
assign slot1.alloc_slot = '0;

function automatic void release_slot(input int port, input logic [SlotWidth-1:0] slot);
  if (!slot_busy[slot]) begin
    fail_check($sformatf("port %0d frees slot %0d, which is not in use", port, slot));
    return;
  end
  slot_busy[slot] = 1'b0;
  slots_used--;
  slot_frees++;
endfunction

// Replay requests: answer after a delay with a new slot or an error verdict
always @(posedge clk) begin
  if (rst_n) begin
    if (replay0.req_valid && replay0.req_ready)
      take_replay(0, replay0.req_port, replay0.req_entry, replay0.req_len);
    if (replay1.req_valid && replay1.req_ready)
      take_replay(1, replay1.req_port, replay1.req_entry, replay1.req_len);
  end
end

function automatic void take_replay(input int port, input logic req_port,
                                    input logic [TxEntryWidth-1:0] entry,
                                    input logic [LenWidth-1:0] len);
  replay_done_t done;
  logic [31:0] key;
  int slot;
  replays_asked++;
  if (int'(req_port) != port)
    fail_check($sformatf("replay of port %0d names port %0d", port, req_port));
  if (!rsp_entry_known[port][entry]) begin
    fail_check($sformatf("replay of port %0d entry %0d, no response seen", port, entry));
    return;
  end
  key = rsp_of_entry[port][entry];
  if (int'(len) != rsp_payload[key].size() && !(replay_mode == 1)) begin
    fail_check($sformatf("replay length %0d, response has %0d", len, rsp_payload[key].size()));
  end
  done.due = cycle + replay_delay;
  done.port = 1'(port);
  done.entry = entry;
  slot = free_slot_pick();
  done.err = (replay_mode == 1) || (slot < 0);
  done.slot = '0;
  if (!done.err) begin
    done.slot = SlotWidth'(slot);
    slot_busy[slot] = 1'b1;
    slots_used++;
    fill_slot(done.slot, key, int'(len));
    for (int i = 0; i < issued[rsp_node[key]].size() && !rsp_delivered.exists(key); i++) begin
      if (issued[rsp_node[key]][i].addr == key) issued[rsp_node[key]][i].data = first_bytes(key);
    end
  end else begin
    replays_err++;
    for (int i = 0; i < issued[rsp_node[key]].size() && !rsp_delivered.exists(key); i++) begin
      if (issued[rsp_node[key]][i].addr == key) begin
        issued[rsp_node[key]][i].addr = key | (32'd1 << RspErrBit);
        issued[rsp_node[key]][i].len  = '0;
        issued[rsp_node[key]][i].data = '0;
      end
    end
  end
  replay_pending.push_back(done);
endfunction

always @(negedge clk) begin
  int pick;
  pick = -1;
  foreach (replay_pending[i]) begin
    if (pick < 0 && replay_pending[i].due <= cycle) pick = i;
  end
  replay0.done_valid <= 1'b0;
  replay1.done_valid <= 1'b0;
  if (pick >= 0) begin
    replay0.done_valid <= 1'b1;
    replay0.done_port  <= replay_pending[pick].port;
    replay0.done_entry <= replay_pending[pick].entry;
    replay0.done_err   <= replay_pending[pick].err;
    replay0.done_slot  <= replay_pending[pick].slot;
    replay1.done_valid <= 1'b1;
    replay1.done_port  <= replay_pending[pick].port;
    replay1.done_entry <= replay_pending[pick].entry;
    replay1.done_err   <= replay_pending[pick].err;
    replay1.done_slot  <= replay_pending[pick].slot;
    replay_pending.delete(pick);
  end
end

// Reservations never exceed the entries outside the PIO reserve
always @(posedge clk) begin
  if (rst_n) begin
    if (credit0.avail && u_tx0.u_table.free_count_q <= TxPioReserved + u_tx0.u_credit.reserved_q)
      fail_check("port 0 offers a credit it cannot keep");
    if (credit1.avail && u_tx1.u_table.free_count_q <= TxPioReserved + u_tx1.u_credit.reserved_q)
      fail_check("port 1 offers a credit it cannot keep");
    if (u_tx0.u_table.free_count_q < u_tx0.u_credit.reserved_q ||
          u_tx1.u_table.free_count_q < u_tx1.u_credit.reserved_q)
      fail_check("reservations exceed the free entries");
  end
end

initial begin
  buf_ready_percent = 100;
  flip_reads = 0;
  replay_mode = 0;
  replay_delay = 40;
  credit0.take = 1'b0;
  credit1.take = 1'b0;
  replay0.done_valid = 1'b0;
  replay1.done_valid = 1'b0;
  rsp_id = 1;
end

// Take a credit as acceptance would
task automatic take_credit(input int port);
  @(negedge clk);
  while (!(port == 0 ? credit0.avail : credit1.avail)) @(negedge clk);
  if (port == 0) credit0.take <= 1'b1;
  else credit1.take <= 1'b1;
  @(negedge clk);
  credit0.take <= 1'b0;
  credit1.take <= 1'b0;
  taken_credits[port]++;
endtask

// Release a response from a new slot to the transmitter holding its credit
task automatic issue_rsp(input logic [NodeWidth-1:0] node, input int len, input int port,
                         input bit expect_delivery = 1'b1, input bit with_credit = 1'b1);
  op_t op;
  logic [31:0] key;
  int slot;
  if (with_credit) take_credit(port);
  slot = free_slot_pick();
  while (slot < 0) begin
    @(posedge clk);
    slot = free_slot_pick();
  end
  slot_busy[slot] = 1'b1;
  slots_used++;
  key = {1'b0, 9'd0, 6'($urandom()), 16'(rsp_id)};
  rsp_id++;
  rsp_node[key] = node;
  fill_slot(SlotWidth'(slot), key, len);
  op.ptype = PKT_READ_RSP;
  op.addr  = key;
  op.len   = LenWidth'(len);
  op.data  = first_bytes(key);
  @(negedge clk);
  rsp_req.valid <= 1'b1;
  rsp_req.pio <= 1'b0;
  rsp_req.port <= 1'(port);
  rsp_req.req <= '{
      ptype: PKT_READ_RSP,
      dst: node,
      addr: key,
      len: op.len,
      data: {24'd0, 40'($urandom()) << 5},
      has_slot: 1'b1,
      slot: SlotWidth'(slot)
  };
  @(posedge clk);
  while (!rsp_req.ready) @(posedge clk);
  rsp_req.valid <= 1'b0;
  rsp_req.req.has_slot <= 1'b0;
  rsp_release_order.push_back(key);
  accepted_reqs++;
  if (expect_delivery) issued[int'(node)].push_back(op);
endtask

// Take credits of one port as fast as it offers them
task automatic take_credits(input int port, input int count);
  int taken;
  taken = 0;
  while (taken < count) begin
    @(negedge clk);
    if (port == 0) credit0.take <= credit0.avail;
    else credit1.take <= credit1.avail;
    @(posedge clk);
    if (port == 0 ? (credit0.take && credit0.avail) : (credit1.take && credit1.avail)) begin
      taken++;
      taken_credits[port]++;
    end
    if (taken == count) begin
      @(negedge clk);
      if (port == 0) credit0.take <= 1'b0;
      else credit1.take <= 1'b0;
    end
  end
endtask

// Release responses alternately to both ports, a new request in the cycle after each is
// taken, each once its port's credit has been taken
task automatic issue_rsp_stream(input int count, input int len);
  int sent[2];
  sent = '{0, 0};
  fork
    take_credits(0, count);
    take_credits(1, count);
    for (int i = 0; i < 2 * count; i++) begin
      int port;
      int slot;
      logic [NodeWidth-1:0] node;
      logic [31:0] key;
      op_t op;
      port = i % 2;
      node = 8'(8'h40 + (i % 4));
      while (taken_credits[port] <= sent[port]) @(posedge clk);
      slot = free_slot_pick();
      while (slot < 0) begin
        @(posedge clk);
        slot = free_slot_pick();
      end
      slot_busy[slot] = 1'b1;
      slots_used++;
      key = {1'b0, 9'd0, 6'($urandom()), 16'(rsp_id)};
      rsp_id++;
      rsp_node[key] = node;
      fill_slot(SlotWidth'(slot), key, len);
      op.ptype = PKT_READ_RSP;
      op.addr  = key;
      op.len   = LenWidth'(len);
      op.data  = first_bytes(key);
      rsp_req.valid <= 1'b1;
      rsp_req.pio <= 1'b0;
      rsp_req.port <= 1'(port);
      rsp_req.req <= '{
          ptype: PKT_READ_RSP,
          dst: node,
          addr: key,
          len: op.len,
          data: {24'd0, 40'($urandom()) << 5},
          has_slot: 1'b1,
          slot: SlotWidth'(slot)
      };
      @(posedge clk);
      while (!rsp_req.ready) @(posedge clk);
      sent[port]++;
      rsp_release_order.push_back(key);
      accepted_reqs++;
      issued[int'(node)].push_back(op);
    end
  join
  rsp_req.valid <= 1'b0;
  rsp_req.req.has_slot <= 1'b0;
endtask

// Wait until every slot is back and no reservation is left
task automatic check_read_idle(input string what);
  if (slots_used != 0) fail_check($sformatf("%s: %0d slots still in use", what, slots_used));
  if (u_tx0.u_credit.reserved_q != 0 || u_tx1.u_credit.reserved_q != 0) begin
    fail_check($sformatf(
               "%s: reservations left (%0d, %0d)",
               what,
               u_tx0.u_credit.reserved_q,
               u_tx1.u_credit.reserved_q
               ));
  end
  if (replay_pending.size() != 0) fail_check($sformatf("%s: replays still pending", what));
endtask

// Warm up destinations so that their sync packets are acknowledged
task automatic sync_nodes(input int first, input int count);
  for (int n = first; n < first + count; n++) issue(1'b1, PKT_WRITE, 8'(n), 1);
  drain();
endtask

task automatic test_read_mixed(input int count); /*verilator no_inline_task*/
  $display("read: %0d responses of 1 to 512 bytes among PIO packets, on both ports", count);
  sync_nodes(8'h30, 8);
  fork
    begin
      for (int i = 0; i < count; i++) begin
        logic [NodeWidth-1:0] node;
        int kind;
        node = 8'($urandom_range(8'h30, 8'h37));
        kind = $urandom_range(0, 9);
        if (kind < 6) begin
          issue_rsp(node, $urandom_range(1, 512), node[0]);
        end else if (kind < 8) begin
          issue(1'b1, PKT_WRITE, node, $urandom_range(1, 8));
        end else begin
          issue(1'b1, PKT_READ_REQ, node, 8);
        end
      end
    end
    begin
      for (int i = 0; i < count / 8; i++) begin
        request_ack($urandom_range(0, 1));
        repeat ($urandom_range(0, 40)) @(posedge clk);
      end
    end
  join
  drain();
  $display("read: %0d responses seen, %0d slots freed", rsp_packets_seen, slot_frees);
  check_read_idle("read");
endtask

task automatic test_read_rate(input int count, input int len = 512); /*verilator no_inline_task*/
  int first_beat[2];
  int last_beat[2];
  int beats[2];
  int idle[2];
  int packets[2];
  int packet_beats;
  packet_beats = (HeaderBytes + len + FabDataWidth / 8 - 1) / (FabDataWidth / 8);
  $display("read_rate: %0d responses of %0d bytes on each port, tready high", count, len);
  sync_nodes(8'h40, 4);
  first_beat = '{-1, -1};
  last_beat = '{0, 0};
  beats = '{0, 0};
  idle = '{0, 0};
  packets = '{0, 0};
  fork
    begin
      if (len == MaxPayloadBytes) begin
        for (int i = 0; i < 2 * count; i++) issue_rsp(8'(8'h40 + (i % 4)), len, i % 2);
      end else begin
        issue_rsp_stream(count, len);
      end
    end
    begin
      while (packets[0] < count || packets[1] < count) begin
        @(posedge clk);
        for (int p = 0; p < 2; p++) begin
          if (packets[p] < count) begin
            if (tvalid[p] && tready[p]) begin
              if (first_beat[p] < 0) first_beat[p] = cycle;
              beats[p]++;
              last_beat[p] = cycle;
              if (tlast[p]) packets[p]++;
            end else if (first_beat[p] >= 0) begin
              idle[p]++;
            end
          end
        end
      end
    end
  join
  for (int p = 0; p < 2; p++) begin
    $display(
        "read_rate: port %0d: %0d beats in %0d cycles, %0d idle, %0.3f beats per cycle, %0.1f payload bytes per cycle",
        p, beats[p], last_beat[p] - first_beat[p] + 1, idle[p],
        real'(beats[p]) / real'(last_beat[p] - first_beat[p] + 1),
        real'(len) * count / real'(last_beat[p] - first_beat[p] + 1));
    if (beats[p] != packet_beats * count) fail_check($sformatf("port %0d: %0d beats", p, beats[p]));

    // Only full-size responses must leave back to back; shorter ones are measured
    if (len == MaxPayloadBytes && idle[p] != 0)
      fail_check($sformatf("port %0d: %0d idle cycles between responses", p, idle[p]));
  end
  drain();
  check_read_idle("read_rate");
endtask

task automatic test_read_pio(); /*verilator no_inline_task*/
  int pio_fire;
  int pio_beat;
  int beats;
  bit in_packet;
  $display("read_pio: a PIO packet goes first at the end of the response in progress");
  sync_nodes(8'h50, 4);
  wire_order[0].delete();
  fork
    for (int i = 0; i < 4; i++) issue_rsp(8'h50, 512, 0);
  join_none
  wait (tvalid[0]);
  repeat (10) @(posedge clk);
  issue(1'b1, PKT_WRITE, 8'h52, 8);
  pio_fire = cycle;
  beats = 0;
  pio_beat = -1;
  in_packet = 1'b1;
  while (pio_beat < 0) begin
    @(posedge clk);
    if (tvalid[0] && tready[0]) begin
      beats++;
      if (!in_packet && tdata[0][18:16] == 3'(PKT_WRITE) && tdata[0][7:0] == 8'h52)
        pio_beat = cycle;
      in_packet = !tlast[0];
    end
  end
  $display("read_pio: PIO packet on the link %0d cycles after its request, %0d beats later",
           pio_beat - pio_fire, beats);
  wait fork;
  drain();
  if (wire_order[0].size() < 2 || wire_order[0][1] != PKT_WRITE) begin
    fail_check("PIO packet not first at the response boundary");
  end
  if (beats > 34 + 1) fail_check($sformatf("PIO packet waited %0d beats", beats));

  $display("read_pio: a PIO packet to the requester stays behind its older response");
  wire_order[0].delete();
  fork
    for (int i = 0; i < 3; i++) issue_rsp(8'h50, 256, 0);
  join_none
  wait (tvalid[0]);
  issue(1'b1, PKT_WRITE, 8'h50, 4);
  wait fork;
  drain();
  check_read_idle("read_pio");
endtask

// A PIO packet to a node with no response queued must not wait for one that has, nor for several
task automatic test_read_pio_other(input int held = 1); /*verilator no_inline_task*/
  int pio_fire;
  int pio_beat;
  int beats;
  bit in_packet;
  $display("read_pio_other: a PIO packet to another node passes %0d held behind a response", held);
  sync_nodes(8'h54, 4);
  wire_order[0].delete();
  fork
    for (int i = 0; i < 3; i++) issue_rsp(8'h54, 512, 0);
  join_none
  wait (tvalid[0]);
  repeat (10) @(posedge clk);
  for (int i = 0; i < held; i++) issue(1'b1, PKT_WRITE, 8'h54, 4);
  issue(1'b1, PKT_WRITE, 8'h56, 8);
  pio_fire = cycle;
  beats = 0;
  pio_beat = -1;
  in_packet = 1'b1;
  while (pio_beat < 0) begin
    @(posedge clk);
    if (tvalid[0] && tready[0]) begin
      beats++;
      if (!in_packet && tdata[0][18:16] == 3'(PKT_WRITE) && tdata[0][7:0] == 8'h56)
        pio_beat = cycle;
      in_packet = !tlast[0];
    end
  end
  $display("read_pio_other: PIO packet to node 56 on the link %0d cycles after its request, %0d beats later",
           pio_beat - pio_fire, beats);
  wait fork;
  drain();
  if (beats > 34 + 1) fail_check($sformatf("PIO packet to another node waited %0d beats", beats));
  check_read_idle("read_pio_other");
endtask

task automatic test_read_replay(); /*verilator no_inline_task*/
  int replays;
  int retries;
  int first;
  int stale;
  $display("read_replay: a lost response is fetched again and resent with its seq and tag");
  sync_nodes(8'h60, 2);
  replays = replays_asked;
  retries = events(EVT_RETRY);
  replay_mode = 0;
  drop_packets[8'h60] = 1;
  issue_rsp(8'h60, 300, 0);
  drain();
  if (replays_asked - replays != 1) fail_check("good verdict: no replay asked");
  if (events(EVT_RETRY) - retries != 1) fail_check("good verdict: resend not counted");

  $display("read_replay: a late ACK during the replay retires it");
  replay_delay = 600;
  first = next_seq_of(8'h60);
  replays = replays_asked;
  stale = events(EVT_STALE_ACK);
  hold_acks = 1'b1;
  issue_rsp(8'h60, 256, 0);
  while (replays_asked == replays) @(posedge clk);
  repeat (100) @(posedge clk);
  hold_acks = 1'b0;
  drain();
  replay_delay = 40;
  if (copies_of_seq(8'h60, first) != 1) begin
    fail_check($sformatf("response sent %0d times", copies_of_seq(8'h60, first)));
  end
  if (events(EVT_STALE_ACK) != stale) fail_check("late ACK counted as stale");

  $display("read_replay: an error verdict is sent as an error response without payload");
  replay_mode = 1;
  drop_packets[8'h61] = 1;
  issue_rsp(8'h61, 64, 1);
  drain();
  if (replays_err != 1) fail_check("error verdict not given");
  replay_mode = 0;

  $display("read_replay: a response lost on both ports fails over and is replayed each time");
  drop_packets[8'h60] = 3;
  replays = replays_asked;
  issue_rsp(8'h60, 512, 0);
  drain();
  if (replays_asked - replays != 3) begin
    fail_check($sformatf("%0d replays for three losses", replays_asked - replays));
  end
  node_command(NodeRebind, 8'h60, 1'b0);
  sync_nodes(8'h60, 1);
  check_read_idle("read_replay");
endtask

task automatic test_read_down(); /*verilator no_inline_task*/
  int down_before;
  int failed;
  int old_copies;
  $display("read_down: a destination goes down with responses queued");
  sync_nodes(8'h70, 2);
  force_status[8'h70] = ACK_DENIED;
  force_count[8'h70] = -1;
  down_before = events(EVT_DEST_DOWN);
  hold_acks = 1'b1;
  for (int i = 0; i < 6; i++) issue_rsp(8'h70, 128 * (i % 4 + 1), 0, 1'b0);
  repeat (50) @(posedge clk);
  hold_acks = 1'b0;
  repeat (200) @(posedge clk);
  for (int i = 0; i < 3; i++) issue_rsp(8'h70, 64, 0, 1'b0);
  drain();
  failed = events(EVT_DEST_DOWN) - down_before;
  $display("read_down: %0d destination down events for 9 responses", failed);
  if (failed != 9) fail_check($sformatf("%0d responses failed, expected 9", failed));
  check_read_idle("read_down");
  force_count[8'h70] = 0;
  node_command(NodeReset, 8'h70, 1'b0);

  $display("read_down: a destination is reset while its replays are pending");
  replay_delay = 600;
  drop_packets[8'h71] = -1;
  down_before = events(EVT_DEST_DOWN);
  for (int i = 0; i < 3; i++) issue_rsp(8'h71, 200, 1, 1'b0);
  while (replay_pending.size() == 0) @(posedge clk);
  repeat (100) @(posedge clk);
  forbid_node  = 8'h71;
  forbid_inc   = IncBase;
  forbid_after = cycle + 10;
  node_command(NodeReset, 8'h71, 1'b1);
  drain();
  failed = events(EVT_DEST_DOWN) - down_before;
  if (failed != 3) fail_check($sformatf("%0d responses failed at the reset, expected 3", failed));
  drop_packets[8'h71] = 0;
  replay_delay = 40;
  check_read_idle("read_down");
  issue_rsp(8'h71, 100, 1);
  drain();
  check_read_idle("read_down");

  // The first response is held at the stalled link with its slot being read, the second waits
  // in the response register, and both fail at the reset. The first has its beat valid on the
  // link, so the stream rules make it leave and the peer takes it.
  $display("read_down: a destination is reset with a response waiting for the drain");
  sync_nodes(8'h72, 1);
  down_before = events(EVT_DEST_DOWN);
  old_copies = copies_seen[0];
  ready_forced_low[0] = 1'b1;
  issue_rsp(8'h72, 512, 0);
  issue_rsp(8'h72, 512, 0, 1'b0);
  repeat (50) @(posedge clk);
  if (!u_tx0.u_table.u_sched.u_rsp.nr_valid_q) begin
    fail_check("second response not waiting for the drain");
  end
  node_command(NodeReset, 8'h72, 1'b0);
  repeat (20) @(posedge clk);
  if (slots_used != 1) begin
    fail_check($sformatf("%0d slots held after the reset, expected 1", slots_used));
  end
  ready_forced_low[0] = 1'b0;
  drain();
  failed = events(EVT_DEST_DOWN) - down_before;
  $display("read_down: %0d responses failed, %0d copies sent", failed, copies_seen[0] - old_copies);
  if (failed != 2) fail_check($sformatf("%0d responses failed at the reset, expected 2", failed));
  if (copies_seen[0] - old_copies != 1) fail_check("the waiting response was sent");
  check_read_idle("read_down");
endtask

// Responses that wait behind a write at a stalled link when their destination is reset. The
// first form has two responses of port 0's table, one with its slot read begun and one in the
// response register. In the second, port 1's table holds the response of a destination rebound
// to port 0, where it waits in the response register behind another node's response. Only the
// write, whose first beat is valid, and the other node's response may leave.
task automatic test_read_reset_waiting(); /*verilator no_inline_task*/
  int down_before;
  int failed;
  int waited;

  $display("read_reset_waiting: own responses wait behind a write when their node is reset");
  sync_nodes(8'h7a, 5);
  down_before = events(EVT_DEST_DOWN);
  ready_forced_low[0] = 1'b1;
  issue(1'b1, PKT_WRITE, 8'h7c, 8);
  waited = 0;
  while (!tvalid[0] && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  if (!tvalid[0]) fail_check("write not valid on port 0");
  issue_rsp(8'h7a, 512, 0, 1'b0);
  issue_rsp(8'h7a, 512, 0, 1'b0);
  repeat (100) @(posedge clk);
  if (!u_tx0.u_table.u_sched.u_rsp.cp_valid_q || !u_tx0.u_table.u_sched.u_rsp.nr_valid_q) begin
    fail_check("responses not waiting in the copy and response registers");
  end
  node_command(NodeReset, 8'h7a, 1'b0);
  forbid_node  = 8'h7a;
  forbid_inc   = IncBase;
  forbid_after = cycle + 10;
  repeat (30) @(posedge clk);
  $display("read_reset_waiting: port 0 resumes");
  ready_forced_low[0] = 1'b0;
  drain();
  failed = events(EVT_DEST_DOWN) - down_before;
  $display("read_reset_waiting: %0d responses failed", failed);
  if (failed != 2) fail_check($sformatf("%0d responses failed at the reset, expected 2", failed));
  check_read_idle("read_reset_waiting");
  forbid_node = -1;

  $display("read_reset_waiting: a response of port 1 waits on port 0 when its node is reset");
  sync_nodes(8'h7b, 1);
  node_command(NodeRebind, 8'h7b, 1'b0);
  repeat (10) @(posedge clk);
  down_before = events(EVT_DEST_DOWN);
  ready_forced_low[0] = 1'b1;
  issue(1'b1, PKT_WRITE, 8'h7c, 8);
  waited = 0;
  while (!tvalid[0] && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  if (!tvalid[0]) fail_check("write not valid on port 0");
  issue_rsp(8'h7e, 512, 0);
  issue_rsp(8'h7b, 512, 1, 1'b0);
  waited = 0;
  while (!(u_tx0.u_table.u_sched.u_rsp.nr_valid_q && !u_tx0.u_table.u_sched.u_rsp.nr_own_q) &&
         waited < 500) begin
    @(posedge clk);
    waited++;
  end
  if (!(u_tx0.u_table.u_sched.u_rsp.nr_valid_q && !u_tx0.u_table.u_sched.u_rsp.nr_own_q)) begin
    fail_check("port 1's response not waiting in port 0's response register");
  end
  node_command(NodeReset, 8'h7b, 1'b0);
  forbid_node  = 8'h7b;
  forbid_inc   = IncBase;
  forbid_after = cycle + 10;
  repeat (30) @(posedge clk);
  $display("read_reset_waiting: port 0 resumes");
  ready_forced_low[0] = 1'b0;
  drain();
  failed = events(EVT_DEST_DOWN) - down_before;
  $display("read_reset_waiting: %0d responses failed", failed);
  if (failed != 1) fail_check($sformatf("%0d responses failed at the reset, expected 1", failed));
  check_read_idle("read_reset_waiting");
  forbid_node = -1;
endtask

// Note the last cycle in which a first beat of the old incarnation of 7a, 7b or 74 became valid
// on either port, and the cycle in which the table took each reset
int old_start[logic [NodeWidth-1:0]];
int reset_taken[logic [NodeWidth-1:0]];
int old_inc[logic [NodeWidth-1:0]];
bit watch_starts;

task automatic watch_old_starts();
  bit in_packet[2];
  in_packet = '{0, 0};
  watch_starts = 1'b1;
  fork
    while (watch_starts) begin
      @(posedge clk);
      for (int p = 0; p < 2; p++) begin
        pkt_hdr_t hdr;
        hdr = pkt_hdr_t'(tdata[p][8*HeaderBytes-1:0]);
        if (tvalid[p] && !in_packet[p] && (hdr.ptype != PKT_ACK) && old_inc.exists(hdr.dst) &&
            (hdr.inc == old_inc[hdr.dst][IncWidth-1:0])) begin
          old_start[hdr.dst] = cycle;
        end
        if (tvalid[p]) in_packet[p] = !(tready[p] && tlast[p]);
      end
      if (sw_upd.valid && sw_upd.ready && (sw_upd.op == NodeReset)) reset_taken[sw_upd.node] = cycle;
    end
  join_none
endtask

// Check that no first beat of the node's old incarnation became valid after the first cycle in
// which BUSY reads 0, the cycle after the table took the command, and return how many cycles
// after that cycle the last one did
function automatic int check_old_starts(input string what, input logic [NodeWidth-1:0] node);
  int last;
  last = old_start.exists(node) ? old_start[node] - (reset_taken[node] + 1) : -1000000;
  if (last > 0) begin
    fail_check($sformatf("%s: first beat of %0h's old incarnation valid %0d cycles after BUSY cleared",
                         what, node, last));
  end
  return last;
endfunction

task automatic wait_cycles_for(input string what, ref bit reached, input int limit);
  int waited;
  waited = 0;
  while (!reached && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!reached) fail_check(what);
endtask

// A port stalls with a response of the other table scheduled behind a long response, two own
// responses wait with their slot read begun and in the response register, and a write waits in
// the port's queue register of the destination table. Each reset must stop the old packets on
// both ports at once, although the queue register does not move until the link does.
task automatic test_read_reset_stalled(); /*verilator no_inline_task*/
  int down_before;
  int failed;
  int waited;
  int last;
  int latest;
  int at_busy;
  int delivered_before;
  bit reached;

  $display("read_reset_stalled: a scheduled response of port 1 and own responses behind a stall");
  sync_nodes(8'h7a, 5);
  node_command(NodeRebind, 8'h7b, 1'b0);
  repeat (10) @(posedge clk);
  old_inc[8'h7a] = IncBase;
  old_inc[8'h7b] = IncBase;
  watch_old_starts();
  down_before = events(EVT_DEST_DOWN);

  // Stall port 0 once port 1's response to 7b is in port 0's CRC stages
  issue_rsp(8'h7c, 512, 0);
  issue_rsp(8'h7b, 64, 1, 1'b0);
  waited = 0;
  reached = 0;
  while (!reached && waited < 3000) begin
    @(negedge clk);
    for (int s = 0; s < 3; s++) begin
      if (u_tx0.u_gate.track_q[s] && (u_tx0.u_gate.dst_q[s] == 8'h7b)) reached = 1;
    end
    if (reached) ready_forced_low[0] = 1'b1;
    else waited++;
  end
  if (!reached) fail_check("response to 7b never scheduled on port 0");
  repeat (20) @(posedge clk);
  if (old_start.exists(8'h7b)) fail_check("response to 7b started before the reset");

  // Queue two own responses, then fill port 0's registers until a write waits in its queue
  // register of the destination table
  issue_rsp(8'h7a, 512, 0, 1'b0);
  issue_rsp(8'h7a, 512, 0, 1'b0);
  repeat (100) @(posedge clk);
  if (!u_tx0.u_table.u_sched.u_rsp.cp_valid_q || !u_tx0.u_table.u_sched.u_rsp.nr_valid_q) begin
    fail_check("responses to 7a not waiting in the copy and response registers");
  end
  waited = 0;
  while (!u_node.txq_reg_valid_q[0] && waited < 8) begin
    issue(1'b1, PKT_WRITE, 8'h7e, 8);
    repeat (4) @(posedge clk);
    waited++;
  end
  if (!u_node.txq_reg_valid_q[0]) fail_check("no write waiting in port 0's queue register");

  node_command(NodeReset, 8'h7b, 1'b0);
  repeat (5) @(posedge clk);
  fork
    node_command(NodeReset, 8'h7a, 1'b0);
  join_none
  repeat (20) @(posedge clk);
  if (!reset_taken.exists(8'h7a)) fail_check("reset of 7a not taken while port 0 stalls");
  if (!u_node.txq_reg_valid_q[0]) fail_check("queue register moved before the link resumed");
  repeat (30) @(posedge clk);
  $display("read_reset_stalled: port 0 resumes");
  ready_forced_low[0] = 1'b0;
  drain();
  failed = events(EVT_DEST_DOWN) - down_before;
  $display("read_reset_stalled: %0d responses failed", failed);
  if (failed != 3) fail_check($sformatf("%0d responses failed at the resets, expected 3", failed));
  check_read_idle("read_reset_stalled");
  void'(check_old_starts("read_reset_stalled", 8'h7a));
  void'(check_old_starts("read_reset_stalled", 8'h7b));

  $display("read_reset_stalled: a response of port 1 has its slot read begun on port 0");
  sync_nodes(8'h7b, 1);
  down_before = events(EVT_DEST_DOWN);
  ready_forced_low[0] = 1'b1;
  issue(1'b1, PKT_WRITE, 8'h7c, 8);
  waited = 0;
  while (!tvalid[0] && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  if (!tvalid[0]) fail_check("write not valid on port 0");
  issue_rsp(8'h7b, 512, 1, 1'b0);
  repeat (100) @(posedge clk);
  if (!u_tx0.u_table.u_sched.u_rsp.cp_valid_q || u_tx0.u_table.u_sched.u_rsp.cp_own_q) begin
    fail_check("port 1's response not waiting in port 0's copy register");
  end
  old_inc[8'h7b] = IncBase + 1;
  old_start.delete(8'h7b);
  node_command(NodeReset, 8'h7b, 1'b0);
  repeat (30) @(posedge clk);
  ready_forced_low[0] = 1'b0;
  drain();
  failed = events(EVT_DEST_DOWN) - down_before;
  $display("read_reset_stalled: %0d responses failed", failed);
  if (failed != 1) fail_check($sformatf("%0d responses failed at the reset, expected 1", failed));
  check_read_idle("read_reset_stalled");
  void'(check_old_starts("read_reset_stalled", 8'h7b));

  // Reset 74 at random points of a stream of responses on a running link, and find the latest
  // first beat of the old incarnation
  $display("read_reset_stalled: 40 resets of 74 in a stream of responses");
  latest = -1000000;
  at_busy = 0;
  for (int round = 0; round < 40; round++) begin
    sync_nodes(8'h74, 1);
    old_inc[8'h74] = IncBase + round;
    old_start.delete(8'h74);
    delivered_before = delivered[8'h74].size();
    down_before = events(EVT_DEST_DOWN);
    fork
      for (int i = 0; i < 6; i++) issue_rsp(8'h74, $urandom_range(16, 512), 0, 1'b0);
      begin
        repeat ($urandom_range(40, 160)) @(posedge clk);
        node_command(NodeReset, 8'h74, 1'b0);
      end
    join
    drain();
    // A response delivered before the reset but not yet acknowledged is also counted as failed
    failed = events(EVT_DEST_DOWN) - down_before;
    if ((delivered[8'h74].size() - delivered_before > 6) ||
        (delivered[8'h74].size() - delivered_before + failed < 6)) begin
      fail_check($sformatf("round %0d: %0d responses delivered and %0d failed of 6", round,
                           delivered[8'h74].size() - delivered_before, failed));
    end
    last = check_old_starts("read_reset_stalled", 8'h74);
    if (last > latest) latest = last;
    if (last == 0) at_busy++;
  end
  check_read_idle("read_reset_stalled");

  // Only the sync writes to 74 are in the delivery check, which compares them in order
  while (delivered[8'h74].size() != 0) void'(delivered[8'h74].pop_back());
  foreach (issued[8'h74][i]) delivered[8'h74].push_back(issued[8'h74][i]);
  $display("read_reset_stalled: latest old first beat %0d cycles after BUSY cleared, %0d rounds at 0",
           latest, at_busy);
  watch_starts = 1'b0;
endtask

task automatic test_read_reset(); /*verilator no_inline_task*/
  bit in_reset_busy;
  $display("read_reset: hub reset with responses in flight on both ports");
  sync_nodes(8'h48, 2);
  fork
    for (int i = 0; i < 20; i++) issue_rsp(8'(8'h48 + (i % 2)), 512, i % 2);
  join_none
  repeat (150) @(posedge clk);
  disable fork;

  // Present a transfer on every new input while reset is low
  @(negedge clk);
  rst_n <= 1'b0;
  cfg.inc_base <= IncBase + 8'h10;
  rsp_req.valid <= 1'b1;
  credit0.take <= 1'b1;
  credit1.take <= 1'b1;
  in_reset_busy = 1'b0;
  repeat (6) begin
    @(negedge clk);
    if (rsp_req.ready || credit0.avail || credit1.avail || replay0.req_valid ||
        replay1.req_valid || drain0.req_valid || drain1.req_valid || slot0.free_valid ||
        slot1.free_valid)
      in_reset_busy = 1'b1;
  end
  if (in_reset_busy) fail_check("read path active in reset");

  // Forget what was in flight, the buffer included
  issued.delete();
  delivered.delete();
  pending.delete();
  dones.delete();
  pio_taken = 0;
  rx_bytes[0].delete();
  rx_bytes[1].delete();
  rx_beats = '{0, 0};
  replay_pending.delete();
  rsp_release_order.delete();
  for (int s = 0; s < int'(NumSlots); s++) slot_busy[s] = 1'b0;
  slots_used = 0;

  // Take a credit in the first cycle after reset, then send its response
  @(negedge clk);
  rsp_req.valid <= 1'b0;
  credit1.take <= 1'b0;
  rst_n <= 1'b1;
  @(posedge clk);
  if (!credit0.avail) fail_check("no credit in the first cycle after reset");
  @(negedge clk);
  credit0.take <= 1'b0;
  if (u_tx0.u_credit.reserved_q != 1) fail_check("credit taken in the first cycle not counted");
  issue_rsp(8'h48, 200, 0, 1'b1, 1'b0);
  issue_rsp(8'h49, 300, 1);
  drain();
  check_read_idle("read_reset");
endtask

// Responses released after a link stall leave on the other port
task automatic test_read_stall(); /*verilator no_inline_task*/
  int start1;
  int waited;
  $display("read_stall: port 0 stalls, its later responses leave on port 1");
  sync_nodes(8'h2a, 1);
  start1 = packets_seen[1];
  ready_forced_low[0] = 1'b1;
  issue(1'b1, PKT_WRITE, 8'h2a, 8);
  waited = 0;
  while (events(
      EVT_LINK_STALL
  ) == 0 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (events(EVT_LINK_STALL) != 1) fail_check("no link stall event");
  for (int i = 0; i < 3; i++) issue_rsp(8'h2a, 100 * (i + 1), 0);
  waited = 0;
  while (packets_seen[1] - start1 < 4 && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  $display("read_stall: %0d new packets on port 1 while port 0 is stalled",
           packets_seen[1] - start1);
  if (packets_seen[1] - start1 != 4) fail_check("responses not sent on port 1");
  $display("read_stall: port 0 resumes");
  ready_forced_low[0] = 1'b0;
  drain();
  check_read_idle("read_stall");
endtask

// Responses already on their way to a stalled link are replayed on the other port
task automatic test_read_stall_drain(); /*verilator no_inline_task*/
  int start1;
  int waited;
  $display("read_stall_drain: responses held at a stalled link are replayed on port 1");
  sync_nodes(8'h2c, 1);
  start1 = packets_seen[1];
  ready_forced_low[0] = 1'b1;
  issue_rsp(8'h2c, 64, 0);
  issue_rsp(8'h2c, 512, 0);
  waited = 0;
  while (packets_seen[1] - start1 < 2 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  $display("read_stall_drain: %0d responses on port 1 after %0d cycles, %0d replays",
           packets_seen[1] - start1, waited, replays_asked);
  if (events(EVT_LINK_STALL) != 1) fail_check("no link stall event");
  if (packets_seen[1] - start1 != 2) fail_check("held responses not replayed on port 1");
  $display("read_stall_drain: port 0 resumes");
  ready_forced_low[0] = 1'b0;
  drain();
  check_read_idle("read_stall_drain");
endtask

// A response taken off a stalled link is fetched again for port 1. While it is fetched, a write
// to another node queued on the down port leaves on port 1 (+own: a write to the response's node
// queued first waits for the fetch).
task automatic test_read_stall_fetch(); /*verilator no_inline_task*/
  localparam int Fetch = 400;
  localparam int OtherLimit = 100;
  bit own = $test$plusargs("own");
  int waited;
  int asked;
  int fetch_at;
  int issued_at;
  int other_at;
  int own_at;
  $display("read_stall_fetch: a response fetched again for port 1 holds only its own node");
  sync_nodes(8'h2c, 3);
  replay_delay = Fetch;
  ready_forced_low[0] = 1'b1;

  // Schedule a response to 2c on the stalled link, so that it is fetched again when the port
  // goes down
  asked = replays_asked;
  issue_rsp(8'h2c, 64, 0);

  // Wait for the port to go down and the response to be fetched again
  waited = 0;
  while (replays_asked == asked && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (events(EVT_LINK_STALL) != 1) fail_check("no link stall event");
  if (replays_asked == asked) fail_check("response not fetched again");
  fetch_at = cycle;

  // Queue a write to another node on the down port, behind one to the response's node
  if (own) issue(1'b1, PKT_WRITE, 8'h2c, 8);
  issue(1'b1, PKT_WRITE, 8'h2e, 8);
  issued_at = cycle;
  waited = 0;
  while (!(new_seen_cycle.exists(8'h2e) && new_seen_cycle[8'h2e] >= issued_at) && waited < 2 * Fetch) begin
    @(posedge clk);
    waited++;
  end
  other_at = new_seen_cycle.exists(8'h2e) ? new_seen_cycle[8'h2e] : -1;
  waited = 0;
  while (own && !(new_seen_cycle.exists(8'h2c) && new_seen_cycle[8'h2c] >= issued_at) && waited < 2 * Fetch) begin
    @(posedge clk);
    waited++;
  end
  own_at = new_seen_cycle.exists(8'h2c) ? new_seen_cycle[8'h2c] : -1;
  $display("read_stall_fetch: fetch from cycle %0d, write to 2e on port %0d after %0d cycles",
           fetch_at, new_seen_port[8'h2e], other_at - issued_at);
  if (own) $display("read_stall_fetch: write to 2c after %0d cycles", own_at - issued_at);
  if (other_at < issued_at || new_seen_port[8'h2e] != 1)
    fail_check("write to another node not sent on port 1");
  else if (other_at - issued_at > OtherLimit)
    fail_check($sformatf("write to another node waited %0d cycles for the fetch", other_at - issued_at));
  if (own && own_at < fetch_at + Fetch)
    fail_check("write to the response's node left before the fetch was answered");

  // Resume port 0 only once the fetched copy has left on port 1, so that the stalled first copy
  // arrives as a duplicate
  while (cycle < fetch_at + Fetch + 300) @(posedge clk);
  $display("read_stall_fetch: port 0 resumes");
  ready_forced_low[0] = 1'b0;
  replay_delay = 40;
  drain();
  check_read_idle("read_stall_fetch");
endtask

// Three 512-byte responses to 2c go to port 0. When the first one starts, software rebinds 2c to
// port 1, while the second has its slot read begun and the third waits in the response register.
// The port 0 queue of the destination table is idle, so no response to 2c may start on port 0
// more than 12 cycles after the command is taken. The other two must leave on port 1, in order
// and without a resend.
task automatic test_read_rebind_live(); /*verilator no_inline_task*/
  localparam int Limit = 12;
  int waited;
  int taken;
  int notice_at;
  int on_old;
  int on_new;
  int starts[$];
  int ports[$];
  bit in_packet[2];
  bit watch;
  $display("read_rebind_live: responses not yet scheduled follow a rebind");
  sync_nodes(8'h2c, 1);

  // Note the first beat of every response to 2c on either port
  watch = 1'b1;
  in_packet = '{0, 0};
  notice_at = -1;
  fork
    while (watch) begin
      @(posedge clk);
      for (int p = 0; p < 2; p++) begin
        pkt_hdr_t hdr;
        hdr = pkt_hdr_t'(tdata[p][8*HeaderBytes-1:0]);
        if (tvalid[p] && !in_packet[p] && (hdr.ptype == PKT_READ_RSP) && (hdr.dst == 8'h2c)) begin
          starts.push_back(cycle);
          ports.push_back(p);
        end
        if (tvalid[p]) in_packet[p] = !(tready[p] && tlast[p]);
      end
      if (txq0.valid && txq0.ready && (txq0.req.ptype == PKT_NONE) && notice_at < 0)
        notice_at = cycle;
    end
  join_none
  for (int i = 0; i < 3; i++) issue_rsp(8'h2c, 512, 0);

  // Rebind once the first response starts
  waited = 0;
  while (starts.size() == 0 && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  if (starts.size() == 0) fail_check("no response started");
  node_command(NodeRebind, 8'h2c, 1'b1);
  taken = cycle;
  drain();
  watch = 1'b0;

  on_old = 0;
  on_new = 0;
  foreach (starts[i]) begin
    $display("read_rebind_live: response to 2c starts on port %0d at cycle %0d, rebind at %0d",
             ports[i], starts[i], taken);
    if (ports[i] == 1) on_new++;
    else if (starts[i] > taken + Limit) begin
      on_old++;
      fail_check($sformatf("response to 2c started on port 0 %0d cycles after the rebind",
                           starts[i] - taken));
    end
  end
  $display("read_rebind_live: notice taken %0d cycles after the command, %0d responses on port 1, %0d late on port 0",
           notice_at - taken, on_new, on_old);
  if (notice_at < 0 || notice_at - taken > 4) fail_check("notice not taken at once");
  if (on_new != 2) fail_check($sformatf("%0d responses on port 1, expected 2", on_new));
  if (events(EVT_RETRY) != 0) fail_check("a packet was sent again");
  check_read_idle("read_rebind_live");
endtask

// A response to 2c is taken off the stalled port 0 and fetched again for port 1. While it is
// fetched, a second response to 2c and then a write to 2c are queued on the down port. Once the
// fetch is answered all three go to port 1, and none may arrive ahead of an older one.
task automatic test_read_stall_behind(); /*verilator no_inline_task*/
  localparam int Fetch = 300;
  int start1;
  int asked;
  int waited;
  $display("read_stall_behind: a write queued behind a response on a down port keeps its place");
  sync_nodes(8'h2c, 1);
  replay_delay = Fetch;
  ready_forced_low[0] = 1'b1;

  // Schedule a response on the stalled link and wait for its fetch for port 1
  asked = replays_asked;
  issue_rsp(8'h2c, 64, 0);
  waited = 0;
  while (replays_asked == asked && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (events(EVT_LINK_STALL) != 1) fail_check("no link stall event");
  if (replays_asked == asked) fail_check("response not fetched again");

  // Queue a second response and a write to the same node behind it
  start1 = packets_seen[1];
  issue_rsp(8'h2c, 64, 0);
  issue(1'b1, PKT_WRITE, 8'h2c, 8);
  waited = 0;
  while (packets_seen[1] - start1 < 3 && waited < 3 * Fetch) begin
    @(posedge clk);
    waited++;
  end
  $display("read_stall_behind: %0d packets on port 1 after %0d cycles", packets_seen[1] - start1,
           waited);
  if (packets_seen[1] - start1 != 3) fail_check("responses and write not sent on port 1");

  $display("read_stall_behind: port 0 resumes");
  ready_forced_low[0] = 1'b0;
  replay_delay = 40;
  drain();
  check_read_idle("read_stall_behind");
endtask

// Responses whose reservation is in the table of the port their requester is not bound to
// leave on the bound port through the peer transmitter. A later packet can overtake them there,
// which the receiver drops and the sender retries, so this test does not check arrival order.
task automatic test_read_handoff(); /*verilator no_inline_task*/
  int start0;
  int start1;
  $display("read_handoff: responses reserved on the other port leave on the bound port");
  sync_nodes(8'h44, 2);
  strict_order = 1'b0;
  start0 = packets_seen[0];
  start1 = packets_seen[1];
  for (int i = 0; i < 6; i++) begin
    issue_rsp(8'(8'h44 + (i % 2)), 64 * (i + 1), !(i % 2));
    if (i % 3 == 2) issue(1'b1, PKT_WRITE, 8'(8'h44 + (i % 2)), 8);
  end
  drain();
  $display("read_handoff: %0d packets on port 0, %0d on port 1", packets_seen[0] - start0,
           packets_seen[1] - start1);
  if (packets_seen[0] - start0 != 4 || packets_seen[1] - start1 != 4) begin
    fail_check("responses not sent on the bound ports");
  end
  strict_order = 1'b1;
  check_read_idle("read_handoff");
endtask

// A write to 46 loses three copies, so its next timeout fails 46 over to port 1. A response to 46
// is queued for port 0 before that and held at the table's input until the failover is taken.
// It must leave on port 1.
task automatic test_read_rebind_wait(); /*verilator no_inline_task*/
  logic [31:0] key;
  int failovers;
  $display("read_rebind_wait: a response waits at its table's input while its node fails over");
  sync_nodes(8'h46, 1);
  failovers = events(EVT_FAILOVER);
  drop_packets[8'h46] = 3;
  issue(1'b1, PKT_WRITE, 8'h46, 8);
  @(negedge clk);
  force u_tx0.u_table.u_intake.rsp_load_ready_i = 1'b0;
  issue_rsp(8'h46, 128, 0);
  key = rsp_release_order[$];
  while (events(EVT_FAILOVER) == failovers) @(posedge clk);
  repeat (20) @(posedge clk);
  if (!txq0.valid || txq0.req.ptype != PKT_READ_RSP) fail_check("response not waiting at port 0");
  @(negedge clk);
  release u_tx0.u_table.u_intake.rsp_load_ready_i;
  drain();
  $display("read_rebind_wait: response sent on ports %02b", rsp_ports[key]);
  if (rsp_ports[key] != 2'b10) fail_check("response not sent on port 1 alone");
  check_read_idle("read_rebind_wait");
endtask

// The byte parity of the buffer reaches the link with the payload and is checked there
task automatic test_read_parity(); /*verilator no_inline_task*/
  int fatal_cycles;
  $display("read_parity: a payload byte with bad parity raises a fatal error at the output");
  sync_nodes(8'h24, 1);
  issue_rsp(8'h24, 96, 0);
  drain();
  if (fatal_total() != 0) fail_check("fatal error on good parity");
  expect_fatal = 1'b1;
  flip_reads   = 1;
  issue_rsp(8'h24, 96, 0, 1'b0);
  fatal_cycles = 0;
  while (fatal_total() == 0 && fatal_cycles < 500) begin
    @(posedge clk);
    fatal_cycles++;
  end
  $display("read_parity: fatal error %0d cycles after the response was released", fatal_cycles);
  if (fatal_total() == 0) fail_check("bad payload parity not flagged");
  if (check1.fatal || node_check.fatal) fail_check("fatal error raised by the wrong unit");
endtask

task automatic test_read_credit(); /*verilator no_inline_task*/
  int got;
  int accepted;
  $display("read_credit: reservations stop at the PIO reserve and are always kept");
  sync_nodes(8'h20, 2);
  hold_acks = 1'b1;
  got = 0;
  repeat (4) @(negedge clk);
  while (credit0.avail) begin
    credit0.take <= 1'b1;
    @(negedge clk);
    credit0.take <= 1'b0;
    got++;
  end
  taken_credits[0] += got;
  $display("read_credit: %0d reservations on an empty table", got);
  if (got != TxEntries - TxPioReserved) fail_check("reservations do not stop at the PIO reserve");

  // The PIO reserve takes four packets, and a fifth may not take a reserved entry
  accepted = accepted_reqs;
  for (int i = 0; i < int'(TxPioReserved); i++) issue(1'b1, PKT_WRITE, 8'h20, 8);
  fork
    issue(1'b1, PKT_WRITE, 8'h20, 8);
  join_none
  repeat (200) @(posedge clk);
  if (u_tx0.u_table.free_count_q != TxEntries - TxPioReserved) begin
    fail_check("a PIO packet took a reserved entry");
  end
  if (credit0.avail) fail_check("credit offered with the table reserved");
  hold_acks = 1'b0;
  wait fork;
  drain();

  // Every reserved response gets its entry while the ACKs are held
  hold_acks = 1'b1;
  for (int i = 0; i < int'(TxEntries - TxPioReserved); i++) issue_rsp(8'h20, 32, 0, 1'b1, 1'b0);
  repeat (20) @(posedge clk);
  $display("read_credit: %0d entries free with every reserved response sent",
           u_tx0.u_table.free_count_q);
  if (u_tx0.u_table.free_count_q != TxPioReserved) begin
    fail_check("reserved responses did not get their entries");
  end
  hold_acks = 1'b0;
  drain();
  check_read_idle("read_credit");
endtask
