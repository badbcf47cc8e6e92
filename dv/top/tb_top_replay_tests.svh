// Replay tests

// Queue reads from one peer and keep each request with its window offset
task automatic queue_reads(int peer, int count, int unsigned len, inout qtm_packet reqs[$],
                           inout int unsigned offsets[$]);
  for (int i = 0; i < count; i++) begin
    int unsigned offset = (i % 48) * 'h200 + 'h40 * peer;
    env.fabric.peers[peer].queue_other(PKT_READ_REQ, cfg.in_window[peer], offset, len);
    reqs.push_back(env.fabric.peers[peer].pending[$]);
    offsets.push_back(offset);
  end
endtask

// Check every READ_RSP of one peer against the slices' memory
task automatic check_reads(int peer, input qtm_packet reqs[$], input int unsigned offsets[$]);
  int errors_at_start = test_errors;
  foreach (reqs[i]) begin
    check_read_rsp(peer, reqs[i], offsets[i]);
    if (test_errors - errors_at_start > 4) begin
      fail($sformatf("giving up on the READ_RSPs to peer %0d after %0d of %0d", peer, i + 1,
                     reqs.size()));
      break;
    end
  end
  if (env.sb.rsp_delivered[peer] != reqs.size())
    fail($sformatf("%0d READ_RSPs delivered to peer %0d, expected %0d", env.sb.rsp_delivered[peer],
                   peer, reqs.size()));
endtask

// Wait until every peer has as many READ_RSPs as it asked for, or the cycle limit
task automatic wait_read_rsps(input qtm_packet reqs[NumPorts][$], input int unsigned limit);
  longint start = cycle;
  bit waiting;
  do begin
    @(posedge clk_i);
    waiting = 0;
    for (int p = 0; p < NumPorts; p++) if (env.sb.rsp_delivered[p] < reqs[p].size()) waiting = 1;
  end while (waiting && cycle - start < limit);
  if (waiting) $display("[%0d] %s: READ_RSPs still missing after %0d cycles", cycle, test_name, limit);
endtask

// Requesters on both ports lose their sync READ_RSPs, and the first resends too, while they read
// until the slots run out. Every slot then holds a response waiting behind a sync packet, and
// only the second replays of the two sync packets can free them.
task automatic test_replay_slot_starve(); /*verilator no_inline_task*/
  qtm_packet reqs[NumPorts][$];
  int unsigned offsets[NumPorts][$];
  int reads = 48;
  cfg.weight_write = 0;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_bad = 0;
  cfg.weight_local = 100;
  cfg.ack_timeout = 8000;
  cfg.peer_window = 32;
  cfg.peer_ack_timeout = 1500;
  cfg.peer_max_sends = 40;
  start_program(4);
  bring_up();
  for (int p = 0; p < NumPorts; p++) begin
    env.fabric.peers[p].drop_sync = 2;
    queue_reads(p, reads, 256, reqs[p], offsets[p]);
  end
  $display("[%0d] %s: %0d reads queued on each peer, both sync READ_RSPs to be dropped twice", cycle,
           test_name, reads);
  fork
    begin
      env.run_slices();
      env.wait_quiet(600, 400000);
    end
    begin
      int fewest = NumSlots;
      while (env.sb.rsp_delivered[0] + env.sb.rsp_delivered[1] < 2 * reads) begin
        @(posedge clk_i);
        if ($countones(dut.u_buf.u_alloc.free_q) < fewest) begin
          fewest = $countones(dut.u_buf.u_alloc.free_q);
          $display("[%0d] %s: %0d slots free", cycle, test_name, fewest);
        end
      end
    end
  join_any
  $display("[%0d] %s: %0d resends, READ_RSPs delivered %0d and %0d", cycle, test_name,
           env.sb.resends[0] + env.sb.resends[1], env.sb.rsp_delivered[0],
           env.sb.rsp_delivered[1]);
  for (int p = 0; p < NumPorts; p++) begin
    if (env.fabric.peers[p].drop_sync != 0) fail($sformatf("peer %0d saw fewer than two sync copies", p));
    if (env.fabric.peers[p].downs != 0) fail($sformatf("peer %0d took the hub down", p));
    check_reads(p, reqs[p], offsets[p]);
  end
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Slots held by nobody, free or waiting in an allocation offer
function automatic int unheld_slots();
  return $countones(dut.u_buf.u_alloc.free_q) + $countones(dut.u_buf.u_alloc.offer_valid_q);
endfunction

// Read once from peer 0 with its copies on port 0 held, and act when the replay is asked
task automatic read_with_replay(int unsigned offset, bit reset_dest, ref qtm_packet reqs[$],
                                ref int unsigned offsets[$]);
  bit [ApbDataWidth-1:0] value;
  env.fabric.peers[0].hold_port = 0;
  env.fabric.peers[0].hold_until = cycle + 1000000;
  queue_reads(0, 1, 160, reqs, offsets);
  offsets[$] = offset;
  reqs[$].addr = {WindowWidth'(cfg.in_window[0]), OffsetWidth'(offset)};
  while (!(dut.replay.req_valid && dut.replay.req_ready)) @(posedge clk_i);
  $display("[%0d] %s: replay of entry %0d asked, releasing the held copy", cycle, test_name,
           dut.replay.req_entry);
  env.fabric.peers[0].hold_until = cycle;
  if (reset_dest) begin
    value = 0;
    value[qtm_reg_pkg::DestCmdNodeLsb+:8] = cfg.peer_node[0];
    value[qtm_reg_pkg::DestCmdResetLsb] = 1;
    env.apb.write(qtm_reg_pkg::RegDestCmd, value);
    do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
    $display("[%0d] %s: destination %02h reset during the replay", cycle, test_name,
             cfg.peer_node[0]);
  end
  if (!dut.replay.done_valid) begin
    $display("[%0d] %s: replay still in flight", cycle, test_name);
  end else begin
    fail("replay answered before the late ACK or the reset could meet it");
  end
  env.fabric.peers[0].hold_port = -1;
endtask

// A READ_RSP's ACK comes back after its replay was asked, and in a second round its destination
// is reset during the replay, while the slices write to the other peer. Afterwards a burst of
// reads reuses the entries and slots. No data may reach the wrong packet, and no slot or entry
// may be lost.
task automatic test_replay_late_ack(); /*verilator no_inline_task*/
  qtm_packet reqs[$];
  int unsigned offsets[$];
  qtm_packet burst[NumPorts][$];
  int unsigned burst_offsets[NumPorts][$];
  int delivered[NumPorts];
  int delivered_before;
  int unheld_at_start;
  int unsigned drops_before;
  int unsigned drops;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.ack_timeout = 1500;
  cfg.mem_latency = 400;
  cfg.mem_latency_jitter = 0;
  env.build_program(40);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 1;
    env.plan[i].build(cfg);
  end
  env.deal('{0, 4, 8});
  foreach (env.slices[s]) env.slices[s].pause[10] = 2000;
  bring_up();
  // Receive staging keeps a slot per port ready, so count against the idle hub
  repeat (20) @(posedge clk_i);
  unheld_at_start = unheld_slots();
  fork
    env.run_slices();
    begin
      $display("[%0d] %s: late ACK during a replay", cycle, test_name);
      read_with_replay('h300, 1'b0, reqs, offsets);
      env.wait_quiet(600, 100000);
      check_read_rsp(0, reqs[0], offsets[0]);
      delivered_before = env.sb.rsp_delivered[0];
      $display("[%0d] %s: destination reset during a replay", cycle, test_name);
      env.fabric.peers[0].allow_resync = 1;
      read_with_replay('h700, 1'b1, reqs, offsets);
    end
  join
  env.wait_quiet(600, 200000);
  if (env.sb.rsp_delivered[0] > delivered_before) check_read_rsp(0, reqs[1], offsets[1]);
  $display("[%0d] %s: %0d slots unheld after the replays, %0d at the start", cycle, test_name,
           unheld_slots(), unheld_at_start);
  if (unheld_slots() != unheld_at_start)
    fail($sformatf("%0d slots lost", unheld_at_start - unheld_slots()));

  // Every slot left for acceptance must still take a read, half from each peer so that the
  // credits of one transmitter do not limit them. The inbound queue keeps an entry for every
  // undecided slot and two for replays, so a few of the burst can be dropped and sent again.
  read_event(EVT_NO_RESOURCE, drops_before);
  $display("[%0d] %s: %0d reads at once", cycle, test_name, NumSlots - NumPorts);
  cfg.peer_window = 32;
  foreach (env.mems[s]) env.mems[s].latency = 20;
  for (int p = 0; p < NumPorts; p++) begin
    delivered[p] = env.sb.rsp_delivered[p];
    queue_reads(p, (NumSlots - NumPorts) / NumPorts, 64, burst[p], burst_offsets[p]);
  end
  env.wait_quiet(600, 100000);
  for (int p = 0; p < NumPorts; p++) begin
    if (env.sb.rsp_delivered[p] - delivered[p] != burst[p].size())
      fail($sformatf("%0d of %0d READ_RSPs of the burst delivered to peer %0d",
                     env.sb.rsp_delivered[p] - delivered[p], burst[p].size(), p));
    foreach (burst[p][i]) check_read_rsp(p, burst[p][i], burst_offsets[p][i]);
  end
  read_event(EVT_NO_RESOURCE, drops);
  $display("[%0d] %s: %0d reads of the burst dropped for resources", cycle, test_name,
           drops - drops_before);
  if (unheld_slots() != unheld_at_start)
    fail($sformatf("%0d slots lost after the burst", unheld_at_start - unheld_slots()));
  finish_test();
endtask

// Reads are open when slice 2's join commits. Slice 2 was never handed those reads, so their
// verdicts must rest on slices 0 and 1 alone. Reads accepted after the commit are fetched from all
// three slices.
task automatic test_join_read_open(); /*verilator no_inline_task*/
  qtm_pio_op ops[NumSlices][$];
  int unsigned pauses[NumSlices][$];
  int expect_resp[NumSlices][$];
  bit [63:0] rdata[NumSlices][$];
  bit [63:0] value = {$urandom, $urandom};
  qtm_packet reqs[NumPorts][$];
  int unsigned offsets[NumPorts][$];
  int log_start;
  int unsigned voteouts;
  cfg.skew_limit = 3000;
  cfg.mem_write_timeout = 2000;
  ring_bring_up(64);
  join_prepare(0);
  join_start(log_start);
  env.wait_quiet(300);
  check_join_writes(0, log_start);
  env.mems[JoinSlice].mem = env.mems[0].mem;
  read_event(EVT_VOTE_OUT, voteouts);

  // Open reads that the live slices answer slowly, then commit while they are open
  foreach (env.mems[s]) env.mems[s].latency = 800;
  for (int p = 0; p < NumPorts; p++) queue_reads(p, 6, 256, reqs[p], offsets[p]);
  while (dut.u_read_cmp.holding == '0) @(posedge clk_i);
  repeat (100) @(posedge clk_i);
  $display("[%0d] %s: %0d slots open at the commit", cycle, test_name,
           $countones(dut.u_read_cmp.holding));
  for (int s = 0; s < NumSlices; s++) begin
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegJoin), 0, 1));
    pauses[s].push_back(10 * s);
    expect_resp[s].push_back(RSP_OKAY);
    ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegScratch), value, 2));
    pauses[s].push_back(0);
    expect_resp[s].push_back(RSP_OKAY);
  end
  run_each(ops, pauses, expect_resp, rdata);
  wait_members(3'b111, 3'b000, "after the commit");
  if (dut.u_read_cmp.holding == '0) fail("every read was decided before the commit");

  // Reads after the commit
  foreach (env.mems[s]) env.mems[s].latency = 20;
  for (int p = 0; p < NumPorts; p++) queue_reads(p, 6, 256, reqs[p], offsets[p]);
  wait_read_rsps(reqs, 40000);
  env.wait_quiet(300);
  for (int p = 0; p < NumPorts; p++) check_reads(p, reqs[p], offsets[p]);
  wait_members(3'b111, 3'b000, "after the reads");
  expect_event(EVT_VOTE_OUT, voteouts, voteouts);
  expect_event(EVT_MISCOMPARE, 0, 0);
  check_same_memory(0, JoinSlice, "end of test");

  // Slice 2 missed the writes while it was out, so only its own check above covers it
  cfg.live_mask[JoinSlice] = 0;
  env.ref_model.final_live = 3'b111;
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_replay_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_replay_slot_starve": test_replay_slot_starve();
    "top_replay_late_ack": test_replay_late_ack();
    "top_join_read_open": test_join_read_open();
    default: found = 1'b0;
  endcase
endtask
