// Probation, read verdict and join stall tests

// Software sets a probation bit and clears it again; a DMR miscompare then halts the hub
task automatic test_probation_clear(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  cfg.live_mask = 3'b011;
  cfg.probation = 3'b010;
  cfg.weight_read = 5;
  cfg.weight_irq = 0;
  bring_up();

  // Clear the bit before any op, so that the reference model sees no probation at all
  env.apb.read(qtm_reg_pkg::RegProbation, value);
  if (value[NumSlices-1:0] != 3'b010) fail($sformatf("PROBATION reads %03b after bring-up", value[NumSlices-1:0]));
  env.apb.write(qtm_reg_pkg::RegProbation, 0);
  env.apb.read(qtm_reg_pkg::RegProbation, value);
  if (value[NumSlices-1:0] != 0) fail($sformatf("PROBATION reads %03b after the clear", value[NumSlices-1:0]));
  cfg.probation = 3'b000;
  $display("[%0d] %s: probation bit of slice 1 set, then cleared", cycle, test_name);

  // Slice 1 diverges on a write; with neither bit set the miscompare must halt, not vote slice 1 out
  cfg.diverge_slice = 1;
  env.build_program(30);
  cfg.diverge_op = 10;
  while (!env.plan[cfg.diverge_op].is_write() || env.plan[cfg.diverge_op].is_bad()) cfg.diverge_op++;
  env.deal('{0, 25, 5});
  if (!env.ref_model.halt) fail("the reference model does not expect a halt");
  env.run_slices();
  env.wait_quiet();
  expect_event(EVT_MISCOMPARE, 1);
  expect_event(EVT_VOTE_OUT, 0, 0);
  expect_event(EVT_HALT, 1);
  finish_test();
endtask

// Number of read bursts a slice got at one address
function automatic int reads_at(int slice, bit [MemAddrWidth-1:0] addr);
  int count = 0;
  foreach (env.mems[slice].reads[i]) if (env.mems[slice].reads[i].addr == addr) count++;
  return count;
endfunction

// The reference returns a wrong slot and is voted out by software while the other live slices are
// still returning it. Neither has matched a stored word, so none is promoted and the slot is
// fetched again from the survivors: +live=111 leaves two of them, +live=011 one.
task automatic test_reference_left(); /*verilator no_inline_task*/
  bit [NumSlices-1:0] live = 3'b111;
  bit [NumSlices-1:0] survivors;
  bit [MemAddrWidth-1:0] addr;
  int unsigned offset;
  int unsigned len = 128;
  qtm_read_req req;
  void'($value$plusargs("live=%b", live));
  survivors = live & ~3'b001;
  cfg.live_mask = live;
  cfg.weight_read = 0;
  start_program(6);
  set_latency(20, 120, 140);
  if ($countones(survivors) == 1) env.sb.reads.min_agree = 1;
  bring_up();
  env.run_slices();

  // Slice 0 answers first and wrongly; the others stop before their third beat
  draw_page_read(offset, len);
  addr = slice_addr(0, offset) & ~40'h1f;
  env.mems[0].diverge(DIVERGE_WHOLE, addr, 0);
  for (int s = 1; s < NumSlices; s++) begin
    if (!live[s]) continue;
    env.mems[s].stall_addr = addr;
    env.mems[s].stall_beat = 2;
  end
  queue_read(0, offset, len);
  for (int s = 1; s < NumSlices; s++) while (live[s] && env.mems[s].stalled_cycle < 0) @(posedge clk_i);
  report_first_beats(addr);
  env.regs.slice_ctl(0, 0, 0, 1);
  wait_members(survivors, 3'b000, "software vote-out of the reference");
  $display("[%0d] %s: reference slice 0 voted out mid-slot, survivors %03b resume", cycle, test_name, survivors);
  foreach (env.mems[s]) env.mems[s].hold_r = 0;

  // The survivors fetch the slot again and their data is released
  expect_live(survivors);
  wait_reads();
  env.wait_quiet();
  for (int s = 1; s < NumSlices; s++)
    if (survivors[s] && reads_at(s, addr) < 2)
      fail($sformatf("slice %0d read %010h %0d times, expected a repeated fetch", s, addr, reads_at(s, addr)));
  req = read_req(0, 0);
  if (req == null || req.first_rsp == null) fail("the read was never answered");
  else if (req.first_rsp.addr[RspErrBit]) fail("the read was answered with the error flag");
  expect_event(EVT_VOTE_OUT, 1, 1);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// The ACK of a READ_RSP is lost and its replay disagrees. +live=111: the reference of the replay
// returns other data than the two other slices, so the replay is fetched once more and the majority
// sent. +live=001: the one live slice is fetched again and its data sent.
task automatic test_replay_reference(); /*verilator no_inline_task*/
  bit [NumSlices-1:0] live = 3'b111;
  bit [MemAddrWidth-1:0] addr;
  int unsigned offset = 'h4410;
  int unsigned len = 128;
  int fetches;
  byte unsigned data[$];
  qtm_read_req req;
  qtm_packet resend;
  void'($value$plusargs("live=%b", live));
  cfg.live_mask = live;
  cfg.ack_timeout = 1500;
  cfg.weight_read = 0;
  start_program(4);
  set_latency(20, 40, 60);
  addr = slice_addr(0, offset) & ~40'h1f;
  for (int i = 0; i < len; i++) data.push_back(8'($urandom()));
  if (live == 3'b001) env.sb.reads.min_agree = 1;
  bring_up();
  env.run_slices();
  env.fabric.peers[0].drop_rsp_acks = 1;
  queue_read(0, offset, len);
  wait_rsp(0, 0, 1);

  // The bytes change on every slice; in TMR the fastest slice then returns other data on the replay
  env.fabric.peers[0].queue_write(cfg.in_window[0], offset, data);
  if (live[0] && $countones(live) == 3) env.mems[0].diverge(DIVERGE_MID, addr, 0);
  $display("[%0d] %s: first READ_RSP seen, its ACK lost, bytes rewritten%s", cycle, test_name,
           $countones(live) == 3 ? ", slice 0 differs on the replay" : "");
  wait_rsp(0, 0, 2, 20000);
  wait_reads();
  env.wait_quiet();
  req = read_req(0, 0);
  if (req == null || req.rsps.size() < 2) begin
    fail("no replay was sent");
  end else begin
    resend = req.rsps[1];
    $display("[%0d] %s: replay %s", cycle, test_name, resend.describe());
    if (resend.seq != req.first_rsp.seq || resend.tag != req.first_rsp.tag)
      fail("the replay changed its sequence number or tag");
    if (resend.addr[RspErrBit] || resend.payload != data) fail("the replay does not carry the rewritten bytes");
  end

  // TMR needs a third fetch with another reference; simplex needs none
  for (int s = 0; s < NumSlices; s++) begin
    if (!live[s]) continue;
    fetches = reads_at(s, addr);
    $display("%s: slice %0d read %010h %0d times", test_name, s, addr, fetches);
    if ($countones(live) == 3 && fetches != 3) fail($sformatf("slice %0d fetched the slot %0d times, expected 3", s,
                                                              fetches));
    if ($countones(live) == 1 && fetches != 2) fail($sformatf("slice %0d fetched the slot %0d times, expected 2", s,
                                                              fetches));
  end
  expect_event(EVT_VOTE_OUT, 0, 0);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// The joining slice stalls on a replicated write: +hold=b withholds its B responses, +hold=w holds
// AW and W low. It must be dropped within the memory write timeout, the live slices must go on
// writing meanwhile, and its port must drain afterwards.
task automatic test_join_write_stall(); /*verilator no_inline_task*/
  string hold = "b";
  int errors_before;
  int log_start;
  int info;
  int live_writes;
  longint stall_from = -1;
  longint dropped;
  void'($value$plusargs("hold=%s", hold));
  cfg.mem_write_timeout = 1500;
  ring_bring_up(64);
  join_prepare(0);
  join_start(log_start);
  if (hold == "w") env.mems[JoinSlice].hold_w = 1;
  else env.mems[JoinSlice].hold_b = 1;
  live_writes = env.mems[0].log.size();
  join_traffic(20, 2);

  // The stall starts with the first write that the slice does not complete
  if (hold == "w") while (!env.mems[JoinSlice].vif.awvalid && !env.mems[JoinSlice].vif.wvalid) @(posedge clk_i);
  else while (env.mems[JoinSlice].b_q.size() == 0) @(posedge clk_i);
  stall_from = cycle;
  $display("[%0d] %s: slice 2 stalls on a replicated write (%s)", cycle, test_name,
           hold == "w" ? "AW and W held low" : "B withheld");
  errors_before = test_errors;
  wait_members(3'b011, 3'b000, "joining slice stalled on a write");
  dropped = cycle;
  live_writes = env.mems[0].log.size() - live_writes;
  if (test_errors == errors_before) begin
    $display("[%0d] %s: slice 2 dropped %0d cycles after its write stalled, slice 0 took %0d writes meanwhile", cycle,
             test_name, dropped - stall_from, live_writes);
    if (dropped - stall_from > cfg.mem_write_timeout + 300)
      fail($sformatf("dropped %0d cycles after the stall, limit %0d", dropped - stall_from, cfg.mem_write_timeout));
  end
  if (live_writes == 0) fail("the live slices took no write while slice 2 stalled");

  // The held write drains once the slice answers again, and the port completes a soft reset
  env.mems[JoinSlice].hold_w = 0;
  env.mems[JoinSlice].hold_b = 0;
  random_soft_reset(JoinSlice);
  join_traffic(10, 2);
  env.wait_quiet(300);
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

// A live slice withholds its B responses (+hold=w: holds AW and W low) while both peers send, with the
// memory timeouts at their reset value and the peers giving up after the reset ACK timeout and seven
// sends. The slice must be voted out within the write timeout, before any peer gives up, and no
// acknowledged write may be lost.
task automatic test_live_write_stall(); /*verilator no_inline_task*/
  string hold = "b";
  bit done;
  int errors_before;
  longint stall_from;
  longint dropped;
  cfg.mem_write_timeout = 8192;
  cfg.mem_read_timeout = 8192;
  cfg.peer_ack_timeout = 4096;
  cfg.peer_max_sends = 7;
  cfg.weight_read = 0;
  cfg.peer_len_max = 64;
  void'($value$plusargs("hold=%s", hold));
  start_program(20);
  bring_up();
  env.run_slices();
  $display("[%0d] %s: program done, both peers start sending", cycle, test_name);
  fork
    feed_peer_writes(300, done);
    begin
      // Stall slice 2 once the writes flow, and time its vote-out from its first B owed
      while (env.sb.inbound[0].size() + env.sb.inbound[1].size() < 40) @(posedge clk_i);
      if (hold == "w") begin
        env.mems[2].hold_w = 1;
        while (!env.mems[2].vif.awvalid && !env.mems[2].vif.wvalid) @(posedge clk_i);
      end else begin
        env.mems[2].hold_b = 1;
        while (env.mems[2].b_q.size() == 0) @(posedge clk_i);
      end
      stall_from = cycle;
      $display("[%0d] %s: slice 2 %s", cycle, test_name, hold == "w" ? "holds AW and W low" : "withholds its B");
      errors_before = test_errors;
      wait_members(3'b011, 3'b000, "live slice stalled on a write");
      dropped = cycle;
      if (test_errors == errors_before) begin
        $display("[%0d] %s: slice 2 voted out %0d cycles after its write stalled (write timeout %0d)", cycle,
                 test_name, dropped - stall_from, cfg.mem_write_timeout);
        if (dropped - stall_from > cfg.mem_write_timeout + 300)
          fail($sformatf("voted out %0d cycles after the stall, limit %0d", dropped - stall_from,
                         cfg.mem_write_timeout));
      end

      // Let the slice answer again, so that a missing vote-out ends the test instead of stopping the peers
      env.mems[2].hold_b = 0;
      env.mems[2].hold_w = 0;
    end
  join
  expect_live(3'b011);
  env.wait_quiet(800);
  expect_no_give_up();
  foreach (env.fabric.peers[p]) env.fabric.peers[p].check_give_ups();
  expect_event(EVT_MEM_TIMEOUT, 1, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_cover_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_probation_clear": test_probation_clear();
    "top_reference_left": test_reference_left();
    "top_replay_reference": test_replay_reference();
    "top_join_write_stall": test_join_write_stall();
    "top_live_write_stall": test_live_write_stall();
    default: found = 1'b0;
  endcase
endtask
