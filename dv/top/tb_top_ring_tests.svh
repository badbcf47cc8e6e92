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
task automatic test_rendezvous(); /*verilator no_inline_task*/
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
task automatic test_hub_events(); /*verilator no_inline_task*/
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
task automatic test_interrupt_order(); /*verilator no_inline_task*/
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
  // Keep the disable inside its own process, or it also ends the models that env.start forked
  fork
    begin
      fork
        env.wait_quiet(400);
        forever begin
          @(posedge clk_i);
          foreach (rise[s]) if (irq_o[s] && rise[s] < 0) rise[s] = cycle;
        end
      join_any
      disable fork;
    end
  join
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
  env.ref_model.final_live = cfg.live_mask;
  finish_test();
endtask

// A full ring accepts every INTERRUPT, drops the extra entries and keeps the last entry for overflow
task automatic test_ring_full(); /*verilator no_inline_task*/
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
  env.ref_model.final_live = cfg.live_mask;
  read_event(EVT_RING_OVERFLOW, overflows);
  if (overflows != 4) fail($sformatf("EVT_RING_OVERFLOW counted %0d, expected 4", overflows));
  finish_test();
endtask

// Joins ----------------------------------------------------------------------

localparam int unsigned JoinSlice = 2;
localparam int unsigned JoiningStartedBit = qtm_reg_pkg::JoiningStartedLsb + JoinSlice;

// Local ops per slice with an expected response each, run to completion
task automatic run_each(qtm_pio_op ops[NumSlices][$], int unsigned pauses[NumSlices][$],
                        int expect_resp[NumSlices][$], output bit [63:0] rdata[NumSlices][$]);
  foreach (env.slices[s]) begin
    env.slices[s].load(ops[s], 0);
    foreach (pauses[s][i]) env.slices[s].pause[i] = pauses[s][i];
    env.slices[s].finished = 0;
  end
  env.run_slices();
  foreach (env.slices[s]) begin
    foreach (env.slices[s].results[i]) begin
      qtm_slice_result result = env.slices[s].results[i];
      int resp = result.op.is_write() ? result.bresp : result.rresp;
      if (!result.done) fail($sformatf("slice %0d op %0d got no response", s, i));
      else if (resp != expect_resp[s][i])
        fail($sformatf("slice %0d op %0d at %03h answered %0d, expected %0d", s, i, result.op.axaddr[11:0], resp,
                       expect_resp[s][i]));
      rdata[s].push_back(result.rdata);
    end
    env.slices[s].results.delete();
  end
endtask

// Inbound writes to both peers' windows and a few interrupts
task automatic join_traffic(int unsigned writes, int unsigned interrupts);
  env.queue_peer_writes(0, writes, 0);
  env.queue_peer_writes(1, writes, 1);
  for (int i = 0; i < interrupts; i++)
    env.fabric.peers[i % 2].queue_other(PKT_INTERRUPT, cfg.in_window[i % 2], 8 * i, 1 + i % 8);
endtask

task automatic read_joining(output bit [ApbDataWidth-1:0] value);
  env.apb.read(qtm_reg_pkg::RegJoining, value);
endtask

// Poll the live and joining masks until they reach the given values
task automatic wait_members(bit [NumSlices-1:0] live, bit [NumSlices-1:0] joining, string what);
  bit [ApbDataWidth-1:0] status;
  int polls = 0;
  do begin
    env.regs.read_status(status);
    if (status[qtm_reg_pkg::StatusLiveLsb+:NumSlices] == live &&
        status[qtm_reg_pkg::StatusJoiningLsb+:NumSlices] == joining)
      break;
    repeat (50) @(posedge clk_i);
    polls++;
  end while (polls < 400);
  if (status[qtm_reg_pkg::StatusLiveLsb+:NumSlices] != live ||
      status[qtm_reg_pkg::StatusJoiningLsb+:NumSlices] != joining)
    fail($sformatf("%s: live %03b joining %03b, expected %03b and %03b", what,
                   status[qtm_reg_pkg::StatusLiveLsb+:NumSlices], status[qtm_reg_pkg::StatusJoiningLsb+:NumSlices],
                   live, joining));
endtask

// Vote slice 2 out by software, or by a memory timeout with responses outstanding, then reset it
task automatic join_prepare(bit force_clear);
  bit [ApbDataWidth-1:0] value;
  int polls = 0;
  if (force_clear) begin
    env.mems[JoinSlice].hold_b = 1;
    join_traffic(10, 0);
    wait_members(3'b011, 3'b000, "memory timeout of slice 2");
    if (env.mems[JoinSlice].b_q.size() == 0) fail("slice 2 had no responses outstanding at its vote-out");
    env.regs.slice_ctl(JoinSlice, 1, 0, 0);
    repeat (200) @(posedge clk_i);
    env.apb.read(qtm_reg_pkg::RegSliceCtl, value);
    if (!value[JoinSlice*8+qtm_reg_pkg::SliceCtlSoftResetLsb]) fail("soft reset completed with responses outstanding");

    // Refuse a join while the soft reset is still pending
    env.apb.write(qtm_reg_pkg::RegJoining, 1 << JoinSlice);
    read_joining(value);
    if (value[qtm_reg_pkg::JoiningMaskLsb+:NumSlices] != 0) fail("join started before the soft reset was done");
    env.mems[JoinSlice].flush();
    env.regs.slice_ctl(JoinSlice, 0, 1, 0);
    env.mems[JoinSlice].hold_b = 0;
  end else begin
    join_traffic(6, 2);
    env.regs.slice_ctl(JoinSlice, 0, 0, 1);
    wait_members(3'b011, 3'b000, "software vote-out of slice 2");

    // Refuse a join before any soft reset
    env.apb.write(qtm_reg_pkg::RegJoining, 1 << JoinSlice);
    read_joining(value);
    if (value[qtm_reg_pkg::JoiningMaskLsb+:NumSlices] != 0) fail("join started without a soft reset");
    env.regs.slice_ctl(JoinSlice, 1, 0, 0);
  end
  do begin
    env.apb.read(qtm_reg_pkg::RegSliceCtl, value);
    polls++;
  end while (value[JoinSlice*8+qtm_reg_pkg::SliceCtlSoftResetLsb] && polls < 2000);
  if (value[JoinSlice*8+qtm_reg_pkg::SliceCtlSoftResetLsb]) fail("soft reset did not complete");
  $display("[%0d] %s: slice 2 out and reset", cycle, test_name);
endtask

// Set the joining bit under traffic and wait until the join has started
task automatic join_start(output int log_start);
  bit [ApbDataWidth-1:0] value;
  int polls = 0;
  join_traffic(12, 3);
  repeat (40) @(posedge clk_i);
  log_start = env.mems[JoinSlice].log.size();
  env.apb.write(qtm_reg_pkg::RegJoining, 1 << JoinSlice);
  do begin
    read_joining(value);
    polls++;
  end while (!value[JoiningStartedBit] && value[qtm_reg_pkg::JoiningMaskLsb+JoinSlice] && polls < 2000);
  if (!value[qtm_reg_pkg::JoiningMaskLsb+JoinSlice]) fail("joining bit not set");
  if (!value[JoiningStartedBit]) fail("join did not start");
  $display("[%0d] %s: join of slice 2 started, JOINING %03h", cycle, test_name, value);

  // A second request while one slice joins is ignored
  env.apb.write(qtm_reg_pkg::RegJoining, 1 << 0);
  read_joining(value);
  if (value[qtm_reg_pkg::JoiningMaskLsb+:NumSlices] != 3'b100) fail("second joining request not ignored");
endtask

// The joining slice's writes since the join are the tail of a live slice's writes, in order
function automatic void check_join_writes(int live_slice, int log_start);
  int count = env.mems[JoinSlice].log.size() - log_start;
  int offset = env.mems[live_slice].log.size() - count;
  if (count <= 0) begin
    fail("the joining slice received no writes after the join");
    return;
  end
  if (offset < 0) begin
    fail("the joining slice received more writes than a live slice");
    return;
  end
  for (int i = 0; i < count; i++) begin
    qtm_mem_write mine = env.mems[JoinSlice].log[log_start+i];
    qtm_mem_write theirs = env.mems[live_slice].log[offset+i];
    if (mine.addr != theirs.addr || mine.data != theirs.data) begin
      fail($sformatf("joining slice write %0d at %010h differs from slice %0d write %0d at %010h", i, mine.awaddr,
                     live_slice, offset + i, theirs.awaddr));
      return;
    end
  end
  $display("[%0d] %s: slice 2 received the last %0d of slice %0d's %0d writes", cycle, test_name, count, live_slice,
           env.mems[live_slice].log.size());
endfunction

// Compare two slices' memories byte by byte
function automatic void check_same_memory(int a, int b, string what);
  int differ = 0;
  foreach (env.mems[a].mem[addr])
    if (!env.mems[b].mem.exists(addr) || env.mems[b].mem[addr] != env.mems[a].mem[addr]) differ++;
  foreach (env.mems[b].mem[addr]) if (!env.mems[a].mem.exists(addr)) differ++;
  if (differ != 0) fail($sformatf("%s: memories of slices %0d and %0d differ in %0d bytes", what, a, b, differ));
endfunction

// Reason of the last vote-out hub event in a slice's ring, or -1
function automatic int last_voteout_info(int slice);
  logic [127:0] entry;
  int info = -1;
  for (int index = 0; index < 64; index++) begin
    if (!read_bytes(slice, entry_addr(index, 64), 16, entry)) break;
    if (entry[8*8+:8] == 8'd2 && entry[8*10+:16] == 16'd15) info = int'(entry[23:0]);
  end
  return info;
endfunction

// A voted-out slice is reset, joins under traffic, gets a memory copy and then votes
task automatic test_join(bit force_clear); /*verilator no_inline_task*/
  qtm_pio_op ops[NumSlices][$];
  int unsigned pauses[NumSlices][$];
  int expect_resp[NumSlices][$];
  bit [63:0] rdata[NumSlices][$];
  bit [63:0] first = {$urandom, $urandom};
  bit [63:0] second = {$urandom, $urandom};
  int log_start;
  cfg.skew_limit = 3000;
  cfg.mem_write_timeout = 2000;
  ring_bring_up(64);
  join_prepare(force_clear);
  join_start(log_start);

  // A rendezvous of the live slices while slice 2 joins reaches slice 2 as well
  begin
    bit [63:0] words[NumSlices][4];
    foreach (words[s, w]) words[s][w] = s == JoinSlice ? 64'd0 : {$urandom, $urandom};
    for (int s = 0; s < NumSlices; s++) begin
      if (s == JoinSlice) continue;
      for (int w = 0; w < 4; w++) begin
        ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRendezvous + 8 * w), words[s][w], w));
        pauses[s].push_back(w == 0 ? 30 * s : 5);
        expect_resp[s].push_back(RSP_OKAY);
      end
    end
    run_each(ops, pauses, expect_resp, rdata);
    env.wait_quiet(300);
    check_block(JoinSlice, words, 3'b011, 1, "rendezvous while joining");
    foreach (ops[s]) begin
      ops[s].delete();
      pauses[s].delete();
      expect_resp[s].delete();
      rdata[s].delete();
    end
  end

  // Copy memory once the traffic has settled, after checking what the joining slice received
  env.wait_quiet(300);
  check_join_writes(0, log_start);
  env.mems[JoinSlice].mem = env.mems[0].mem;

  $display("[%0d] %s: commit and marker (%s first), with a slice 2 op ahead of its marker", cycle, test_name,
           force_clear ? "commit" : "marker");
  for (int s = 0; s < NumSlices; s++) begin
    if (s == JoinSlice) begin
      ops[s].push_back(local_op(0, 12'(qtm_reg_pkg::LocRegScratch), 0, 0));
      pauses[s].push_back(0);
      expect_resp[s].push_back(RSP_SLVERR);
    end
    // The plain join has the marker first, the force-clear variant the commit first
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegJoin), 0, 1));
    pauses[s].push_back((s == JoinSlice) != force_clear ? 20 + 10 * s : 600);
    expect_resp[s].push_back(RSP_OKAY);
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegScratch), first, 2));
    pauses[s].push_back(10 * s);
    expect_resp[s].push_back(RSP_OKAY);
    ops[s].push_back(local_op(0, 12'(qtm_reg_pkg::LocRegScratch), 0, 3));
    pauses[s].push_back(0);
    expect_resp[s].push_back(RSP_OKAY);
  end
  fork
    run_each(ops, pauses, expect_resp, rdata);
    join_traffic(6, 2);
  join
  for (int s = 0; s < NumSlices; s++)
    if (rdata[s][$] != first) fail($sformatf("slice %0d read scratch %016h, expected %016h", s, rdata[s][$], first));
  wait_members(3'b111, 3'b000, "after the commit");

  $display("[%0d] %s: slice 0 miscompares, slices 1 and 2 outvote it", cycle, test_name);
  foreach (ops[s]) begin
    ops[s].delete();
    pauses[s].delete();
    expect_resp[s].delete();
    rdata[s].delete();
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegScratch), s == 0 ? ~second : second, 0));
    pauses[s].push_back(20 * s);
    expect_resp[s].push_back(RSP_OKAY);
    if (s != 0) begin
      ops[s].push_back(local_op(0, 12'(qtm_reg_pkg::LocRegScratch), 0, 1));
      pauses[s].push_back(0);
      expect_resp[s].push_back(RSP_OKAY);
    end
  end
  run_each(ops, pauses, expect_resp, rdata);
  for (int s = 1; s < NumSlices; s++)
    if (rdata[s][$] != second) fail($sformatf("slice %0d read scratch %016h, expected %016h", s, rdata[s][$], second));
  wait_members(3'b110, 3'b000, "after the miscompare");

  // More traffic, then the joined slice must hold the same memory as slice 1
  join_traffic(6, 2);
  env.wait_quiet(300);
  check_same_memory(1, JoinSlice, "end of test");
  if (irq_o[JoinSlice] != irq_o[1]) fail($sformatf("irq_o %03b differs between slices 1 and 2", irq_o));

  // Slice 2 missed the writes while it was out, so only its own check above covers it
  cfg.live_mask[JoinSlice] = 0;
  env.ref_model.final_live = 3'b110;
  expect_event(EVT_VOTE_OUT, 2, 2);
  finish_test();
endtask

// A joining slice stalls on a replicated write: it is dropped and the live slices carry on
task automatic test_join_stall(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  int log_start;
  int info;
  cfg.mem_write_timeout = 1500;
  ring_bring_up(64);
  join_prepare(0);
  join_start(log_start);
  env.mems[JoinSlice].hold_b = 1;
  join_traffic(20, 2);
  wait_members(3'b011, 3'b000, "joining slice stalled");
  env.mems[JoinSlice].hold_b = 0;
  join_traffic(10, 2);
  env.wait_quiet(300);
  read_joining(value);
  if (value != 0) fail($sformatf("JOINING %03h after the join was dropped", value));
  info = last_voteout_info(0);
  if (info != ((int'(VO_MEM_TIMEOUT) << 4) | (1 << JoinSlice)))
    fail($sformatf("vote-out entry info %0h, expected a memory timeout of slice 2", info));
  check_same_memory(0, 1, "live slices");
  cfg.live_mask[JoinSlice] = 0;
  env.ref_model.final_live = 3'b011;
  expect_event(EVT_MEM_TIMEOUT, 1, 1);
  expect_event(EVT_VOTE_OUT, 2, 2);
  finish_test();
endtask

// Commit and marker more than the skew limit apart fail the join, in either order
task automatic test_join_fail(bit commit_first); /*verilator no_inline_task*/
  qtm_pio_op ops[NumSlices][$];
  int unsigned pauses[NumSlices][$];
  int expect_resp[NumSlices][$];
  bit [63:0] rdata[NumSlices][$];
  bit [63:0] value = {$urandom, $urandom};
  int log_start;
  int info;
  cfg.skew_limit = 400;
  ring_bring_up(64);
  join_prepare(0);
  join_start(log_start);
  env.wait_quiet(200);
  for (int s = 0; s < NumSlices; s++) begin
    bit late = (s == JoinSlice) == commit_first;
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegJoin), 0, 0));
    pauses[s].push_back(late ? 1500 : 10 * s);
    // A late marker finds the join failed and the slice out
    expect_resp[s].push_back((s == JoinSlice && commit_first) ? RSP_SLVERR : RSP_OKAY);
    if (s != JoinSlice) begin
      ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegScratch), value, 1));
      pauses[s].push_back(0);
      expect_resp[s].push_back(RSP_OKAY);
      ops[s].push_back(local_op(0, 12'(qtm_reg_pkg::LocRegScratch), 0, 2));
      pauses[s].push_back(0);
      expect_resp[s].push_back(RSP_OKAY);
    end
  end
  run_each(ops, pauses, expect_resp, rdata);
  for (int s = 0; s < NumSlices; s++)
    if (s != JoinSlice && rdata[s][$] != value) fail($sformatf("slice %0d read scratch %016h", s, rdata[s][$]));
  wait_members(3'b011, 3'b000, "after the failed join");
  env.wait_quiet(200);
  info = last_voteout_info(0);
  if (info != ((int'(VO_JOIN_FAIL) << 4) | (1 << JoinSlice)))
    fail($sformatf("vote-out entry info %0h, expected a join failure of slice 2", info));
  cfg.live_mask[JoinSlice] = 0;
  env.ref_model.final_live = 3'b011;
  expect_event(EVT_VOTE_OUT, 2, 2);
  finish_test();
endtask

// Resets with an access in their first cycle -----------------------------------

// Present one PIO write from a slice in the cycle after the current one
task automatic probe_write(int slice, output int resp);
  qtm_pio_op single[$];
  single.push_back(local_op(1, 12'(qtm_reg_pkg::LocRegScratch), 64'h5a5a, 0));
  env.slices[slice].load(single, 0);
  env.slices[slice].eager = 1;
  env.slices[slice].finished = 0;
  env.slices[slice].run_program();
  resp = env.slices[slice].results[0].bresp;
  env.slices[slice].results.delete();
  env.slices[slice].eager = 0;
endtask

// Global reset of an idle hub, then an APB read and a PIO write from every slice in its first cycle
task automatic test_reset_global_idle(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] id_value;
  bit slverr;
  int resp[NumSlices];
  ring_bring_up(16);
  env.wait_quiet(100);
  $display("[%0d] %s: global reset of an idle hub", cycle, test_name);
  env.cov.sample_reset(RESET_GLOBAL);
  env.idle();
  reset_hub(6);
  fork
    env.apb.transfer(0, qtm_reg_pkg::RegId, 0, id_value, slverr);
    probe_write(0, resp[0]);
    probe_write(1, resp[1]);
    probe_write(2, resp[2]);
  join
  if (id_value != qtm_reg_pkg::IdValue || slverr) fail($sformatf("ID read in the first cycle: %08h", id_value));
  foreach (resp[s]) if (resp[s] != RSP_SLVERR) fail($sformatf("slice %0d write in the first cycle answered %0d", s, resp[s]));
  if (irq_o != 0 || halt_o) fail("irq_o or halt_o high after reset");
  env.ref_model.final_live = 3'b000;
  finish_test();
endtask

// Soft reset or force-clear of slice 2, alone or with inbound traffic, then a write in its first cycle
task automatic test_reset_slice(bit force_clear, bit traffic); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  int resp;
  int polls = 0;
  cfg.mem_write_timeout = 2000;
  ring_bring_up(64);
  if (traffic) begin
    // Slice 2 times out on held responses while both peers keep writing
    env.mems[JoinSlice].hold_b = 1;
    join_traffic(30, 2);
    wait_members(3'b011, 3'b000, "memory timeout of slice 2");
    if (env.mems[JoinSlice].b_q.size() == 0) fail("slice 2 had no responses outstanding");
    join_traffic(20, 2);
  end else begin
    env.regs.slice_ctl(JoinSlice, 0, 0, 1);
    wait_members(3'b011, 3'b000, "software vote-out of slice 2");
    env.wait_quiet(200);
  end
  $display("[%0d] %s: %s of slice 2%s", cycle, test_name, force_clear ? "force-clear" : "soft reset",
           traffic ? " in mid-traffic" : "");
  env.cov.sample_reset(force_clear ? RESET_FORCE_CLEAR : RESET_SOFT);
  fork
    begin
      if (force_clear) begin
        // The link controller is held in reset, so its responses never come
        if (traffic) env.mems[JoinSlice].flush();
        env.regs.slice_ctl(JoinSlice, 1, 1, 0);
      end else begin
        env.regs.slice_ctl(JoinSlice, 1, 0, 0);
        if (traffic) begin
          repeat (300) @(posedge clk_i);
          env.mems[JoinSlice].hold_b = 0;
        end
      end
    end
    begin
      while (!dut.slice2_ctl.soft_reset_done && polls < 20000) begin
        @(posedge clk_i);
        polls++;
      end
      if (!dut.slice2_ctl.soft_reset_done) fail("the slice port never completed its reset");
      else probe_write(JoinSlice, resp);
    end
  join
  env.mems[JoinSlice].hold_b = 0;
  if (resp != RSP_SLVERR) fail($sformatf("write in the first cycle after the reset answered %0d", resp));
  env.apb.read(qtm_reg_pkg::RegSliceCtl, value);
  if (value[JoinSlice*8+qtm_reg_pkg::SliceCtlSoftResetLsb]) fail("SOFT_RESET still set");
  env.wait_quiet(300);
  check_same_memory(0, 1, "live slices");
  cfg.live_mask[JoinSlice] = 0;
  env.ref_model.final_live = 3'b011;
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// Destination reset, idle or with the last packets unacknowledged, then PIO writes to it from
// the first cycle after
task automatic test_reset_dest(bit traffic); /*verilator no_inline_task*/
  localparam int Half = 8;
  localparam int Lost = 2;
  bit [ApbDataWidth-1:0] value;
  qtm_pio_op ops[NumSlices][$];
  int polls = 0;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(2 * Half);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 1;
    env.plan[i].build(cfg);
  end
  env.deal('{0, 0, 0});

  // Run the first half of the program
  foreach (env.slices[s]) begin
    ops[s] = env.ref_model.slice_ops[s];
    env.slices[s].load(ops[s][0:Half-1], 4 * s);
  end
  bring_up();
  if (traffic) begin
    // Lose every copy of the last packets of the first half
    fork
      env.run_slices();
      begin
        while (env.sb.delivered[1] < Half - Lost && cycle < 100000) @(posedge clk_i);
        env.fabric.peers[1].blackhole = 1;
      end
    join
    while (env.sb.seen_pkts[1].num() < Half && cycle < 100000) @(posedge clk_i);
    for (int n = Half - Lost; n < Half; n++) env.sb.expect_failed(1, n);
    repeat (100) @(posedge clk_i);
    if (env.sb.delivered[1] != Half - Lost) fail($sformatf("%0d packets delivered before the reset", env.sb.delivered[1]));
  end else begin
    env.run_slices();
    while (env.sb.delivered[1] < Half && cycle < 100000) @(posedge clk_i);
    while (!env.fabric.peers[1].idle() && cycle < 100000) @(posedge clk_i);
    repeat (200) @(posedge clk_i);
    if (env.sb.delivered[1] != Half) fail($sformatf("%0d packets of the first half delivered", env.sb.delivered[1]));
  end
  env.sb.check_responses();

  // Every slice presents the second half from the first cycle after the reset
  foreach (env.slices[s]) begin
    env.ref_model.slice_expect[s] = env.ref_model.slice_expect[s][Half:$];
    env.slices[s].load(ops[s][Half:$], 0);
    env.slices[s].eager = 1;
  end
  $display("[%0d] %s: reset of destination %02h%s", cycle, test_name, cfg.peer_node[1],
           traffic ? " with packets unacknowledged" : "");
  fork
    begin
      value = 0;
      value[qtm_reg_pkg::DestCmdNodeLsb+:8] = cfg.peer_node[1];
      value[qtm_reg_pkg::DestCmdResetLsb] = 1;
      env.apb.write(qtm_reg_pkg::RegDestCmd, value);
    end
    begin
      while (!(dut.node_upd_sw.valid && dut.node_upd_sw.ready) && polls < 5000) begin
        @(posedge clk_i);
        polls++;
      end
      if (!(dut.node_upd_sw.valid && dut.node_upd_sw.ready)) fail("the destination table never took the reset");
      env.fabric.peers[1].blackhole = 0;
      env.run_slices();
    end
  join
  foreach (env.slices[s]) env.slices[s].eager = 0;
  env.wait_quiet(300);
  finish_test();
endtask

// Inbound order under load ---------------------------------------------------

// Acceptance ops and read values as they were taken, and ops passed ahead of waiting inserts
longint taken_write_cycle[$];
bit [MemAddrWidth-1:0] taken_write_addr[$];
longint taken_irq_cycle[$];
longint rdval_cycle[$];
bit watch_order = 0;
bit stream_on = 0;
bit rdval_offered = 0;

always @(posedge clk_i) begin
  if (watch_order) begin
    if (dut.acc_op.valid && dut.acc_op.ready && dut.acc_op.op.kind == INB_WRITE) begin
      taken_write_cycle.push_back(cycle);
      taken_write_addr.push_back(dut.acc_op.op.addr);
    end
    if (dut.acc_op.valid && dut.acc_op.ready && dut.acc_op.op.kind == INB_IRQ) taken_irq_cycle.push_back(cycle);
    // A read value is taken in the first cycle the voter offers it
    if (dut.rdval_op.valid && !rdval_offered) rdval_cycle.push_back(cycle);
  end
  rdval_offered <= dut.rdval_op.valid && !dut.rdval_op.ready;
end

function automatic void clear_order();
  taken_write_cycle.delete();
  taken_write_addr.delete();
  taken_irq_cycle.delete();
  rdval_cycle.delete();
endfunction

// Keep both peers sending short writes, each to its own 64-byte block, while stream_on holds
task automatic short_write_stream(int unsigned len, output int unsigned sent);
  sent = 0;
  while (stream_on) begin
    for (int p = 0; p < NumPorts; p++) begin
      while (env.fabric.peers[p].pending.size() < 8) begin
        byte unsigned data[$];
        for (int b = 0; b < len; b++) data.push_back(8'($urandom()));
        env.fabric.peers[p].queue_write(cfg.in_window[p], 64 * (sent % (cfg.in_span / 64)), data);
        sent++;
      end
    end
    @(posedge clk_i);
  end
endtask

// Hold one slice's B responses for 300 of every 600 cycles while stream_on holds, so the inbound
// queue fills and the ops behind it back up
task automatic hold_b_periodic(int slice);
  while (stream_on) begin
    env.mems[slice].hold_b = 1;
    repeat (300) @(posedge clk_i);
    env.mems[slice].hold_b = 0;
    repeat (300) @(posedge clk_i);
  end
endtask

// Cycle of the B for the slice-memory write that starts at addr, or -1
function automatic longint b_cycle_at(int slice, bit [MemAddrWidth-1:0] addr, longint after);
  longint found = -1;
  foreach (env.mems[slice].log[w]) begin
    qtm_mem_write write = env.mems[slice].log[w];
    if (write.addr.size() != 0 && write.addr[0] == addr && write.cycle >= after) begin
      found = write.b_cycle;
      break;
    end
  end
  return found;
endfunction

// Each slice gets a voted SCRATCH value only after the B of every inbound write taken before it
task automatic test_reg_read_after_write(); /*verilator no_inline_task*/
  qtm_pio_op ops[NumSlices][$];
  int unsigned sent;
  int checked = 0;
  cfg.peer_ack_timeout = 300;
  ring_bring_up(16);
  foreach (env.mems[s]) env.mems[s].stall_percent = 30;
  clear_order();
  foreach (ops[s]) begin
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegScratch), 64'h5c5c_0000_0000_0001, 0));
    for (int i = 1; i <= 40; i++) ops[s].push_back(local_op(0, 12'(qtm_reg_pkg::LocRegScratch), 0, i));
  end
  foreach (env.slices[s]) begin
    env.slices[s].load(ops[s], 0);
    for (int i = 1; i <= 40; i++) env.slices[s].pause[i] = $urandom_range(20, 120);
    env.slices[s].finished = 0;
  end
  $display("[%0d] %s: 64-byte writes on both ports while the slices read SCRATCH", cycle, test_name);
  watch_order = 1;
  stream_on = 1;
  fork
    short_write_stream(64, sent);
    begin
      repeat (400) @(posedge clk_i);
      env.run_slices();
      repeat (200) @(posedge clk_i);
      stream_on = 0;
    end
    hold_b_periodic(1);
  join
  env.mems[1].hold_b = 0;
  env.wait_quiet(400);
  watch_order = 0;
  $display("[%0d] %s: %0d writes queued, %0d taken, %0d read values", cycle, test_name, sent,
           taken_write_cycle.size(), rdval_cycle.size());
  if (rdval_cycle.size() != 40) fail($sformatf("%0d read values taken, expected 40", rdval_cycle.size()));
  foreach (env.slices[s]) begin
    foreach (env.slices[s].results[i]) begin
      qtm_slice_result result = env.slices[s].results[i];
      longint r_cycle = result.rsp_cycle;
      if (i == 0) continue;
      if (!result.done || result.rresp != RSP_OKAY) begin
        fail($sformatf("slice %0d SCRATCH read %0d not answered OKAY", s, i));
        continue;
      end
      if (i > rdval_cycle.size()) break;
      foreach (taken_write_cycle[w]) begin
        longint b;
        if (taken_write_cycle[w] >= rdval_cycle[i-1]) break;
        b = b_cycle_at(s, taken_write_addr[w], taken_write_cycle[w]);
        checked++;
        if (b < 0) fail($sformatf("slice %0d: write to %010h taken at %0d has no B", s, taken_write_addr[w],
                                  taken_write_cycle[w]));
        else if (b >= r_cycle)
          fail($sformatf("slice %0d: read value taken at %0d reached it at %0d, before the B at %0d of the write taken at %0d",
                         s, rdval_cycle[i-1], r_cycle, b, taken_write_cycle[w]));
      end
    end
  end
  $display("[%0d] %s: %0d write and read pairs checked", cycle, test_name, checked);
  if (checked == 0) fail("no write was taken before a read value");
  foreach (env.slices[s]) env.slices[s].results.delete();
  foreach (env.mems[s]) env.mems[s].stall_percent = cfg.mem_stall_percent;
  env.ref_model.final_live = cfg.live_mask;
  finish_test();
endtask

// Held ops passed ahead of each inserted entry, from the cycle it could go
int passed_max = 0;
int passed_now = 0;
bit watch_inserts = 0;

always @(posedge clk_i) begin
  if (watch_inserts) begin
    if (dut.u_rdv_irq.take_block || dut.u_rdv_irq.take_event || dut.u_rdv_irq.take_done ||
        dut.u_rdv_irq.take_lost) begin
      passed_now = 0;
    end else if (dut.u_rdv_irq.take_accept && (dut.u_rdv_irq.block_active_q ||
                 (dut.u_rdv_irq.lost_q && dut.u_rdv_irq.free_any) ||
                 ((dut.u_rdv_irq.queue_valid || dut.u_rdv_irq.done_q) && dut.u_rdv_irq.room))) begin
      passed_now++;
      if (passed_now > passed_max) passed_max = passed_now;
    end
  end
end

// A hub event and a reflection are not held back by continuous acceptance
task automatic test_ring_event_order(); /*verilator no_inline_task*/
  int unsigned sent;
  longint vote_cycle = -1;
  int vote_index = -1;
  int irq_index[$];
  bit [63:0] words[NumSlices][4];
  qtm_pio_op ops[NumSlices][$];
  int unsigned pauses[NumSlices][$];
  int expect_resp[$];
  bit [63:0] rdata[NumSlices][$];
  logic [127:0] entry;
  cfg.skew_limit = 6000;
  cfg.peer_ack_timeout = 300;
  ring_bring_up(256);
  foreach (env.mems[s]) env.mems[s].stall_percent = 55;
  clear_order();
  passed_max = 0;
  passed_now = 0;
  watch_order = 1;
  watch_inserts = 1;
  stream_on = 1;
  $display("[%0d] %s: 8-byte writes on both ports, then a vote-out and a rendezvous round", cycle, test_name);
  fork
    short_write_stream(8, sent);
    hold_b_periodic(0);
    begin
      repeat (600) @(posedge clk_i);
      while (!dut.u_rdv_irq.urgent) @(posedge clk_i);
      fork
        env.regs.slice_ctl(1, 0, 0, 1);
        begin
          while (!(dut.u_rdv_irq.member_evt_i.valid && dut.u_rdv_irq.member_evt_i.code == EVT_VOTE_OUT))
            @(posedge clk_i);
          vote_cycle = cycle;
          // Interrupts taken after the vote-out, behind the writes already pending
          for (int i = 0; i < 4; i++) env.fabric.peers[i % 2].queue_other(PKT_INTERRUPT, cfg.in_window[i % 2], 0, 4);
        end
      join
      repeat (300) @(posedge clk_i);
      foreach (words[s, w]) words[s][w] = {$urandom, $urandom};
      foreach (ops[s]) begin
        if (s == 1) continue;
        for (int w = 0; w < 4; w++) begin
          ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRendezvous + 8 * w), words[s][w], w));
          pauses[s].push_back(5);
        end
      end
      expect_resp = '{RSP_OKAY, RSP_OKAY, RSP_OKAY, RSP_OKAY};
      run_local(ops, pauses, 3'b101, expect_resp, rdata);
      repeat (300) @(posedge clk_i);
      stream_on = 0;
    end
  join
  env.mems[0].hold_b = 0;
  env.wait_quiet(400);
  watch_order = 0;
  watch_inserts = 0;
  $display("[%0d] %s: %0d writes queued, at most %0d held ops passed ahead of an inserted entry", cycle,
           test_name, sent, passed_max);
  if (passed_max > 3) fail($sformatf("%0d held ops passed ahead of an inserted entry, bound 3", passed_max));

  // Ring order on slice 0: the vote-out ahead of every INTERRUPT taken after it
  for (int index = 0; index < 64; index++) begin
    if (!read_bytes(0, entry_addr(index, 256), 16, entry)) break;
    if (entry[8*8+:8] == 8'd2 && entry[8*10+:16] == 16'd15) vote_index = index;
    if (entry[8*8+:8] == 8'd1) irq_index.push_back(index);
  end
  if (vote_cycle < 0 || vote_index < 0) fail("no vote-out entry");
  else begin
    int after = 0;
    foreach (taken_irq_cycle[i]) if (taken_irq_cycle[i] > vote_cycle) after++;
    if (after == 0) fail("no INTERRUPT was taken after the vote-out");
    if (irq_index.size() != taken_irq_cycle.size())
      fail($sformatf("%0d INTERRUPT entries for %0d taken", irq_index.size(), taken_irq_cycle.size()));
    foreach (irq_index[i])
      if (i < taken_irq_cycle.size() && taken_irq_cycle[i] > vote_cycle && irq_index[i] < vote_index)
        fail($sformatf("INTERRUPT taken at %0d is entry %0d, ahead of the vote-out entry %0d", taken_irq_cycle[i],
                       irq_index[i], vote_index));
  end
  check_block(0, words, 3'b101, 1, "round under load");
  env.ref_model.final_live = 3'b101;
  foreach (env.mems[s]) env.mems[s].stall_percent = cfg.mem_stall_percent;
  finish_test();
endtask

// Rendezvous rounds while the ring is full: the done entry is not lost
task automatic test_ring_event_burst(); /*verilator no_inline_task*/
  bit [63:0] words[NumSlices][4];
  qtm_pio_op ops[NumSlices][$];
  int unsigned pauses[NumSlices][$];
  int expect_resp[$];
  bit [63:0] rdata[NumSlices][$];
  logic [127:0] entry;
  int unsigned overflows;
  int rounds = 10;
  ring_bring_up(4);
  for (int i = 0; i < 3; i++) env.fabric.peers[0].queue_other(PKT_INTERRUPT, cfg.in_window[0], 0, 2);
  env.wait_quiet(300);
  $display("[%0d] %s: ring holds 3 of 4 entries, %0d rendezvous rounds follow", cycle, test_name, rounds);
  foreach (ops[s]) begin
    for (int r = 0; r < rounds; r++) begin
      for (int w = 0; w < 4; w++) begin
        foreach (words[t]) words[t][w] = {32'(r), 16'(t), 16'(w)};
        ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRendezvous + 8 * w), words[s][w], 4 * r + w));
        pauses[s].push_back(5);
        expect_resp.push_back(RSP_OKAY);
      end
    end
    // Consume the three interrupts once every round is done
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRingConsumer), 64'd3, 4 * rounds));
    pauses[s].push_back(100);
    if (s == 0) expect_resp.push_back(RSP_OKAY);
  end
  expect_resp = expect_resp[0:4*rounds];
  run_local(ops, pauses, 3'b111, expect_resp, rdata);
  env.wait_quiet(300);
  for (int s = 0; s < NumSlices; s++) begin
    check_block(s, words, 3'b111, rounds, "last round");
    if (ring_entry(s, 3, 4, 8'd4, entry) && entry[31:0] != 32'(rounds))
      fail($sformatf("slice %0d: rendezvous-done entry carries sequence %0d, expected %0d", s, entry[31:0], rounds));
    if (read_bytes(s, entry_addr(4, 4), 16, entry) && entry[8*14+:16] == 16'd4)
      fail($sformatf("slice %0d: a second entry after the rendezvous-done entry", s));
  end
  read_event(EVT_RING_OVERFLOW, overflows);
  if (overflows != 0) fail($sformatf("EVT_RING_OVERFLOW counted %0d, expected none", overflows));
  env.ref_model.final_live = cfg.live_mask;
  finish_test();
endtask

// A RING_PRODUCER value reaches a slice after that slice has the B of every entry below it
task automatic test_ring_producer_order(); /*verilator no_inline_task*/
  qtm_pio_op ops[NumSlices][$];
  int checked = 0;
  ring_bring_up(256);
  foreach (env.mems[s]) env.mems[s].stall_percent = 40;
  env.mems[2].latency = 150;
  for (int i = 0; i < 120; i++) env.fabric.peers[i % 2].queue_other(PKT_INTERRUPT, cfg.in_window[i % 2], 0, 8);
  foreach (ops[s]) for (int i = 0; i < 30; i++) ops[s].push_back(local_op(0, 12'(qtm_reg_pkg::LocRegRingProducer), 0, i));
  foreach (env.slices[s]) begin
    env.slices[s].load(ops[s], 0);
    for (int i = 0; i < 30; i++) env.slices[s].pause[i] = $urandom_range(2, 20);
    env.slices[s].finished = 0;
  end
  $display("[%0d] %s: 120 INTERRUPTs while the slices read RING_PRODUCER", cycle, test_name);
  env.run_slices();
  env.wait_quiet(400);
  foreach (env.slices[s]) begin
    longint last = 0;
    foreach (env.slices[s].results[i]) begin
      qtm_slice_result result = env.slices[s].results[i];
      int unsigned producer = int'(result.rdata[15:0]);
      if (!result.done || result.rresp != RSP_OKAY) begin
        fail($sformatf("slice %0d producer read %0d not answered OKAY", s, i));
        continue;
      end
      if (producer > 120) fail($sformatf("slice %0d read producer %0d", s, producer));
      for (int e = 0; e < producer; e++) begin
        longint b = b_cycle_at(s, entry_addr(e, 256), 0);
        checked++;
        if (b < 0 || b >= result.rsp_cycle)
          fail($sformatf("slice %0d: producer %0d reached it at %0d, entry %0d has its B at %0d", s, producer,
                         result.rsp_cycle, e, b));
      end
      if (producer > last) last = producer;
    end
    if (last == 0 || last == 120) $display("[%0d] %s: slice %0d read producer values up to %0d", cycle,
                                            test_name, s, last);
  end
  $display("[%0d] %s: %0d entry and read pairs checked", cycle, test_name, checked);
  if (checked == 0) fail("no read saw a nonzero producer index");
  foreach (env.slices[s]) env.slices[s].results.delete();
  foreach (env.mems[s]) env.mems[s].stall_percent = cfg.mem_stall_percent;
  env.mems[2].latency = cfg.mem_latency;
  env.ref_model.final_live = cfg.live_mask;
  finish_test();
endtask

// A vote-out while the reflection's beats go out leaves a block whose mask and proposals agree
task automatic test_ring_reflect_capture(); /*verilator no_inline_task*/
  bit [63:0] words[NumSlices][4];
  qtm_pio_op ops[NumSlices][$];
  int unsigned pauses[NumSlices][$];
  int expect_resp[$];
  bit [63:0] rdata[NumSlices][$];
  int unsigned sent;
  bit [NumSlices-1:0] mask;
  logic [127:0] beat;
  longint first_beat = -1;
  longint last_beat = -1;
  longint live_drop = -1;
  cfg.peer_ack_timeout = 300;
  cfg.skew_limit = 6000;
  ring_bring_up(256);
  foreach (env.mems[s]) env.mems[s].stall_percent = 30;
  foreach (words[s, w]) words[s][w] = {$urandom, $urandom};
  foreach (ops[s]) begin
    for (int w = 0; w < 4; w++) begin
      ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRendezvous + 8 * w), words[s][w], w));
      pauses[s].push_back(5);
    end
  end
  expect_resp = '{RSP_OKAY, RSP_OKAY, RSP_OKAY, RSP_OKAY};
  stream_on = 1;
  $display("[%0d] %s: a round under write load, slice 1 voted out as its block goes out", cycle, test_name);
  fork
    short_write_stream(8, sent);
    hold_b_periodic(0);
    begin
      repeat (400) @(posedge clk_i);
      run_local(ops, pauses, 3'b111, expect_resp, rdata);
      repeat (300) @(posedge clk_i);
      stream_on = 0;
    end
    begin
      while (!dut.u_rdv_irq.block_active_q) @(posedge clk_i);
      env.regs.slice_ctl(1, 0, 0, 1);
    end
    begin
      while (!dut.u_rdv_irq.take_block) @(posedge clk_i);
      first_beat = cycle;
      while (!(dut.u_rdv_irq.take_block && dut.u_rdv_irq.block_last)) @(posedge clk_i);
      last_beat = cycle;
    end
    begin
      while (dut.member.live[1]) @(posedge clk_i);
      live_drop = cycle;
    end
  join
  env.mems[0].hold_b = 0;
  env.wait_quiet(400);
  $display("[%0d] %s: block beats from %0d to %0d, slice 1 left at %0d", cycle, test_name, first_beat, last_beat,
           live_drop);
  if (!(live_drop > first_beat && live_drop <= last_beat))
    fail("the vote-out did not fall between the first and last beat of the block");
  foreach (env.mems[s]) begin
    if (s == 1) continue;
    if (!read_bytes(s, BlockBase + 16 * 6, 16, beat)) begin
      fail($sformatf("slice %0d: block trailer not written", s));
      continue;
    end
    mask = beat[32+:NumSlices];
    $display("[%0d] %s: slice %0d block live mask %03b", cycle, test_name, s, mask);
    check_block(s, words, mask, 1, "block across a vote-out");
  end
  foreach (env.mems[s]) env.mems[s].stall_percent = cfg.mem_stall_percent;
  env.ref_model.final_live = 3'b101;
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_ring_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_rendezvous": test_rendezvous();
    "top_hub_events": test_hub_events();
    "top_interrupt_order": test_interrupt_order();
    "top_ring_full": test_ring_full();
    "top_reg_read_after_write": test_reg_read_after_write();
    "top_ring_event_order": test_ring_event_order();
    "top_ring_event_burst": test_ring_event_burst();
    "top_ring_producer_order": test_ring_producer_order();
    "top_ring_reflect_capture": test_ring_reflect_capture();
    "top_join": test_join(0);
    "top_join_force_clear": test_join(1);
    "top_join_stall": test_join_stall();
    "top_join_fail_commit_first": test_join_fail(1);
    "top_join_fail_marker_first": test_join_fail(0);
    "top_reset_global_idle": test_reset_global_idle();
    "top_reset_dest_idle": test_reset_dest(0);
    "top_reset_dest_traffic": test_reset_dest(1);
    "top_reset_soft_idle": test_reset_slice(0, 0);
    "top_reset_soft_traffic": test_reset_slice(0, 1);
    "top_reset_force_clear_idle": test_reset_slice(1, 0);
    "top_reset_force_clear_traffic": test_reset_slice(1, 1);
    default: found = 1'b0;
  endcase
endtask
