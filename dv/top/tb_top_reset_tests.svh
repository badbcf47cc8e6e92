// Global reset and duplicate ACK tests

// Reset cycles that the quiet monitor checked, ACK pairs that reached port 0 back to back, and the
// cycle in which port 0 took its last ACK beat
int quiet_checked;
int ack_pairs;
longint last_ack_at = -1;

// Peers that had packets unacknowledged at the last global reset, and their give-ups by then
bit peer_owed[NumPorts];
int peer_downs[NumPorts];

function automatic void note_high(ref string text, input logic value, input string name);
  if (value !== 1'b0) text = {text, " ", name};
endfunction

// Every valid, ready and interrupt output of the hub that is not low
function automatic string active_outputs();
  string text = "";
  foreach (env.slices[s]) begin
    note_high(text, env.slices[s].vif.awready, $sformatf("s%0d_pio_awready", s));
    note_high(text, env.slices[s].vif.wready, $sformatf("s%0d_pio_wready", s));
    note_high(text, env.slices[s].vif.arready, $sformatf("s%0d_pio_arready", s));
    note_high(text, env.slices[s].vif.bvalid, $sformatf("s%0d_pio_bvalid", s));
    note_high(text, env.slices[s].vif.rvalid, $sformatf("s%0d_pio_rvalid", s));
  end
  foreach (env.mems[s]) begin
    note_high(text, env.mems[s].vif.awvalid, $sformatf("s%0d_mem_awvalid", s));
    note_high(text, env.mems[s].vif.wvalid, $sformatf("s%0d_mem_wvalid", s));
    note_high(text, env.mems[s].vif.arvalid, $sformatf("s%0d_mem_arvalid", s));
    note_high(text, env.mems[s].vif.bready, $sformatf("s%0d_mem_bready", s));
    note_high(text, env.mems[s].vif.rready, $sformatf("s%0d_mem_rready", s));
  end
  foreach (env.fabric.sinks[f]) note_high(text, env.fabric.sinks[f].vif.tvalid, $sformatf("f%0d_tx_tvalid", f));
  foreach (env.fabric.sources[f]) note_high(text, env.fabric.sources[f].vif.tready, $sformatf("f%0d_rx_tready", f));
  note_high(text, env.apb.vif.pready, "apb_pready");
  note_high(text, halt_o, "halt_o");
  for (int s = 0; s < NumSlices; s++) note_high(text, irq_o[s], $sformatf("irq_o[%0d]", s));
  return text;
endfunction

// Check the middle of every cycle in which rst_ni is low
task automatic watch_reset_quiet(); /*verilator no_inline_task*/
  int in_reset = 0;
  forever begin
    string active;
    @(negedge clk_i);
    if (rst_ni) begin
      in_reset = 0;
      continue;
    end
    in_reset++;
    quiet_checked++;
    active = active_outputs();
    if (active != "") fail($sformatf("reset cycle %0d (cycle %0d): high with rst_ni low:%s", in_reset, cycle, active));
  end
endtask

// A valid of the kind asked for that is high while its ready is low, so it must stay high into the
// next cycle
function automatic string held_valid(string which);
  case (which)
    "read": begin
      foreach (env.mems[s])
        if (env.mems[s].vif.arvalid && !env.mems[s].vif.arready) return $sformatf("s%0d_mem_arvalid", s);
    end
    "transmit": begin
      foreach (env.fabric.sinks[f])
        if (env.fabric.sinks[f].vif.tvalid && !env.fabric.sinks[f].vif.tready) return $sformatf("f%0d_tx_tvalid", f);
    end
    default: begin
      foreach (env.mems[s])
        if (env.mems[s].vif.wvalid && !env.mems[s].vif.wready) return $sformatf("s%0d_mem_wvalid", s);
    end
  endcase
  return "";
endfunction

// Global reset of the given length from the next edge on, with the models told
task automatic global_reset(int unsigned cycles);
  env.cov.sample_reset(RESET_GLOBAL);
  env.sb.reset_inbound();
  foreach (env.fabric.peers[p]) begin
    peer_owed[p] = env.fabric.peers[p].outstanding.size() != 0;
    peer_downs[p] = env.fabric.peers[p].downs;
    // The hub holds no state across the reset, so every open remote read fails
    env.sb.reads.expect_failed(p);
  end
  env.sb.reads.allow_failed = 1;
  env.idle();
  reset_hub(cycles);
endtask

// Reset at the edge that follows a cycle with a held valid of the kind asked for
task automatic reset_at_valid(string which, int unsigned cycles, longint unsigned limit, output string seen);
  longint start = cycle;
  seen = "";
  while (seen == "" && cycle - start < limit) begin
    @(negedge clk_i);
    seen = held_valid(which);
  end
  if (seen == "") return;
  @(posedge clk_i);
  $display("[%0d] %s: %s held high, global reset for %0d cycles", cycle, test_name, seen, cycles);
  global_reset(cycles);
endtask

// First-cycle accesses, the quiet period, then a new incarnation and the set-up with a new program
task automatic recover(int unsigned program_ops);
  bit [ApbDataWidth-1:0] id_value;
  bit [ApbDataWidth-1:0] status;
  bit slverr;
  int resp;
  bit owed;

  // Access the disabled hub in the first cycle after the reset
  fork
    env.apb.transfer(0, qtm_reg_pkg::RegId, 0, id_value, slverr);
    probe_write(0, resp);
  join
  if (id_value != qtm_reg_pkg::IdValue || slverr) fail($sformatf("ID read in the first cycle: %08h", id_value));
  if (resp != RSP_SLVERR) fail($sformatf("PIO write in the first cycle answered %0d, not SLVERR", resp));
  env.regs.read_status(status);
  if (status[qtm_reg_pkg::StatusLiveLsb+:NumSlices] != 0 || status[qtm_reg_pkg::StatusHaltLsb])
    fail($sformatf("STATUS %08h after the reset, expected no live slice and no halt", status));

  // Wait until every peer has given up what it sent before the reset
  do begin
    owed = 0;
    foreach (env.fabric.peers[p])
      if (peer_owed[p] && env.fabric.peers[p].downs == peer_downs[p] && env.fabric.peers[p].outstanding.size() != 0)
        owed = 1;
    if (owed) @(posedge clk_i);
  end while (owed && cycle < reset_release + 40000);
  if (owed) fail("a peer still waits for ACKs of packets sent before the reset");

  cfg.inc_base = cfg.inc_base + 8'd9;
  env.sb.restart_outbound();
  foreach (env.fabric.peers[p]) env.fabric.peers[p].restart_wire();
  start_program(program_ops);
  // Clear the flags of the last run, because run_slices returns at once while they are set
  foreach (env.slices[s]) env.slices[s].finished = 0;
  env.regs.configure();
  env.sb.reads.allow_failed = 0;
  $display("[%0d] %s: hub configured again with incarnation base %0d", cycle, test_name, cfg.inc_base);
endtask

// A global reset of four cycles that starts while a memory write, memory read or transmit valid
// waits for its ready (+valid=write, read or transmit), then a new set-up and checked traffic
task automatic test_reset_valids(); /*verilator no_inline_task*/
  string which;
  string seen;
  int checked_before;
  if (!$value$plusargs("valid=%s", which)) which = "write";
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.peer_ack_timeout = 700;
  start_program(0);
  foreach (env.fabric.peers[p]) env.fabric.peers[p].allow_resync = 1;
  case (which)
    "read": begin
      foreach (env.mems[s]) env.mems[s].stall_percent = 60;
      for (int i = 0; i < 6; i++) env.fabric.peers[0].queue_other(PKT_READ_REQ, cfg.in_window[0], 'h400 * i, 512);
      env.queue_peer_writes(1, 10, 0);
    end
    "transmit": begin
      foreach (env.fabric.sinks[f]) env.fabric.sinks[f].stall_percent = 60;
      env.queue_peer_writes(0, 40, 0);
      env.queue_peer_writes(1, 40, 0);
    end
    default: begin
      cfg.peer_len_min = 512;
      foreach (env.mems[s]) env.mems[s].stall_percent = 40;
      env.queue_peer_writes(0, 20, 0);
      env.queue_peer_writes(1, 20, 0);
    end
  endcase
  fork
    watch_reset_quiet();
  join_none
  bring_up();

  // Reset in a cycle in which the valid waits
  checked_before = quiet_checked;
  reset_at_valid(which, 4, 60000, seen);
  if (seen == "") begin
    fail($sformatf("no %s valid was held high before the traffic ended", which));
    finish_test(0);
  end
  if (quiet_checked - checked_before != 4)
    fail($sformatf("%0d reset cycles checked, expected 4", quiet_checked - checked_before));
  recover(20);

  // Traffic after the reset, checked to the end
  foreach (env.mems[s]) env.mems[s].stall_percent = 10;
  foreach (env.fabric.sinks[f]) env.fabric.sinks[f].stall_percent = 10;
  env.queue_peer_writes(0, 10, 0);
  env.queue_peer_writes(1, 10, 0);
  if (which == "read")
    for (int i = 0; i < 2; i++) env.fabric.peers[0].queue_other(PKT_READ_REQ, cfg.in_window[0], 'h3000 + 'h200 * i, 512);
  env.run_slices();
  if (which == "read") wait_reads();
  env.wait_quiet();
  $display("[%0d] %s: %0d reset cycles checked quiet in all", cycle, test_name, quiet_checked);
  finish_test();
endtask

// One-cycle global resets: first after an executed remote write with three live slices, then at
// random points in inbound and outbound traffic
task automatic test_reset_one_cycle(); /*verilator no_inline_task*/
  int rounds = 3;
  int checked_before;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.peer_ack_timeout = 700;
  start_program(1);
  foreach (env.fabric.peers[p]) env.fabric.peers[p].allow_resync = 1;
  fork
    watch_reset_quiet();
  join_none
  bring_up();

  // Execute one remote write with every slice live
  env.run_slices();
  env.wait_quiet(200);
  if (env.sb.delivered[0] + env.sb.delivered[1] != 1)
    fail($sformatf("%0d packets delivered before the reset, expected 1", env.sb.delivered[0] + env.sb.delivered[1]));
  expect_membership("before the one-cycle reset");
  $display("[%0d] %s: one-cycle global reset after one remote write", cycle, test_name);
  checked_before = quiet_checked;
  global_reset(1);
  if (quiet_checked - checked_before != 1)
    fail($sformatf("%0d reset cycles checked, expected 1", quiet_checked - checked_before));
  recover(10);

  // Resets at random points while both peers write and the hub's packets are unacknowledged
  for (int r = 0; r < rounds; r++) begin
    int unsigned wait_cycles = $urandom_range(1500, 1);
    env.queue_peer_writes(0, 15, 0);
    env.queue_peer_writes(1, 15, 0);
    env.run_slices();
    repeat (wait_cycles) @(posedge clk_i);
    $display("[%0d] %s: round %0d, one-cycle global reset %0d cycles after the program ended", cycle, test_name, r,
             wait_cycles);
    global_reset(1);
    recover(10);
  end

  // Checked traffic after the last reset
  env.queue_peer_writes(0, 10, 0);
  env.queue_peer_writes(1, 10, 0);
  env.run_slices();
  env.wait_quiet();
  finish_test();
endtask

// Count ACK beats taken on port 0 whose header repeats the ACK taken in the cycle before
task automatic count_ack_pairs(); /*verilator no_inline_task*/
  bit [FabDataWidth-1:0] last;
  bit last_ack = 0;
  longint last_cycle = -1;
  forever begin
    @(posedge clk_i);
    if (!(rx[0].tvalid && rx[0].tready)) continue;
    if (rx[0].tlast && pkt_type_e'(rx[0].tdata[18:16]) == PKT_ACK) begin
      if (last_ack && last_cycle == cycle - 1 && last == rx[0].tdata) ack_pairs++;
      last_ack_at = cycle;
      last_ack = 1;
      last = rx[0].tdata;
    end else begin
      last_ack = 0;
    end
    last_cycle = cycle;
  end
endtask

// Six PIO writes to peer 0, which answers each packet with two ACK OK beats back to back on port 0
task automatic test_dup_ack(); /*verilator no_inline_task*/
  int writes = 6;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(writes);
  foreach (env.plan[i]) begin
    env.plan[i].peer = 0;
    env.plan[i].build(cfg);
  end
  env.deal('{0, 4, 8});
  env.fabric.peers[0].ack_copies = 2;
  foreach (env.fabric.sources[p]) begin
    env.fabric.sources[p].gap_percent = 0;
    env.fabric.sources[p].back_to_back = 1;
  end
  bring_up();
  fork
    count_ack_pairs();
  join_none
  env.run_slices();
  env.wait_quiet();

  $display("[%0d] %s: %0d ACK pairs reached port 0 back to back, %0d packets delivered to peer 0", cycle, test_name,
           ack_pairs, env.sb.delivered[0]);
  if (ack_pairs != writes) fail($sformatf("%0d back-to-back ACK pairs sent, expected %0d", ack_pairs, writes));
  if (env.sb.delivered[0] != writes)
    fail($sformatf("%0d writes delivered to peer 0, expected %0d", env.sb.delivered[0], writes));
  if (env.fabric.peers[0].duplicates != 0 || env.sb.resends[0] != 0)
    fail($sformatf("%0d duplicates and %0d resends at peer 0", env.fabric.peers[0].duplicates, env.sb.resends[0]));
  expect_event(EVT_STALE_ACK, writes, writes);
  expect_event(EVT_RETRY, 0, 0);
  expect_event(EVT_FAILOVER, 0, 0);
  expect_event(EVT_DEST_DOWN, 0, 0);
  expect_event(EVT_DUPLICATE, 0, 0);
  expect_event(EVT_CRC, 0, 0);
  expect_event(EVT_MALFORMED, 0, 0);
  expect_event(EVT_BAD_DST, 0, 0);
  expect_event(EVT_RX_DROP, 0, 0);
  expect_event(EVT_NO_RESOURCE, 0, 0);
  finish_test();
endtask

// Limits that the stale ACK tests keep at their reset values, from the register guide
localparam int ResetSkewLimit = 450000;
localparam int ResetMemTimeout = 8192;
localparam int ResetPioReadTimeout = 524288;
localparam int ResetRetries = 3;
localparam int ResetLinkStallLimit = 4096;

// After its sync packet, peer 0 gets three writes (+packets=N for N). Port 0 holds tready low from
// the cycle after the last of them, so that their timeouts run out and their resends wait at the
// port. 2,400 cycles after each first copy the peer answers it with two ACK OK beats back to
// back. Every second ACK must be counted stale while the port is still held. Once the port lets go,
// only the resends of the round that was decided before the ACKs may leave, and the hub must go quiet.
task automatic test_stale_ack_resend(); /*verilator no_inline_task*/
  localparam int AckTimeout = 2000;
  localparam int AckDelay = 2400;
  localparam int ReadAfter = 20;
  localparam int TimeoutMax = 9 * (AckTimeout / 8 + 1);
  int packets;
  int unsigned skews[NumSlices] = '{0, 2, 4};
  qtm_peer peer = env.fabric.peers[0];
  qtm_stream_sink sink = env.fabric.sinks[0];
  longint first_copy[int];
  longint second_copy[int];
  int extra[int];
  int extra_total = 0;
  int stale;
  int retries;
  int quiet_starts;
  int quiet_packets;
  longint start;
  if (!$value$plusargs("packets=%d", packets)) packets = 3;

  // Reset values but for the ACK timeout
  writes_only();
  cfg.skew_limit = ResetSkewLimit;
  cfg.mem_read_timeout = ResetMemTimeout;
  cfg.mem_write_timeout = ResetMemTimeout;
  cfg.pio_read_timeout = ResetPioReadTimeout;
  cfg.ack_timeout = AckTimeout;
  cfg.same_port_retries = ResetRetries;
  cfg.other_port_retries = ResetRetries;
  cfg.link_stall_limit = ResetLinkStallLimit;

  // The sync write, then the writes close together
  env.build_program(packets + 1);
  foreach (env.plan[i]) aim_op(i, 0);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = i == 1 ? 3000 : 0;
  end
  foreach (env.fabric.sources[p]) begin
    env.fabric.sources[p].gap_percent = 0;
    env.fabric.sources[p].back_to_back = 1;
  end
  bring_up();
  fork
    count_ack_pairs();
  join_none

  // Arm the peer and the link once the sync packet has its single ACK
  fork
    env.run_slices();
    begin
      longint since = cycle;
      while (!peer.ack_reached.exists({cfg.inc_base, 16'd0}) && cycle - since < 20000) @(posedge clk_i);
      if (!peer.ack_reached.exists({cfg.inc_base, 16'd0})) fail("the sync packet was never acknowledged");
      if (env.sb.seen_pkts[0].num() != 1)
        fail($sformatf("%0d packets to %02h left before the sync packet was acknowledged", env.sb.seen_pkts[0].num(),
                       peer.node));
      peer.ack_delay = AckDelay;
      peer.ack_copies = 2;
      sink.hold_after_node = peer.node;
      sink.hold_after_seq = packets;
      sink.hold_after_cycles = 32'h3fff_ffff;
      $display("[%0d] %s: sync packet acknowledged, ACKs now held %0d cycles and sent twice", cycle, test_name,
               AckDelay);
    end
  join

  // Port 0 is held from the cycle after the last beat of the last write
  start = cycle;
  while (sink.held_from < 0 && cycle - start < 5000) @(posedge clk_i);
  if (sink.held_from < 0) begin
    fail($sformatf("seq %0d never left on port 0", packets));
    finish_test(0);
  end
  foreach (peer.starts[i]) begin
    qtm_packet hdr = peer.starts[i];
    if (hdr.inc == cfg.inc_base && hdr.seq >= 1 && hdr.seq <= packets && !first_copy.exists(hdr.seq))
      first_copy[hdr.seq] = hdr.first_cycle;
  end
  $display("[%0d] %s: first copies of seq 1 to %0d started at %0d to %0d, port 0 held from %0d", cycle, test_name,
           packets, first_copy[1], first_copy[packets], sink.held_from);

  // Every ACK pair is in, then the count is read with the port still held
  start = cycle;
  while (ack_pairs < packets && cycle - start < AckDelay + 1000) @(posedge clk_i);
  if (ack_pairs != packets) fail($sformatf("%0d ACK pairs reached port 0 back to back, expected %0d", ack_pairs,
                                           packets));
  while (cycle < last_ack_at + ReadAfter) @(posedge clk_i);
  if (sink.stall_burst == 0) fail("port 0 let go before the stale ACK count was read");
  read_event(EVT_STALE_ACK, stale);
  $display("[%0d] %s: EVT_STALE_ACK %0d, %0d cycles after the last ACK beat at %0d, port 0 still held", cycle,
           test_name, stale, ReadAfter, last_ack_at);
  if (stale != packets)
    fail($sformatf("EVT_STALE_ACK %0d with port 0 held, %0d cycles after the last ACK, expected %0d, %s", stale,
                   ReadAfter, packets, "one for each repeated ACK OK"));

  // A resend whose first beat the port presented before its ACK arrived
  foreach (peer.starts[i]) begin
    qtm_packet hdr = peer.starts[i];
    if (hdr.inc == cfg.inc_base && first_copy.exists(hdr.seq) && hdr.first_cycle > first_copy[hdr.seq] &&
        !second_copy.exists(hdr.seq))
      second_copy[hdr.seq] = hdr.first_cycle;
  end
  foreach (second_copy[seq])
    $display("[%0d] %s: resend of seq %0d presented at %0d, its ACK reached the hub at %0d", cycle, test_name, seq,
             second_copy[seq], peer.ack_reached[{cfg.inc_base, 16'(seq)}]);

  // Let go, and answer any further copy once and at once
  peer.ack_delay = 0;
  peer.ack_copies = 1;
  sink.stall_burst = 0;
  $display("[%0d] %s: port 0 let go", cycle, test_name);
  env.wait_quiet();

  // A resend starts within the ACK timeout of the copy before it
  quiet_starts = peer.starts.size();
  quiet_packets = env.fabric.sinks[0].packets + env.fabric.sinks[1].packets;
  repeat (2 * TimeoutMax) @(posedge clk_i);
  quiet_packets = env.fabric.sinks[0].packets + env.fabric.sinks[1].packets - quiet_packets;
  if (peer.starts.size() != quiet_starts || quiet_packets != 0)
    fail($sformatf("%0d packets started and %0d left in the %0d cycles after the traffic settled",
                   peer.starts.size() - quiet_starts, quiet_packets, 2 * TimeoutMax));

  // Copies of each packet beyond its first. A resend whose first beat was presented before its ACK
  // came in must still leave, because a stream beat cannot be withdrawn. Whether an ACK takes a
  // packet out of a round decided before it is left open, so every other resend of the round may
  // leave once or not at all. No packet may be sent a third time, and every copy that starts must
  // arrive.
  foreach (peer.starts[i]) begin
    qtm_packet hdr = peer.starts[i];
    if (hdr.inc != cfg.inc_base || hdr.seq > packets) continue;
    if (!extra.exists(hdr.seq)) extra[hdr.seq] = -1;
    extra[hdr.seq]++;
  end
  for (int seq = 0; seq <= packets; seq++) begin
    int allowed = seq == 0 ? 0 : 1;
    if (!extra.exists(seq)) begin
      fail($sformatf("seq %0d never started", seq));
      continue;
    end
    extra_total += extra[seq];
    if (extra[seq] > allowed)
      fail($sformatf("seq %0d sent %0d more times after its first copy, at most %0d allowed", seq, extra[seq],
                     allowed));
  end
  $display("[%0d] %s: %0d copies after the first, %0d duplicates at %02h, %0d delivered", cycle, test_name,
           extra_total, peer.duplicates, peer.node, peer.delivered);
  if (peer.delivered != packets + 1)
    fail($sformatf("%02h took %0d packets, expected %0d once each", peer.node, peer.delivered, packets + 1));
  if (peer.duplicates != extra_total || env.sb.resends[0] != extra_total)
    fail($sformatf("%0d copies started again, %0d arrived, %0d counted as duplicates", extra_total,
                   env.sb.resends[0], peer.duplicates));

  // Every copy that left again is a retry, and no packet is in more than one round. The round holds
  // every packet only if their timeouts ran out at the same tick, which the ports do not show, so
  // the count may lie anywhere between. The ACK of every later copy is stale as well.
  read_event(EVT_RETRY, retries);
  $display("[%0d] %s: EVT_RETRY counted %0d, %0d if every packet was in the round", cycle, test_name, retries,
           packets);
  if (retries < extra_total || retries > packets)
    fail($sformatf("EVT_RETRY %0d, expected %0d to %0d", retries, extra_total, packets));
  expect_event(EVT_STALE_ACK, packets + extra_total, packets + extra_total);
  expect_event(EVT_DEST_DOWN, 0, 0);
  expect_event(EVT_FAILOVER, 0, 0);
  expect_event(EVT_LINK_STALL, 0, 0);
  expect_event(EVT_DUPLICATE, 0, 0);
  expect_event(EVT_OUT_OF_WINDOW, 0, 0);
  expect_event(EVT_RX_DROP, 0, 0);
  expect_event(EVT_NO_RESOURCE, 0, 0);
  expect_event(EVT_CRC, 0, 0);
  expect_event(EVT_MALFORMED, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_reset_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_reset_valids": test_reset_valids();
    "top_reset_one_cycle": test_reset_one_cycle();
    "top_dup_ack": test_dup_ack();
    "top_stale_ack_resend": test_stale_ack_resend();
    default: found = 1'b0;
  endcase
endtask
