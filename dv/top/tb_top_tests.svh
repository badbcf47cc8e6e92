// Top-level test scenarios, selected by +test=NAME

qtm_env_cfg cfg;
qtm_env env;
string test_name;
int test_errors;

// Run flag of the forked load loops. Keep it out of the tasks, because in Verilator a forked loop
// never sees a later write to a local variable of the task that forked it.
bit loading;

// Count a test-level failure
function automatic void fail(string text);
  $error("%s: %s", test_name, text);
  test_errors++;
endfunction

// Hold the global reset, then release it; the caller's next drive lands in the first cycle after it
task automatic reset_hub(int unsigned cycles = 8);
  rst_ni <= 1'b0;
  repeat (cycles) @(posedge clk_i);
  rst_ni <= 1'b1;
  reset_release = cycle + 1;
endtask

task automatic bring_up();
  env.idle();
  reset_hub(10);
  env.regs.configure();
  $display("[%0d] %s: hub configured and enabled", cycle, test_name);
endtask

// Default program and slice models
task automatic start_program(int unsigned count);
  int unsigned skews[NumSlices];
  env.build_program(count);
  env.draw_skews(skews);
  env.deal(skews);
endtask

task automatic expect_membership(string when);
  bit [ApbDataWidth-1:0] status;
  env.regs.read_status(status);
  // The live mask after a halt is informative only
  if (!env.ref_model.halt && status[qtm_reg_pkg::StatusLiveLsb+:NumSlices] != env.ref_model.final_live)
    fail($sformatf("%s: live mask %03b, expected %03b", when, status[qtm_reg_pkg::StatusLiveLsb+:NumSlices],
                   env.ref_model.final_live));
  if (status[qtm_reg_pkg::StatusHaltLsb] != env.ref_model.halt)
    fail($sformatf("%s: STATUS.HALT %0d, expected %0d", when, status[qtm_reg_pkg::StatusHaltLsb],
                   env.ref_model.halt));
  if (halt_o != env.ref_model.halt) fail($sformatf("%s: halt_o %0d, expected %0d", when, halt_o, env.ref_model.halt));
endtask

task automatic read_event(evt_code_e code, output int unsigned count);
  bit [ApbDataWidth-1:0] value;
  env.apb.read(16'(qtm_reg_pkg::RegEvtCounts + 4 * code), value);
  count = value[15:0];
endtask

// Event counter against a bound from the scenario
task automatic expect_event(evt_code_e code, int unsigned at_least, int unsigned at_most = 32'hffff);
  int unsigned count;
  read_event(code, count);
  $display("[%0d] %s: %s counted %0d", cycle, test_name, code.name(), count);
  if (count < at_least || count > at_most)
    fail($sformatf("%s counted %0d, expected %0d to %0d", code.name(), count, at_least, at_most));
endtask

// Print every event counter that is not zero
task automatic report_events();
  string text = "";
  for (int code = 1; code < 28; code++) begin
    int unsigned count;
    evt_code_e name = evt_code_e'(code);
    read_event(name, count);
    if (count != 0) text = {text, $sformatf(" %s=%0d", name.name(), count)};
  end
  $display("[%0d] %s: event counters:%s", cycle, test_name, text);
endtask

task automatic finish_test(bit complete = 1);
  int total;
  report_events();
  env.final_check(complete);
  expect_membership("end of test");
  total = env.errors() + test_errors;
  $display("[%0d] %s: %0d errors", cycle, test_name, total);
  if (total == 0) $display("TEST PASSED tb_top");
  else $display("TEST FAILED tb_top (%s, %0d errors)", test_name, total);
  $finish;
endtask

// Scenarios -----------------------------------------------------------------

// Random PIO program from three skewed slices to both ports
task automatic test_pio_out(); /*verilator no_inline_task*/
  cfg.num_ops = 120;
  cfg.tx_stall_percent = 20;
  start_program(cfg.num_ops);
  bring_up();
  env.run_slices();
  $display("[%0d] %s: slices done", cycle, test_name);
  env.wait_quiet();
  finish_test();
endtask

// Busy ports: ACKs for a stream of peer writes share the port, 12 cycles plus 34 beats
task automatic test_pio_latency_busy(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 9};
  int worst = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.peer_len_min = 1;
  cfg.peer_len_max = 16;
  cfg.peer_window = 16;
  cfg.rx_gap_percent = 0;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.build_program(40);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 150 + $urandom_range(12);
  end
  env.sb.latency_from = 0;
  env.queue_peer_writes(0, 400, 0);
  env.queue_peer_writes(1, 400, 0);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  foreach (env.sb.latency[i]) if (env.sb.latency[i] > worst) worst = env.sb.latency[i];
  $display("[%0d] %s: measured PIO write to first flit latency %0d cycles worst case on busy ports (limit 12 + 34)",
           cycle, test_name, worst);
  if (worst > 12 + 34) fail($sformatf("latency %0d cycles exceeds 12 + 34", worst));
  finish_test();
endtask

// Large skew and long stalls: the leader fills its queue and waits for the others
task automatic test_pio_skew(); /*verilator no_inline_task*/
  cfg.skew_limit = 40000;
  cfg.skew_max = '{0, 600, 1500};
  cfg.stall_percent = 30;
  cfg.stall_max = 150;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.max_writes_out = 64;
  env.build_program(150);
  env.deal('{0, 600, 1500});
  env.queue_peer_writes(0, 30, 1);
  env.queue_peer_writes(1, 30, 1);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  expect_event(EVT_VOTE_OUT, 0, 0);
  finish_test();
endtask

// Slice-visible registers: every listed, reserved and unlisted offset, all sizes
task automatic test_local_regs(); /*verilator no_inline_task*/
  cfg.weight_write = 10;
  cfg.weight_irq = 0;
  cfg.weight_read = 5;
  cfg.weight_local = 80;
  cfg.weight_bad = 5;
  start_program(120);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  finish_test();
endtask

// Idle bound port: PIO write to first flit within 12 cycles
task automatic test_pio_latency(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 9};
  int worst = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.num_ops = 40;
  env.build_program(cfg.num_ops);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 300 + $urandom_range(12);
  end
  env.sb.latency_from = 0;
  bring_up();
  env.run_slices();
  env.wait_quiet();
  foreach (env.sb.latency[i]) if (env.sb.latency[i] > worst) worst = env.sb.latency[i];
  $display("[%0d] %s: measured PIO write to first flit latency %0d cycles worst case (limit 12)", cycle, test_name,
           worst);
  if (env.sb.latency.size() != cfg.num_ops) fail($sformatf("%0d latencies measured", env.sb.latency.size()));
  if (worst > 12) fail($sformatf("latency %0d cycles exceeds 12", worst));
  finish_test();
endtask

// Remote writes of 1 to 512 bytes at every alignment from both ports
task automatic test_inbound_writes(); /*verilator no_inline_task*/
  cfg.weight_read = 0;
  cfg.weight_bad = 0;
  start_program(20);
  env.queue_peer_writes(0, 70, 1);
  env.queue_peer_writes(1, 70, 1);
  // Every alignment of a short and a staged payload
  for (int a = 0; a < 32; a++) begin
    byte unsigned data[$];
    for (int b = 0; b < 1 + a % 16; b++) data.push_back(8'($urandom()));
    env.fabric.peers[a % 2].queue_write(cfg.in_window[a%2], 'h6000 + a * 65, data);
    data.delete();
    for (int b = 0; b < 17 + a; b++) data.push_back(8'($urandom()));
    env.fabric.peers[1 - a % 2].queue_write(cfg.in_window[1-a%2], 'h7000 + a * 97, data);
  end
  bring_up();
  env.run_slices();
  env.wait_quiet();
  finish_test();
endtask

// Faults on both directions: drop, corrupt, duplicate, delay, lost ACKs, out-of-window probes
task automatic test_ack_faults(); /*verilator no_inline_task*/
  int unsigned crc_count;
  int corrupt_sent = 0;
  cfg.fault_drop_percent = 4;
  cfg.fault_corrupt_percent = 4;
  cfg.fault_dup_percent = 5;
  cfg.fault_delay_percent = 4;
  cfg.fault_rx_drop_percent = 4;
  cfg.fault_ack_drop_percent = 4;
  cfg.other_port_percent = 30;
  cfg.rx_gap_percent = 0;
  cfg.weight_read = 5;
  start_program(80);
  env.queue_peer_writes(0, 50, 0);
  env.queue_peer_writes(1, 50, 0);
  bring_up();
  fork
    env.run_slices();
    begin
      repeat (9000) @(posedge clk_i);
      env.fabric.peers[0].send_probe(0);
      env.fabric.peers[1].send_probe(1);
      repeat (6000) @(posedge clk_i);
      env.fabric.peers[1].send_probe(0);
      env.fabric.peers[0].send_probe(1);
    end
  join
  env.wait_quiet();
  read_event(EVT_CRC, crc_count);
  corrupt_sent = env.fabric.peers[0].corrupted + env.fabric.peers[1].corrupted;
  $display("[%0d] %s: %0d corrupted packets sent, %0d CRC errors counted by the hub", cycle, test_name, corrupt_sent,
           crc_count);
  if (corrupt_sent != 0 && (crc_count == 0 || crc_count > corrupt_sent))
    fail($sformatf("EVT_CRC count %0d for %0d corrupted packets", crc_count, corrupt_sent));
  expect_event(EVT_OUT_OF_WINDOW, 4);
  expect_event(EVT_RX_DROP, 0);
  expect_event(EVT_MALFORMED, 0, 0);
  expect_event(EVT_BAD_DST, 0, 0);
  finish_test();
endtask

// Corrupted packets one at a time: each is dropped and counted once
task automatic test_crc_errors(); /*verilator no_inline_task*/
  int unsigned count;
  int unsigned crc_before;
  start_program(4);
  env.queue_peer_writes(0, 3, 0);
  env.queue_peer_writes(1, 3, 0);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  read_event(EVT_CRC, crc_before);
  for (int i = 0; i < 48; i++) begin
    int peer = i % 2;
    int port = (i / 2) % 2;
    int unsigned len = i < 8 ? 1 + i : $urandom_range(512, 1);
    int unsigned position = i < 16 ? i * 8 + $urandom_range(7) : $urandom_range((16 + len) * 8 - 1);
    env.fabric.peers[peer].send_corrupt(port, len, position);
    while (env.fabric.sources[port].queue.size() != 0) @(posedge clk_i);
    repeat (60) @(posedge clk_i);
    read_event(EVT_CRC, count);
    if (count != crc_before + i + 1)
      fail($sformatf("corrupted packet %0d (peer %0d, port %0d, %0d bytes, bit %0d): EVT_CRC %0d, expected %0d", i,
                     peer, port, len, position, count, crc_before + i + 1));
  end

  // Then corrupted copies among good packets, back to back on both ports
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  cfg.fault_corrupt_percent = 15;
  cfg.other_port_percent = 50;
  env.queue_peer_writes(0, 40, 0);
  env.queue_peer_writes(1, 40, 0);
  env.wait_quiet();
  read_event(EVT_CRC, count);
  $display("[%0d] %s: %0d corrupted packets in all, EVT_CRC rose by %0d", cycle, test_name,
           env.fabric.peers[0].corrupted + env.fabric.peers[1].corrupted, count - crc_before);
  if (count - crc_before != env.fabric.peers[0].corrupted + env.fabric.peers[1].corrupted)
    fail($sformatf("EVT_CRC rose by %0d for %0d corrupted packets", count - crc_before,
                   env.fabric.peers[0].corrupted + env.fabric.peers[1].corrupted));
  finish_test();
endtask

// Random backpressure on every AXI and stream channel
task automatic test_backpressure(); /*verilator no_inline_task*/
  cfg.mem_stall_percent = 35;
  cfg.mem_latency = 60;
  cfg.mem_latency_jitter = 40;
  cfg.tx_stall_percent = 45;
  cfg.rx_gap_percent = 40;
  start_program(80);
  foreach (env.slices[s]) begin
    env.slices[s].bready_percent = 50;
    env.slices[s].rready_percent = 50;
  end
  foreach (env.mems[s]) begin
    env.mems[s].stall_percent = cfg.mem_stall_percent;
    env.mems[s].latency = cfg.mem_latency;
  end
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_percent = cfg.tx_stall_percent;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = cfg.rx_gap_percent;
  env.queue_peer_writes(0, 40, 1);
  env.queue_peer_writes(1, 40, 1);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  finish_test();
endtask

// Global reset in mid-traffic, accesses in the first cycle after it, peers that keep sending
task automatic test_reset_global(); /*verilator no_inline_task*/
  qtm_pio_op probe;
  bit [ApbDataWidth-1:0] id_value;
  bit slverr;
  int acks_before;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.peer_ack_timeout = 700;
  start_program(40);
  env.queue_peer_writes(0, 60, 0);
  env.queue_peer_writes(1, 8, 0);
  bring_up();
  env.run_slices();
  env.sb.check_responses();
  while (!env.fabric.peers[1].idle() && cycle < 60000) @(posedge clk_i);

  // Reset with packets in flight both ways; peer 1 is idle by now
  $display("[%0d] %s: global reset in mid-traffic, peer 0 has %0d packets unacknowledged", cycle, test_name,
           env.fabric.peers[0].outstanding.size());
  env.cov.sample_reset(RESET_GLOBAL);
  env.fabric.peers[1].allow_resync = 1;
  env.sb.reset_inbound();
  env.idle();
  reset_hub(6);

  // First cycle after reset: APB read and a PIO write
  fork
    env.apb.transfer(0, qtm_reg_pkg::RegId, 0, id_value, slverr);
    begin
      qtm_pio_op single[$];
      probe = env.plan[0].clone();
      probe.index = 0;
      single.push_back(probe);
      env.slices[0].load(single, 0);
      env.slices[0].eager = 1;
      env.slices[0].run_program();
    end
  join
  if (id_value != qtm_reg_pkg::IdValue || slverr) fail($sformatf("ID read in the first cycle: %08h", id_value));
  if (env.slices[0].results[0].bresp != RSP_SLVERR) fail("PIO write of a disabled hub not answered SLVERR");

  // The disabled hub answers nothing, so peer 0's retries run out and it restarts its stream
  acks_before = env.fabric.peers[0].acked_ok + env.fabric.peers[1].acked_ok;
  while (env.fabric.peers[0].downs == 0 && cycle < reset_release + 20000) @(posedge clk_i);
  if (env.fabric.peers[0].acked_ok + env.fabric.peers[1].acked_ok != acks_before)
    fail("the disabled hub acknowledged a packet");
  if (env.fabric.peers[0].downs == 0) fail("peer 0 never gave up on the disabled hub");

  // New incarnation base, a second program, and peer 1 resumes its old stream
  cfg.inc_base = cfg.inc_base + 8'd9;
  env.sb.restart_outbound();
  foreach (env.fabric.peers[p]) env.fabric.peers[p].restart_wire();
  env.slices[0].eager = 0;
  start_program(40);
  env.regs.configure();
  env.queue_peer_writes(1, 20, 0);
  env.queue_peer_writes(0, 20, 0);
  env.run_slices();
  env.wait_quiet();
  $display("[%0d] %s: peer 0 went down %0d times, peer 1 saw %0d RESYNC", cycle, test_name,
           env.fabric.peers[0].downs, env.fabric.peers[1].resyncs_seen);
  if (env.fabric.peers[1].resyncs_seen == 0) fail("peer 1 resumed its old stream and was not asked to resynchronize");
  if (env.fabric.peers[0].resyncs_seen != 0) fail("peer 0 restarted with a sync packet and still got RESYNC");
  expect_event(EVT_RESYNC_SENT, 1);
  finish_test();
endtask

// Soft reset of a voted-out slice whose B responses are still outstanding
task automatic test_soft_reset(bit force_clear); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  qtm_pio_op probe;
  qtm_pio_op single[$];
  int polls = 0;
  cfg.mem_write_timeout = 3000;
  cfg.weight_read = 0;
  start_program(10);
  env.ref_model.final_live = 3'b011;
  bring_up();
  env.run_slices();

  // Inbound traffic with slice 2's B responses held back
  env.mems[2].hold_b = 1;
  env.queue_peer_writes(0, 30, 0);
  env.queue_peer_writes(1, 30, 0);

  // Slice 2 times out on its held B responses
  while (halt_o == 0 && polls < 200) begin
    env.regs.read_status(value);
    if (value[qtm_reg_pkg::StatusLiveLsb+:NumSlices] == 3'b011) break;
    repeat (100) @(posedge clk_i);
    polls++;
  end
  if (value[qtm_reg_pkg::StatusLiveLsb+:NumSlices] != 3'b011) fail("slice 2 was not voted out by its memory timeout");
  if (env.mems[2].b_q.size() == 0) fail("slice 2 had no responses outstanding at its vote-out");
  $display("[%0d] %s: slice 2 voted out with %0d B responses held", cycle, test_name, env.mems[2].b_q.size());

  // Request the soft reset; it must wait for the outstanding responses
  env.cov.sample_reset(force_clear ? RESET_FORCE_CLEAR : RESET_SOFT);
  env.regs.slice_ctl(2, 1, 0, 0);
  repeat (500) @(posedge clk_i);
  env.apb.read(qtm_reg_pkg::RegSliceCtl, value);
  if (!value[2*8+qtm_reg_pkg::SliceCtlSoftResetLsb]) fail("soft reset completed with responses outstanding");
  if (!value[2*8+qtm_reg_pkg::SliceCtlBusyLsb]) fail("BUSY clear with responses outstanding");
  if (force_clear) begin
    // The link controller is held in reset: its responses never come
    env.mems[2].flush();
    env.regs.slice_ctl(2, 0, 1, 0);
  end else begin
    env.mems[2].hold_b = 0;
  end
  polls = 0;
  do begin
    env.apb.read(qtm_reg_pkg::RegSliceCtl, value);
    polls++;
  end while (value[2*8+qtm_reg_pkg::SliceCtlSoftResetLsb] && polls < 2000);
  if (value[2*8+qtm_reg_pkg::SliceCtlSoftResetLsb]) fail("soft reset did not complete");
  if (value[2*8+qtm_reg_pkg::SliceCtlBusyLsb]) fail("BUSY still set after the soft reset");
  env.mems[2].hold_b = 0;

  // Access as soon as the completion is seen: the slice is not live
  probe = env.plan[0].clone();
  single.push_back(probe);
  env.slices[2].load(single, 0);
  env.slices[2].eager = 1;
  env.slices[2].run_program();
  if (env.slices[2].results[0].bresp != RSP_SLVERR && env.slices[2].results[0].rresp != RSP_SLVERR)
    fail("access after the soft reset not answered SLVERR");
  env.slices[2].results.delete();
  env.ref_model.slice_expect[2].delete();
  env.wait_quiet();
  expect_event(EVT_MEM_TIMEOUT, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// A slice memory answers a replicated write with SLVERR: that slice is voted out
task automatic test_mem_error(); /*verilator no_inline_task*/
  cfg.weight_read = 0;
  start_program(10);
  env.ref_model.final_live = 3'b101;
  bring_up();
  env.run_slices();
  env.queue_peer_writes(0, 10, 0);
  env.queue_peer_writes(1, 10, 0);
  while (env.mems[1].log.size() < 6) @(posedge clk_i);
  env.mems[1].error_b = 1;
  $display("[%0d] %s: slice 1 memory answers its next B with SLVERR", cycle, test_name);
  env.queue_peer_writes(0, 20, 1);
  env.queue_peer_writes(1, 20, 1);
  env.wait_quiet();
  expect_event(EVT_MEM_ERROR, 1, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// Access-table parity error on a window in use: packets dropped until software repairs the entry
task automatic test_acc_parity(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  int unsigned count;
  int polls = 0;
  cfg.weight_read = 0;
  start_program(10);
  env.queue_peer_writes(0, 10, 0);
  env.queue_peer_writes(1, 10, 0);
  bring_up();
  env.run_slices();
  env.wait_quiet(200);

  // Store peer 0's window with inverted parity while its long writes are in flight
  env.queue_peer_writes(0, 20, 0);
  env.queue_peer_writes(1, 20, 0);
  repeat (50) @(posedge clk_i);
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdInjectParityLsb);
  env.regs.window(cfg.in_window[0], cfg.peer_node[0], cfg.in_base[0], cfg.in_size, 1, 1);
  $display("[%0d] %s: window %0d stored with bad parity", cycle, test_name, cfg.in_window[0]);
  do begin
    repeat (200) @(posedge clk_i);
    read_event(EVT_ACC_PARITY, count);
    polls++;
  end while (count == 0 && polls < 50);
  if (count == 0) fail("no access-table parity error reported");

  // Repair: read the entry back into the staging registers and commit it again
  env.apb.write(qtm_reg_pkg::RegAccIndex, cfg.in_window[0]);
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdReadLsb);
  do env.apb.read(qtm_reg_pkg::RegAccCmd, value); while (value[qtm_reg_pkg::AccCmdBusyLsb]);
  if (!value[qtm_reg_pkg::AccCmdParityErrLsb]) fail("read-back of the bad entry shows no parity error");
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdCommitLsb);
  do env.apb.read(qtm_reg_pkg::RegAccCmd, value); while (value[qtm_reg_pkg::AccCmdBusyLsb]);
  $display("[%0d] %s: window %0d repaired", cycle, test_name, cfg.in_window[0]);
  env.wait_quiet();
  expect_event(EVT_ACC_PARITY, 1);
  foreach (env.fabric.peers[p]) if (env.fabric.peers[p].downs != 0) fail($sformatf("peer %0d gave up", p));
  finish_test();
endtask

// Configuration parity: a limit register stored with bad parity halts the hub
task automatic test_cfg_parity(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] cause;
  qtm_pio_op probe;
  qtm_pio_op single[$];
  int acks_before;
  longint written;
  cfg.weight_read = 0;
  start_program(10);
  env.queue_peer_writes(0, 5, 0);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  env.sb.check_responses();

  env.apb.write(qtm_reg_pkg::RegTest, 1 << qtm_reg_pkg::TestCfgParityInjectLsb);
  env.apb.write(qtm_reg_pkg::RegSkewLimit, cfg.skew_limit);
  written = cycle;
  while (!halt_o && cycle < written + 50) @(posedge clk_i);
  if (!halt_o) fail("no halt after the parity error");
  $display("[%0d] %s: halted %0d cycles after the APB write", cycle, test_name, cycle - written);
  env.apb.read(qtm_reg_pkg::RegHaltCause, cause);
  if (!cause[qtm_reg_pkg::HaltCauseHaltedLsb] || !cause[qtm_reg_pkg::HaltCauseCfgParityLsb] ||
      !cause[qtm_reg_pkg::HaltCauseFatalLsb])
    fail($sformatf("HALT_CAUSE %08h, expected halted, fatal and configuration parity", cause));
  expect_event(EVT_PARITY_FATAL, 1);

  // A halted hub answers PIO with SLVERR and acknowledges no packet
  acks_before = env.fabric.peers[1].acked_ok;
  env.queue_peer_writes(1, 2, 0);
  probe = env.plan[0].clone();
  probe.kind = OP_WRITE;
  probe.build(cfg);
  single.push_back(probe);
  env.slices[0].load(single, 0);
  env.slices[0].run_program();
  if (env.slices[0].results[0].bresp != RSP_SLVERR) fail("PIO write of a halted hub not answered SLVERR");
  repeat (4000) @(posedge clk_i);
  if (env.fabric.peers[1].acked_ok != acks_before) fail("the halted hub acknowledged a packet");
  env.slices[0].results.delete();
  env.ref_model.halt = 1;
  env.fabric.peers[1].pending.delete();
  env.fabric.peers[1].outstanding.delete();
  finish_test();
endtask

// A slice lags past the skew limit while the other two agree
task automatic test_lag_timeout(); /*verilator no_inline_task*/
  int lag_op = 15;
  cfg.skew_limit = 1500;
  cfg.weight_read = 5;
  env.build_program(40);
  env.ref_model.absent_from[2] = lag_op;
  env.deal('{0, 10, 20});
  env.slices[2].pause[lag_op] = 4000;
  env.queue_peer_writes(0, 10, 0);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  expect_event(EVT_SKEW_TIMEOUT, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// A slice lags within the skew limit: nothing leaves before it presents
task automatic test_lag_within(); /*verilator no_inline_task*/
  cfg.skew_limit = 3000;
  cfg.weight_read = 5;
  env.build_program(40);
  env.deal('{0, 10, 20});
  env.slices[2].pause[10] = 2400;
  env.slices[1].pause[22] = 2400;
  bring_up();
  env.run_slices();
  env.wait_quiet();
  finish_test();
endtask

// Short packets back to back from one source, alternating ports
task automatic test_back_to_back(); /*verilator no_inline_task*/
  cfg.rx_gap_percent = 0;
  cfg.other_port_percent = 50;
  cfg.peer_window = 16;
  cfg.peer_len_min = 1;
  cfg.peer_len_max = 16;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  start_program(20);
  env.queue_peer_writes(0, 120, 0);
  env.queue_peer_writes(1, 120, 0);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  finish_test();
endtask

// A peer loses its state; software resets the destination before sending to it again
task automatic test_peer_reset(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  cfg.weight_read = 5;
  cfg.weight_bad = 0;
  start_program(40);
  foreach (env.slices[s]) env.slices[s].pause[20] = 4000;
  env.queue_peer_writes(0, 30, 0);
  bring_up();
  fork
    env.run_slices();
    begin
      while (env.slices[0].results.size() < 21) @(posedge clk_i);
      repeat (500) @(posedge clk_i);
      $display("[%0d] %s: peer 0 loses its state", cycle, test_name);
      env.cov.sample_reset(RESET_PEER);
      for (int i = 0; i < env.sb.inbound[0].size(); i++) env.sb.inbound[0][i].optional = 1;
      env.fabric.peers[0].reset_state();
      env.queue_peer_writes(0, 30, 0);
      value = 0;
      value[qtm_reg_pkg::DestCmdNodeLsb+:8] = cfg.peer_node[0];
      value[qtm_reg_pkg::DestCmdResetLsb] = 1;
      env.apb.write(qtm_reg_pkg::RegDestCmd, value);
      do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
    end
  join
  env.wait_quiet();
  finish_test();
endtask

// One slice's PIO data diverges in TMR
task automatic test_tmr_diverge(); /*verilator no_inline_task*/
  cfg.diverge_slice = $urandom_range(2);
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 5;
  env.build_program(40);
  cfg.diverge_op = 12;
  while (!env.plan[cfg.diverge_op].is_write() || env.plan[cfg.diverge_op].is_bad()) cfg.diverge_op++;
  $display("%s: slice %0d diverges at op %0d", test_name, cfg.diverge_slice, cfg.diverge_op);
  env.deal('{0, 30, 60});
  bring_up();
  env.run_slices();
  env.wait_quiet();
  expect_event(EVT_MISCOMPARE, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// Two live slices miscompare, with or without a probation bit
task automatic test_dmr_miscompare(bit probation); /*verilator no_inline_task*/
  cfg.live_mask = 3'b011;
  cfg.probation = probation ? 3'b010 : 3'b000;
  cfg.diverge_slice = 1;
  cfg.weight_read = 5;
  cfg.weight_irq = 0;
  env.build_program(30);
  cfg.diverge_op = 10;
  while (!env.plan[cfg.diverge_op].is_write() || env.plan[cfg.diverge_op].is_bad()) cfg.diverge_op++;
  env.deal('{0, 25, 5});
  bring_up();
  env.run_slices();
  env.wait_quiet();
  expect_event(EVT_MISCOMPARE, 1);
  if (probation) begin
    expect_event(EVT_VOTE_OUT, 1, 1);
  end else begin
    bit [ApbDataWidth-1:0] cause;
    expect_event(EVT_HALT, 1);
    env.apb.read(qtm_reg_pkg::RegHaltCause, cause);
    if (!cause[qtm_reg_pkg::HaltCauseHaltedLsb] || !cause[qtm_reg_pkg::HaltCauseMemberLsb])
      fail($sformatf("HALT_CAUSE %08h, expected halted by membership", cause));
  end
  finish_test();
endtask

// A faulty slice issues an extra write while the others are silent past the skew limit
task automatic test_lone_write(); /*verilator no_inline_task*/
  int at = 12;
  qtm_pio_op extra;
  cfg.skew_limit = 1200;
  cfg.weight_read = 0;
  cfg.weight_bad = 0;
  env.build_program(30);
  env.deal('{0, 5, 10});
  extra = env.plan[at].clone();
  extra.kind = OP_WRITE;
  extra.data = 64'hdead_beef_0bad_f00d;
  extra.build(cfg);
  env.insert_extra(1, at, extra, 10);
  env.slices[0].pause[at] = 3000;
  env.slices[2].pause[at] = 3000;
  env.slices[1].pause[at+1] = 3000;
  env.ref_model.predict();
  bring_up();
  env.run_slices();
  env.wait_quiet();
  expect_event(EVT_SKEW_TIMEOUT, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// Lone presenter in DMR: +probation=presenter, absent or none
task automatic test_dmr_lone(); /*verilator no_inline_task*/
  string which;
  int at = 8;
  qtm_pio_op extra;
  if (!$value$plusargs("probation=%s", which)) which = "none";
  cfg.live_mask = 3'b011;
  cfg.probation = which == "presenter" ? 3'b010 : which == "absent" ? 3'b001 : 3'b000;
  cfg.skew_limit = 1200;
  cfg.weight_read = 0;
  cfg.weight_bad = 0;
  env.build_program(20);
  env.deal('{0, 5, 0});
  extra = env.plan[at].clone();
  extra.kind = OP_WRITE;
  extra.data = 64'hfeed_0000_face_0001;
  extra.build(cfg);
  env.insert_extra(1, at, extra, 10);
  env.slices[0].pause[at] = 3000;
  env.slices[1].pause[at+1] = 3000;
  env.ref_model.predict();
  $display("%s: probation %03b, expect live %03b halt %0d", test_name, cfg.probation, env.ref_model.final_live,
           env.ref_model.halt);
  bring_up();
  env.run_slices();
  env.wait_quiet();
  finish_test(!env.ref_model.halt);
endtask

// The sync packet after an incarnation change is lost and recovered by retry
task automatic test_sync_loss(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  cfg.ack_timeout = 800;
  cfg.weight_read = 10;
  cfg.weight_bad = 0;
  start_program(50);
  foreach (env.slices[s]) env.slices[s].pause[25] = 1500;
  env.fabric.peers[0].drop_sync = 1;
  env.fabric.peers[1].drop_sync = 1;
  bring_up();
  fork
    env.run_slices();
    begin
      // Reset the destinations between the two halves, once nothing is unacknowledged
      while (env.slices[0].results.size() < 26) @(posedge clk_i);
      foreach (env.fabric.peers[p]) begin
        int first_half = 0;
        for (int i = 0; i < env.ref_model.packet_op[p].size(); i++) if (env.ref_model.packet_op[p][i] < 25) first_half++;
        while (env.sb.delivered[p] < first_half) @(posedge clk_i);
      end
      repeat (100) @(posedge clk_i);
      foreach (env.fabric.peers[p]) begin
        env.fabric.peers[p].drop_sync = 1;
        value = 0;
        value[qtm_reg_pkg::DestCmdNodeLsb+:8] = cfg.peer_node[p];
        value[qtm_reg_pkg::DestCmdResetLsb] = 1;
        env.apb.write(qtm_reg_pkg::RegDestCmd, value);
        do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
        $display("[%0d] %s: destination %02h reset", cycle, test_name, cfg.peer_node[p]);
      end
    end
  join
  env.wait_quiet();
  foreach (env.fabric.peers[p])
    if (env.fabric.peers[p].drop_sync != 0) fail($sformatf("peer %0d never saw a second sync packet", p));
  finish_test();
endtask

// Destination reset while a packet to it is unacknowledged: the packet fails and is never resent
task automatic test_dest_reset_outstanding(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  int lost_op = 6;
  int lost_packet;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(16);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 1;
    env.plan[i].build(cfg);
  end
  env.deal('{0, 4, 8});
  foreach (env.slices[s]) begin
    env.slices[s].pause[lost_op] = 600;
    env.slices[s].pause[lost_op+1] = 3000;
  end
  bring_up();
  fork
    env.run_slices();
    begin
      // Lose every copy of one packet, then reset its destination before the retries run out
      while (env.sb.delivered[1] < lost_op) @(posedge clk_i);
      env.fabric.peers[1].blackhole = 1;
      while (env.sb.seen_pkts[1].num() < lost_op + 1) @(posedge clk_i);
      lost_packet = env.sb.seen_pkts[1].num() - 1;
      env.sb.expect_failed(1, lost_packet);
      repeat (200) @(posedge clk_i);
      value = 0;
      value[qtm_reg_pkg::DestCmdNodeLsb+:8] = cfg.peer_node[1];
      value[qtm_reg_pkg::DestCmdResetLsb] = 1;
      env.apb.write(qtm_reg_pkg::RegDestCmd, value);
      do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
      $display("[%0d] %s: destination reset with packet %0d unacknowledged", cycle, test_name, lost_packet);
      repeat (50) @(posedge clk_i);
      env.fabric.peers[1].blackhole = 0;
    end
  join
  env.wait_quiet();
  finish_test();
endtask

// Every copy on the bound port is late; the retry on the other port succeeds first
task automatic test_failover_late(); /*verilator no_inline_task*/
  int late_op = 4;
  cfg.ack_timeout = 800;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(14);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 0;
    env.plan[i].build(cfg);
  end
  env.deal('{0, 4, 8});
  foreach (env.slices[s]) env.slices[s].pause[late_op] = 400;
  bring_up();
  fork
    env.run_slices();
    begin
      while (env.sb.delivered[0] < late_op) @(posedge clk_i);
      env.fabric.peers[0].hold_port = 0;
      env.fabric.peers[0].hold_until = cycle + 6000;
      $display("[%0d] %s: port 0 copies to peer 0 held for 6000 cycles", cycle, test_name);
    end
  join
  while (env.fabric.peers[0].held.size() != 0 || cycle < env.fabric.peers[0].hold_until) @(posedge clk_i);
  env.wait_quiet();
  expect_event(EVT_FAILOVER, 1);
  expect_event(EVT_STALE_ACK, 1);
  // Every resend on the wire is one retry; +exact_retry asks for the exact count
  if ($test$plusargs("exact_retry")) expect_event(EVT_RETRY, env.sb.resends[0], env.sb.resends[0]);
  else expect_event(EVT_RETRY, 4);
  expect_event(EVT_DUPLICATE, 0, 0);
  expect_event(EVT_DEST_DOWN, 0, 0);
  if (env.fabric.peers[0].duplicates == 0) fail("no late copy reached the peer as a duplicate");
  finish_test();
endtask

// PIO reads that fail: error flag, no answer within the timeout, then a late answer.
// +rsp_long adds an answer of the wrong length, +count_late checks that the late answer is counted.
task automatic test_read_errors(); /*verilator no_inline_task*/
  int reads[4] = '{1, 3, 5, 7};
  rsp_mode_e modes[4] = '{RSP_ERROR, RSP_NORMAL, RSP_NORMAL, RSP_LATE};
  int fails = 2;
  if ($test$plusargs("rsp_long")) begin
    modes[1] = RSP_LONG;
    fails = 3;
  end
  cfg.pio_read_timeout = 4000;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(10);
  foreach (reads[i]) begin
    env.plan[reads[i]].kind = OP_READ;
    env.plan[reads[i]].peer = 0;
    env.plan[reads[i]].size_log = 2'(i);
    env.plan[reads[i]].build(cfg);
    env.fabric.peers[0].rsp_modes.push_back(modes[i]);
  end
  env.deal('{0, 6, 12});
  foreach (reads[i])
    if (modes[i] != RSP_NORMAL) for (int s = 0; s < NumSlices; s++) env.ref_model.slice_expect[s][reads[i]] = EXP_SLVERR;
  bring_up();
  env.run_slices();
  env.wait_quiet();
  expect_event(EVT_PIO_READ_FAIL, fails, fails);
  if ($test$plusargs("count_late")) expect_event(EVT_RX_DROP, 1);
  finish_test();
endtask

// An INTERRUPT becomes one ring entry and a READ_REQ is answered
task automatic test_inbound_unsupported(); /*verilator no_inline_task*/
  qtm_packet read_req;
  cfg.peer_ack_timeout = 600;
  cfg.weight_read = 0;
  start_program(10);
  env.queue_peer_writes(1, 4, 0);
  env.fabric.peers[1].queue_other(PKT_INTERRUPT, cfg.in_window[1], 'h40, 8);
  env.queue_peer_writes(1, 4, 0);
  env.queue_peer_writes(0, 4, 0);
  env.fabric.peers[0].queue_other(PKT_READ_REQ, cfg.in_window[0], 'h80, 64);
  read_req = env.fabric.peers[0].pending[$];
  env.queue_peer_writes(0, 4, 0);
  bring_up();
  env.run_slices();
  wait_reads();
  env.wait_quiet();

  // Check the INTERRUPT was acknowledged and left one entry at the reset ring placement
  if (env.fabric.peers[1].downs != 0) fail("peer 1 had its INTERRUPT refused");
  for (int s = 0; s < NumSlices; s++) begin
    logic [127:0] entry;
    if (!read_bytes(s, 0, 16, entry)) fail($sformatf("slice %0d: no ring entry for the INTERRUPT", s));
    else if (entry[8*8+:8] != 8'd1 || entry[8*9+:8] != 8'd8 || entry[8*12+:8] != cfg.peer_node[1] ||
             entry[8*10+:16] != 16'(cfg.in_window[1]) || entry[8*14+:16] != 16'd0)
      fail($sformatf("slice %0d: ring entry %032h", s, entry));
    if (read_bytes(s, 16, 16, entry)) fail($sformatf("slice %0d: a second ring entry", s));
  end

  // Check the READ_REQ was acknowledged and answered with the slices' bytes
  if (env.fabric.peers[0].downs != 0) fail("peer 0 gave up on its READ_REQ");
  check_read_rsp(0, read_req, 'h80);
  if (env.sb.rsp_delivered[0] != 1) fail($sformatf("%0d READ_RSPs delivered, expected 1",
                                                   env.sb.rsp_delivered[0]));
  expect_event(EVT_NO_RESOURCE, 0, 0);
  finish_test();
endtask

// Retries run out: the destination goes down, a PIO read to it fails, software resets it
task automatic test_dest_down(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  int lost_op = 5;
  int read_op = 7;
  int first_lost;
  cfg.ack_timeout = 600;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(14);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 1;
    if (i == read_op) begin
      env.plan[i].kind = OP_READ;
      env.plan[i].size_log = 3;
    end
    env.plan[i].build(cfg);
  end
  env.deal('{0, 4, 8});

  // The read finds the destination down: no READ_REQ leaves and every slice gets SLVERR
  env.ref_model.packets[1].delete(read_op);
  env.ref_model.packet_op[1].delete(read_op);
  for (int s = 0; s < NumSlices; s++) env.ref_model.slice_expect[s][read_op] = EXP_SLVERR;
  foreach (env.slices[s]) begin
    env.slices[s].pause[lost_op] = 300;
    env.slices[s].pause[read_op] = 7000;
    env.slices[s].pause[read_op+1] = 500;
  end
  bring_up();
  fork
    env.run_slices();
    begin
      while (env.sb.delivered[1] < lost_op) @(posedge clk_i);
      env.fabric.peers[1].blackhole = 1;
      first_lost = env.sb.seen_pkts[1].num();
      env.sb.expect_failed(1, lost_op);
      env.sb.expect_failed(1, lost_op + 1);
      while (env.slices[0].results.size() <= read_op || !env.slices[0].results[read_op].done) @(posedge clk_i);
      value = 0;
      value[qtm_reg_pkg::DestCmdNodeLsb+:8] = cfg.peer_node[1];
      value[qtm_reg_pkg::DestCmdResetLsb] = 1;
      env.apb.write(qtm_reg_pkg::RegDestCmd, value);
      do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
      env.fabric.peers[1].blackhole = 0;
      $display("[%0d] %s: destination reset after the failed read", cycle, test_name);
    end
  join
  env.wait_quiet();
  expect_event(EVT_DEST_DOWN, 1);
  expect_event(EVT_PIO_READ_FAIL, 1, 1);
  finish_test();
endtask

// The destination goes down while a PIO read to it is pending: every slice gets SLVERR
task automatic test_dest_down_read(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  int read_op = 5;
  cfg.ack_timeout = 600;
  cfg.pio_read_timeout = 60000;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(12);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 1;
    if (i == read_op) begin
      env.plan[i].kind = OP_READ;
      env.plan[i].size_log = 2;
    end
    env.plan[i].build(cfg);
  end
  env.deal('{0, 4, 8});
  for (int s = 0; s < NumSlices; s++) env.ref_model.slice_expect[s][read_op] = EXP_SLVERR;
  foreach (env.slices[s]) begin
    env.slices[s].pause[read_op] = 300;
    env.slices[s].pause[read_op+1] = 500;
  end
  bring_up();
  fork
    env.run_slices();
    begin
      while (env.sb.delivered[1] < read_op) @(posedge clk_i);
      env.fabric.peers[1].blackhole = 1;
      env.sb.expect_failed(1, read_op);
      while (env.slices[0].results.size() <= read_op || !env.slices[0].results[read_op].done) @(posedge clk_i);
      value = 0;
      value[qtm_reg_pkg::DestCmdNodeLsb+:8] = cfg.peer_node[1];
      value[qtm_reg_pkg::DestCmdResetLsb] = 1;
      env.apb.write(qtm_reg_pkg::RegDestCmd, value);
      do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
      env.fabric.peers[1].blackhole = 0;
      $display("[%0d] %s: destination reset after the failed read", cycle, test_name);
    end
  join
  env.wait_quiet();
  expect_event(EVT_DEST_DOWN, 1);
  expect_event(EVT_PIO_READ_FAIL, 1, 1);
  finish_test();
endtask

// A transmit port stalls past the link stall limit; traffic moves to the other port
task automatic test_link_stall(); /*verilator no_inline_task*/
  cfg.link_stall_limit = 2000;
  cfg.weight_read = 5;
  start_program(60);
  env.queue_peer_writes(0, 20, 0);
  env.queue_peer_writes(1, 20, 0);
  bring_up();
  fork
    env.run_slices();
    begin
      repeat (600) @(posedge clk_i);
      env.fabric.sinks[0].stall_burst = 5000;
      $display("[%0d] %s: port 0 transmit held for 5000 cycles", cycle, test_name);
    end
  join
  env.wait_quiet();
  expect_event(EVT_LINK_STALL, 1);
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Packets queued behind a stalled beat must leave on the other port in order
task automatic test_link_stall_queued(); /*verilator no_inline_task*/
  byte unsigned data[$];
  int stall_op = 6;
  cfg.link_stall_limit = 2000;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(12);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 0;
    env.plan[i].build(cfg);
  end
  env.deal('{0, 3, 6});
  foreach (env.slices[s]) env.slices[s].pause[stall_op] = 600;
  bring_up();
  fork
    env.run_slices();
    begin
      // Stall port 0, then make the hub owe peer 0 an ACK there
      while (env.sb.delivered[0] < stall_op) @(posedge clk_i);
      env.fabric.sinks[0].stall_burst = 6000;
      data.push_back(8'h42);
      env.fabric.peers[0].queue_write(cfg.in_window[0], 'h100, data);
      $display("[%0d] %s: port 0 transmit held for 6000 cycles with an ACK owed on it", cycle, test_name);
    end
  join
  env.wait_quiet();
  expect_event(EVT_LINK_STALL, 1, 1);
  finish_test();
endtask

// Protocol model case: a retried sync WRITE reaches the hub after a reset that followed its delivery
task automatic test_quiet_enable(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 0, 0};
  byte unsigned data[$];
  longint late_at;
  env.build_program(0);
  env.deal(skews);
  bring_up();
  for (int b = 0; b < 24; b++) data.push_back(8'($urandom()));
  env.fabric.peers[0].queue_write(cfg.in_window[0], 'h2000, data);
  while (env.fabric.peers[0].outstanding.size() == 0) @(posedge clk_i);

  // The copy that will arrive late, after the reset, while the hub is still disabled
  late_at = cycle + 900;
  env.fabric.peers[0].send_copy_later(0, late_at);
  while (env.fabric.peers[0].acked_ok == 0) @(posedge clk_i);
  while (env.mems[0].log.size() == 0 || env.mems[1].log.size() == 0 || env.mems[2].log.size() == 0)
    @(posedge clk_i);
  repeat (200) @(posedge clk_i);
  $display("[%0d] %s: WRITE delivered and acknowledged, resetting the hub", cycle, test_name);
  env.idle();
  reset_hub(6);
  cfg.inc_base = cfg.inc_base + 8'd9;
  env.fabric.peers[0].restart_wire();
  env.fabric.peers[1].restart_wire();
  env.sb.restart_outbound();

  // Software waits out the quiet period before enabling
  env.regs.configure();
  if (late_at > cycle) fail("the late copy was to arrive while the hub is disabled");
  repeat (2000) @(posedge clk_i);
  if (env.fabric.peers[0].late_acks != 0) fail("the late copy of the sync WRITE was acknowledged");
  env.wait_quiet();
  finish_test();
endtask

// Protocol model cases: a WRITE and its copy from one source reach acceptance 1 to 4 cycles apart
task automatic test_accept_pairs(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 0, 0};
  byte unsigned data[$];
  int unsigned count;
  int acks;
  env.build_program(0);
  env.deal(skews);
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  cfg.rx_gap_percent = 0;
  bring_up();
  for (int gap = 1; gap <= 4; gap++) begin
    acks = env.fabric.peers[0].late_acks;
    if (gap > 1) begin
      // A new incarnation, so that each copy pair starts a stream
      env.fabric.peers[0].tx_inc++;
      env.fabric.peers[0].tx_next_seq = 0;
      env.fabric.peers[0].tx_need_sync = 1;
    end
    data.delete();
    for (int b = 0; b < 4 + gap; b++) data.push_back(8'($urandom()));
    env.fabric.peers[0].queue_write(cfg.in_window[0], 'h3000 + 64 * gap, data);
    env.fabric.peers[0].launch_pair(gap);
    while ((env.fabric.peers[0].outstanding.size() != 0 || env.fabric.peers[0].late_acks == acks) &&
           cycle < reset_release + 20000 * gap)
      @(posedge clk_i);
    if (env.fabric.peers[0].late_acks != acks + 1)
      fail($sformatf("copies %0d cycles apart: the duplicate got %0d ACKs", gap, env.fabric.peers[0].late_acks - acks));
    repeat (100) @(posedge clk_i);
  end

  // A denied stream start and its copy three cycles later are both denied
  env.regs.window(7, cfg.peer_node[0], cfg.in_base[1] + 'h10000, 'h1000, 1, 1);
  env.fabric.peers[1].allow_denied = 1;
  data.delete();
  for (int b = 0; b < 4; b++) data.push_back(8'($urandom()));
  env.fabric.peers[1].queue_write(7, 'h40, data);
  env.fabric.peers[1].launch_pair(3);
  while (env.fabric.peers[1].acks_by_status[ACK_DENIED] < 2 && cycle < reset_release + 100000) @(posedge clk_i);
  if (env.fabric.peers[1].acks_by_status[ACK_DENIED] != 2)
    fail($sformatf("denied pair got %0d DENIED", env.fabric.peers[1].acks_by_status[ACK_DENIED]));
  env.wait_quiet();
  expect_event(EVT_DUPLICATE, 4, 4);
  expect_event(EVT_DENIED_SENT, 2, 2);
  finish_test();
endtask

// A denied WRITE whose DENIED ACK is lost is denied again on retry
task automatic test_denied_ack_lost(); /*verilator no_inline_task*/
  byte unsigned data[$];
  cfg.weight_read = 0;
  start_program(10);
  env.fabric.peers[1].allow_denied = 1;
  env.fabric.peers[1].drop_hub_acks = 1;
  bring_up();
  // Window 7 lets only peer 0 write
  env.regs.window(7, cfg.peer_node[0], cfg.in_base[1] + 'h10000, 'h1000, 1, 1);
  for (int b = 0; b < 40; b++) data.push_back(8'($urandom()));
  env.fabric.peers[1].queue_write(7, 'h40, data);
  fork
    env.run_slices();
  join
  while (env.fabric.peers[1].denied_seen == 0 && cycle < 60000) @(posedge clk_i);
  if (env.fabric.peers[1].denied_seen == 0) fail("no DENIED after the lost one");
  env.queue_peer_writes(1, 10, 0);
  env.wait_quiet();
  expect_event(EVT_DENIED_SENT, 2);
  finish_test();
endtask

// An inbound write, then a PIO read value, with one slice's B delayed
task automatic test_read_after_write(); /*verilator no_inline_task*/
  byte unsigned data[$];
  qtm_pio_op read_op;
  cfg.weight_read = 0;
  cfg.weight_bad = 0;
  cfg.weight_local = 0;
  env.build_program(4);
  read_op = new();
  // Fix the kind after randomize(): Verilator's solver cannot add an inline kind to the kind dist
  if (!read_op.randomize()) fail("read op did not randomize");
  read_op.kind = OP_READ;
  read_op.peer = 0;
  read_op.size_log = 3;
  read_op.index = 4;
  read_op.build(cfg);
  env.plan.push_back(read_op);
  env.deal('{0, 2, 4});
  foreach (env.slices[s]) env.slices[s].pause[4] = 800;
  env.mems[1].latency = 400;
  for (int b = 0; b < 64; b++) data.push_back(8'($urandom()));
  bring_up();
  fork
    env.run_slices();
    begin
      repeat (400) @(posedge clk_i);
      env.fabric.peers[0].queue_write(cfg.in_window[0], 'h200, data);
    end
  join
  env.wait_quiet();
  for (int s = 0; s < NumSlices; s++) begin
    qtm_slice_result result = env.slices[s].results[4];
    longint b_cycle = -1;
    foreach (env.mems[s].log[i]) if (env.mems[s].log[i].awaddr == cfg.in_base[0] + 'h200) b_cycle = env.mems[s].log[i].b_cycle;
    $display("%s: slice %0d write B at %0d, read R at %0d", test_name, s, b_cycle, result.rsp_cycle);
    if (b_cycle < 0 || result.rsp_cycle <= b_cycle) fail($sformatf("slice %0d got its read value before its B", s));
  end
  finish_test();
endtask

// Dispatch ------------------------------------------------------------------

`include "tb_top_read_tests.svh"
`include "tb_top_check_tests.svh"
`include "tb_top_ring_tests.svh"
`include "tb_top_random_tests.svh"
`include "tb_top_replay_tests.svh"
`include "tb_top_read2_tests.svh"
`include "tb_top_tx_tests.svh"
`include "tb_top_cover_tests.svh"
`include "tb_top_order_tests.svh"
`include "tb_top_error_tests.svh"
`include "tb_top_reset_tests.svh"
`include "tb_top_stale_tests.svh"
`include "tb_top_dest_fail_peer_tests.svh"
`include "tb_top_dest_fail_check_tests.svh"
`include "tb_top_dest_fail_tests.svh"
`include "tb_top_dest_fail_sweep_tests.svh"

initial begin : main
  virtual qtm_tb_pio_if pio_v[NumSlices];
  virtual qtm_tb_mem_if mem_v[NumSlices];
  virtual qtm_tb_stream_if tx_v[NumPorts];
  virtual qtm_tb_stream_if rx_v[NumPorts];
  pio_v[0] = pio[0];
  pio_v[1] = pio[1];
  pio_v[2] = pio[2];
  mem_v[0] = mem[0];
  mem_v[1] = mem[1];
  mem_v[2] = mem[2];
  tx_v[0] = tx[0];
  tx_v[1] = tx[1];
  rx_v[0] = rx[0];
  rx_v[1] = rx[1];
  cfg = new();
  cfg.from_plusargs();
  if (!$value$plusargs("test=%s", test_name)) test_name = "top_pio_out";
  env = new(cfg, pio_v, mem_v, tx_v, rx_v, apb);
  env.idle();
  env.start();
  $display("[%0d] %s: start", cycle, test_name);
  case (test_name)
    "top_pio_out": test_pio_out();
    "top_pio_latency": test_pio_latency();
    "top_pio_skew": test_pio_skew();
    "top_pio_latency_busy": test_pio_latency_busy();
    "top_local_regs": test_local_regs();
    "top_inbound_writes": test_inbound_writes();
    "top_ack_faults": test_ack_faults();
    "top_backpressure": test_backpressure();
    "top_reset_global": test_reset_global();
    "top_soft_reset": test_soft_reset(0);
    "top_force_clear": test_soft_reset(1);
    "top_lag_timeout": test_lag_timeout();
    "top_mem_error": test_mem_error();
    "top_cfg_parity": test_cfg_parity();
    "top_acc_parity": test_acc_parity();
    "top_tmr_diverge": test_tmr_diverge();
    "top_lag_within": test_lag_within();
    "top_back_to_back": test_back_to_back();
    "top_peer_reset": test_peer_reset();
    "top_dmr_probation": test_dmr_miscompare(1);
    "top_dmr_halt": test_dmr_miscompare(0);
    "top_lone_write": test_lone_write();
    "top_dmr_lone": test_dmr_lone();
    "top_sync_loss": test_sync_loss();
    "top_denied_ack_lost": test_denied_ack_lost();
    "top_crc_errors": test_crc_errors();
    "top_failover_late": test_failover_late();
    "top_link_stall": test_link_stall();
    "top_quiet_enable": test_quiet_enable();
    "top_accept_pairs": test_accept_pairs();
    "top_link_stall_queued": test_link_stall_queued();
    "top_dest_down": test_dest_down();
    "top_dest_down_read": test_dest_down_read();
    "top_read_errors": test_read_errors();
    "top_inbound_unsupported": test_inbound_unsupported();
    "top_dest_reset_outstanding": test_dest_reset_outstanding();
    "top_read_after_write": test_read_after_write();
    default: begin
      bit found;
      found = 1'b0;
      if (!found) run_read_test(test_name, found);
      if (!found) run_check_test(test_name, found);
      if (!found) run_random_test(test_name, found);
      if (!found) run_ring_test(test_name, found);
      if (!found) run_replay_test(test_name, found);
      if (!found) run_read2_test(test_name, found);
      if (!found) run_tx_test(test_name, found);
      if (!found) run_cover_test(test_name, found);
      if (!found) run_order_test(test_name, found);
      if (!found) run_error_test(test_name, found);
      if (!found) run_reset_test(test_name, found);
      if (!found) run_stale_test(test_name, found);
      if (!found) run_dest_fail_peer_test(test_name, found);
      if (!found) run_dest_fail_check_test(test_name, found);
      if (!found) run_dest_fail_test(test_name, found);
      if (!found) run_dest_fail_sweep_test(test_name, found);
      if (!found) begin
        $error("unknown test %s", test_name);
        $display("TEST FAILED tb_top (unknown test)");
        $finish;
      end
    end
  endcase
end

// Cycle watchdog
initial begin : watchdog
  wait (cfg != null);
  forever begin
    @(posedge clk_i);
    if (cycle % 20000 == 0 && env != null) env.progress();
    if (cycle > cfg.watchdog_cycles) begin
      env.progress();
      $error("watchdog: %s still running after %0d cycles", test_name, cycle);
      $display("TEST FAILED tb_top (watchdog)");
      $finish;
    end
  end
end
