// Interrupt ring and rendezvous tests

// Ring and block placement, outside the inbound windows; the ring base is not aligned to its size
localparam bit [MemAddrWidth-1:0] RingBase = 40'h00_5000_0130;
localparam bit [MemAddrWidth-1:0] BlockBase = 40'h00_6000_0180;

// Bring the hub up with the ring and block placed
task automatic ring_bring_up(int unsigned size);
  env.idle();
  reset_hub(10);
  env.regs.configure(0);
  env.apb.write(qtm_reg_pkg::RegRingBaseLo, RingBase[31:0]);
  env.apb.write(qtm_reg_pkg::RegRingBaseHi, 32'(RingBase[MemAddrWidth-1:32]));
  env.apb.write(qtm_reg_pkg::RegRingSize, size);
  env.apb.write(qtm_reg_pkg::RegRdvBaseLo, BlockBase[31:0]);
  env.apb.write(qtm_reg_pkg::RegRdvBaseHi, 32'(BlockBase[MemAddrWidth-1:32]));
  env.apb.expect_read(qtm_reg_pkg::RegRingSize, '1, size, "RING_SIZE");
  while (cycle - reset_release < 1100) @(posedge clk_i);
  env.regs.set_enable(1);
  $display("[%0d] %s: hub configured with a ring of %0d entries and enabled", cycle, test_name, size);
endtask

// Bytes a slice's memory holds; unwritten bytes read as x
function automatic bit read_bytes(int slice, bit [MemAddrWidth-1:0] addr, int count, output logic [127:0] value);
  value = 'x;
  for (int b = 0; b < count; b++) begin
    if (!env.mems[slice].mem.exists(addr + b)) return 0;
    value[8*b+:8] = env.mems[slice].mem[addr+b];
  end
  return 1;
endfunction

function automatic bit [MemAddrWidth-1:0] entry_addr(int index, int unsigned size);
  return RingBase + MemAddrWidth'(16 * (index % size));
endfunction

// Check the fixed fields of ring entry index in a slice's memory
function automatic bit ring_entry(int slice, int index, int unsigned size, bit [7:0] kind,
                                  output logic [127:0] entry);
  if (!read_bytes(slice, entry_addr(index, size), 16, entry)) begin
    fail($sformatf("slice %0d: ring entry %0d not written", slice, index));
    return 0;
  end
  if (entry[8*8+:8] != kind) fail($sformatf("slice %0d: ring entry %0d kind %0d, expected %0d", slice, index,
                                            entry[8*8+:8], kind));
  if (entry[8*14+:16] != 16'(index)) fail($sformatf("slice %0d: ring entry %0d carries index %0d", slice, index,
                                                    entry[8*14+:16]));
  if (entry[8*13+:8] != 0) fail($sformatf("slice %0d: ring entry %0d byte 13 not zero", slice, index));
  if (kind != 8'd1 && entry[8*12+:8] != cfg.hub_node)
    fail($sformatf("slice %0d: ring entry %0d node %02h", slice, index, entry[8*12+:8]));
  return 1;
endfunction

// One local register access per slice, each with its own data, run to completion
function automatic qtm_pio_op local_op(bit write, bit [11:0] offset, bit [63:0] data, int index);
  qtm_pio_op op = new();
  op.kind = write ? OP_LOC_WRITE : OP_LOC_READ;
  op.loc_reg = LOC_SCRATCH;
  op.size_log = 3;
  op.offset = 0;
  op.peer = 0;
  op.bus_aligned = 0;
  op.id = 4'(index);
  op.data = data;
  op.index = index;
  op.build(cfg);
  op.axaddr = {2'(PIO_REGION_LOCAL), 34'd0, offset};
  op.wdata[0] = data;
  return op;
endfunction

task automatic run_local(qtm_pio_op ops[NumSlices][$], int unsigned pauses[NumSlices][$],
                         bit [NumSlices-1:0] slices, int expect_resp[$], output bit [63:0] rdata[NumSlices][$]);
  foreach (env.slices[s]) begin
    env.slices[s].load(ops[s], 0);
    if (!slices[s]) env.slices[s].ops.delete();
    foreach (pauses[s][i]) env.slices[s].pause[i] = pauses[s][i];
    // A slice that ran before still reads finished until its new program starts
    env.slices[s].finished = 0;
  end
  env.run_slices();
  foreach (env.slices[s]) begin
    if (!slices[s]) continue;
    foreach (env.slices[s].results[i]) begin
      qtm_slice_result result = env.slices[s].results[i];
      int resp = result.op.is_write() ? result.bresp : result.rresp;
      if (!result.done) fail($sformatf("slice %0d local op %0d got no response", s, i));
      else if (resp != expect_resp[i])
        fail($sformatf("slice %0d local op %0d at %03h answered %0d, expected %0d", s, i, result.op.axaddr[11:0],
                       resp, expect_resp[i]));
      rdata[s].push_back(result.rdata);
    end
    env.slices[s].results.delete();
  end
endtask

// The 128-byte block of one round
function automatic void check_block(int slice, bit [63:0] words[NumSlices][4], bit [NumSlices-1:0] live,
                                    int unsigned seq, string what);
  logic [127:0] beat;
  for (int b = 0; b < 8; b++) begin
    bit [127:0] want = '0;
    if (b < 6 && live[b/2]) want = {words[b/2][2*(b%2)+1], words[b/2][2*(b%2)]};
    if (b == 6) want = {88'h0, 5'h0, live, 32'(seq)};
    if (!read_bytes(slice, BlockBase + 16 * b, 16, beat)) fail($sformatf("%s: slice %0d block beat %0d not written",
                                                                        what, slice, b));
    else if (beat != want)
      fail($sformatf("%s: slice %0d block beat %0d is %032h, expected %032h", what, slice, b, beat, want));
  end
endfunction

// Rendezvous in TMR with the words far apart, then in DMR after a vote-out
task automatic test_rendezvous();
  bit [63:0] words[NumSlices][4];
  qtm_pio_op ops[NumSlices][$];
  int unsigned pauses[NumSlices][$];
  int expect_resp[$];
  bit [63:0] rdata[NumSlices][$];
  logic [127:0] entry;
  cfg.skew_limit = 6000;
  ring_bring_up(16);

  $display("[%0d] %s: first round, slice 2 up to 4,000 cycles behind", cycle, test_name);
  foreach (words[s, w]) words[s][w] = {$urandom, $urandom};
  foreach (ops[s]) begin
    for (int w = 0; w < 4; w++) begin
      ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRendezvous + 8 * w), words[s][w], w));
      pauses[s].push_back(w == 0 ? 200 * s : (s == 2 ? 1300 : 40));
    end
  end
  expect_resp = '{RSP_OKAY, RSP_OKAY, RSP_OKAY, RSP_OKAY};
  run_local(ops, pauses, 3'b111, expect_resp, rdata);
  env.wait_quiet(300);
  for (int s = 0; s < NumSlices; s++) begin
    check_block(s, words, 3'b111, 1, "first round");
    if (ring_entry(s, 0, 16, 8'd4, entry) && entry[63:0] != 64'd1)
      fail($sformatf("slice %0d: rendezvous-done entry sequence %0d", s, entry[31:0]));
  end

  $display("[%0d] %s: software vote-out of slice 2, then a second round in DMR", cycle, test_name);
  env.regs.slice_ctl(2, 0, 0, 1);
  repeat (100) @(posedge clk_i);
  foreach (ops[s]) begin
    ops[s].delete();
    pauses[s].delete();
  end
  foreach (words[s, w]) words[s][w] = {$urandom, $urandom};
  for (int s = 0; s < 2; s++) begin
    for (int w = 0; w < 4; w++) begin
      ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRendezvous + 8 * w), words[s][w], w));
      pauses[s].push_back(s == 1 ? 900 : 5);
    end
    // Read the producer index after the round, then consume everything
    ops[s].push_back(local_op(0, 12'(qtm_reg_pkg::LocRegRingProducer), 0, 4));
    pauses[s].push_back(300);
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRingConsumer), 64'd3, 5));
    pauses[s].push_back(0);
    // A write beyond the producer index is ignored
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRingConsumer), 64'd9, 6));
    pauses[s].push_back(0);
    ops[s].push_back(local_op(0, 12'(qtm_reg_pkg::LocRegRingConsumer), 0, 7));
    pauses[s].push_back(0);
  end
  expect_resp = '{RSP_OKAY, RSP_OKAY, RSP_OKAY, RSP_OKAY, RSP_OKAY, RSP_OKAY, RSP_OKAY, RSP_OKAY};
  run_local(ops, pauses, 3'b011, expect_resp, rdata);
  env.wait_quiet(300);
  for (int s = 0; s < 2; s++) begin
    if (rdata[s][4] != 64'd3) fail($sformatf("slice %0d read producer index %0d, expected 3", s, rdata[s][4]));
    if (rdata[s][7] != 64'd3) fail($sformatf("slice %0d read consumer index %0d, expected 3", s, rdata[s][7]));
    check_block(s, words, 3'b011, 2, "second round");
    if (ring_entry(s, 1, 16, 8'd2, entry) && (entry[8*10+:16] != 16'd15 || entry[63:0] != 64'h44))
      fail($sformatf("slice %0d: vote-out entry code %0d info %0h", s, entry[8*10+:16], entry[63:0]));
    if (ring_entry(s, 2, 16, 8'd4, entry) && entry[63:0] != 64'd2)
      fail($sformatf("slice %0d: second rendezvous-done entry sequence %0d", s, entry[31:0]));
  end
  if (read_bytes(2, entry_addr(1, 16), 16, entry)) fail("the voted-out slice got a later ring entry");
  env.ref_model.final_live = 3'b011;
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// Hub events: a destination going down once for many failed packets, access-table parity and a vote-out
task automatic test_hub_events();
  int lost_op = 4;
  int unsigned parity_count;
  int unsigned down_count;
  int codes[$];
  logic [127:0] entry;
  logic [127:0] other;
  int index;
  cfg.ack_timeout = 600;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(10);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 1;
    env.plan[i].build(cfg);
  end
  env.deal('{0, 4, 8});
  foreach (env.slices[s]) env.slices[s].pause[lost_op] = 300;
  ring_bring_up(64);

  $display("[%0d] %s: peer 1 stops answering, so its destination goes down", cycle, test_name);
  fork
    env.run_slices();
    begin
      while (env.sb.delivered[1] < lost_op) @(posedge clk_i);
      env.fabric.peers[1].blackhole = 1;
      for (int i = lost_op; i < env.plan.size(); i++) env.sb.expect_failed(1, i);
    end
  join
  do begin
    repeat (500) @(posedge clk_i);
    read_event(EVT_DEST_DOWN, down_count);
  end while (down_count == 0 && cycle < 100000);
  env.wait_quiet();
  read_event(EVT_DEST_DOWN, down_count);
  if (down_count < 2) fail($sformatf("only %0d packets failed, so one entry per destination is not shown", down_count));

  $display("[%0d] %s: peer 0's window stored with bad parity, then repaired", cycle, test_name);
  env.queue_peer_writes(0, 4, 0);
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdInjectParityLsb);
  env.regs.window(cfg.in_window[0], cfg.peer_node[0], cfg.in_base[0], cfg.in_size, 1, 1);
  do begin
    repeat (200) @(posedge clk_i);
    read_event(EVT_ACC_PARITY, parity_count);
  end while (parity_count == 0 && cycle < 200000);
  env.regs.window(cfg.in_window[0], cfg.peer_node[0], cfg.in_base[0], cfg.in_size, 1, 1);
  env.wait_quiet();
  read_event(EVT_ACC_PARITY, parity_count);

  $display("[%0d] %s: software vote-out of slice 1", cycle, test_name);
  env.regs.slice_ctl(1, 0, 0, 1);
  repeat (300) @(posedge clk_i);

  // Every hub event entry, in order, the same on both remaining slices
  for (index = 0; index < 64; index++) begin
    if (!read_bytes(0, entry_addr(index, 64), 16, entry)) break;
    void'(ring_entry(0, index, 64, 8'd2, entry));
    if (ring_entry(2, index, 64, 8'd2, other) && other != entry)
      fail($sformatf("ring entry %0d differs between slices 0 and 2", index));
    codes.push_back(int'(entry[8*10+:16]));
    case (entry[8*10+:16])
      16'd13: if (entry[63:0] != 64'(cfg.peer_node[1])) fail($sformatf("destination-down entry info %0h", entry[63:0]));
      16'd9: if (entry[63:0] != 64'(cfg.in_window[0])) fail($sformatf("access parity entry info %0h", entry[63:0]));
      16'd15: if (entry[63:0] != 64'h42) fail($sformatf("vote-out entry info %0h", entry[63:0]));
      default: fail($sformatf("ring entry %0d with code %0d", index, entry[8*10+:16]));
    endcase
  end
  $display("[%0d] %s: %0d hub event entries, codes %p", cycle, test_name, index, codes);
  if (codes.size() != 2 + parity_count) fail($sformatf("%0d entries, expected %0d", codes.size(), 2 + parity_count));
  else begin
    if (codes[0] != 13) fail("the first entry is not the destination going down");
    for (int i = 1; i <= parity_count; i++) if (codes[i] != 9) fail($sformatf("entry %0d is not access parity", i));
    if (codes[$] != 15) fail("the last entry is not the vote-out");
  end
  if (read_bytes(1, entry_addr(index - 1, 64), 16, entry)) fail("the voted-out slice got the vote-out entry");
  env.ref_model.final_live = 3'b101;
  finish_test();
endtask

// An INTERRUPT is written after the data it announces, and irq_o follows the ring
task automatic test_interrupt_order();
  logic [127:0] entry;
  byte unsigned data[$];
  longint rise[NumSlices] = '{-1, -1, -1};
  longint entry_b[NumSlices] = '{-1, -1, -1};
  longint data_b[NumSlices] = '{-1, -1, -1};
  qtm_pio_op ops[NumSlices][$];
  int unsigned pauses[NumSlices][$];
  int expect_resp[$];
  bit [63:0] rdata[NumSlices][$];
  longint consumed;
  ring_bring_up(16);
  for (int b = 0; b < 300; b++) data.push_back(8'($urandom()));
  env.fabric.peers[0].queue_write(cfg.in_window[0], 'h400, data);
  env.fabric.peers[0].queue_other(PKT_INTERRUPT, cfg.in_window[0], 0, 6);
  fork
    env.wait_quiet(400);
    forever begin
      @(posedge clk_i);
      foreach (rise[s]) if (irq_o[s] && rise[s] < 0) rise[s] = cycle;
    end
  join_any
  disable fork;
  foreach (env.mems[s]) begin
    foreach (env.mems[s].log[w]) begin
      qtm_mem_write write = env.mems[s].log[w];
      if (write.addr.size() == 0) continue;
      if (write.addr[0] == entry_addr(0, 16)) entry_b[s] = write.b_cycle;
      else if (write.addr[0] >= cfg.in_base[0] && write.b_cycle > data_b[s]) data_b[s] = write.b_cycle;
    end
    if (ring_entry(s, 0, 16, 8'd1, entry)) begin
      if (entry[8*9+:8] != 6) fail($sformatf("slice %0d: interrupt entry length %0d", s, entry[8*9+:8]));
      if (entry[8*12+:8] != cfg.peer_node[0]) fail($sformatf("slice %0d: interrupt entry source", s));
      if (entry[8*10+:16] != 16'(cfg.in_window[0])) fail($sformatf("slice %0d: interrupt entry window", s));
    end
    if (data_b[s] < 0 || entry_b[s] < 0) fail($sformatf("slice %0d: data or entry has no B", s));
    else if (entry_b[s] <= data_b[s]) fail($sformatf("slice %0d: entry completed before the data", s));
    if (rise[s] < 0) fail($sformatf("irq_o[%0d] never rose", s));
    else if (rise[s] <= entry_b[s]) fail($sformatf("irq_o[%0d] rose at %0d, before the entry's B at %0d", s, rise[s],
                                                   entry_b[s]));
  end

  // Consume the entry: irq_o falls within two cycles of the write taking effect
  foreach (ops[s]) begin
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRingConsumer), 64'd1, 0));
    pauses[s].push_back(10 * s);
  end
  expect_resp = '{RSP_OKAY};
  fork
    run_local(ops, pauses, 3'b111, expect_resp, rdata);
    begin
      while (!dut.rdv_regs.consumer_we) @(posedge clk_i);
      consumed = cycle;
      repeat (3) @(posedge clk_i);
      if (irq_o != 0) fail($sformatf("irq_o %03b three cycles after the consumer write", irq_o));
    end
  join
  env.wait_quiet(200);
  finish_test();
endtask

// A full ring accepts every INTERRUPT, drops the extra entries and keeps the last entry for overflow
task automatic test_ring_full();
  logic [127:0] entry;
  int unsigned overflows;
  int acked_before;
  ring_bring_up(4);
  acked_before = env.fabric.peers[1].acked_ok;
  for (int i = 0; i < 7; i++) env.fabric.peers[1].queue_other(PKT_INTERRUPT, cfg.in_window[1], 0, 1 + i % 8);
  env.wait_quiet(400);
  if (env.fabric.peers[1].acked_ok - acked_before != 7)
    fail($sformatf("%0d of 7 INTERRUPTs acknowledged", env.fabric.peers[1].acked_ok - acked_before));
  for (int s = 0; s < NumSlices; s++) begin
    for (int i = 0; i < 3; i++) void'(ring_entry(s, i, 4, 8'd1, entry));
    if (ring_entry(s, 3, 4, 8'd3, entry) && entry[63:0] != 0) fail("overflow entry bytes 0 to 7 not zero");
    if (irq_o[s] != 1'b1) fail($sformatf("irq_o[%0d] low with four unread entries", s));
  end
  read_event(EVT_RING_OVERFLOW, overflows);
  if (overflows != 4) fail($sformatf("EVT_RING_OVERFLOW counted %0d, expected 4", overflows));
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_ring_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_rendezvous": test_rendezvous();
    "top_hub_events": test_hub_events();
    "top_interrupt_order": test_interrupt_order();
    "top_ring_full": test_ring_full();
    default: found = 1'b0;
  endcase
endtask
