// Remote read tests

// Helpers -------------------------------------------------------------------

// Cycles in which port 0 presented a beat. Kept at module level, because Verilator cannot write a
// task's associative array from a process that the task forks.
bit port0_presenting[longint];

// Queue one READ_REQ from a peer into its own window
function automatic void queue_read(int peer, int unsigned offset, int unsigned len);
  env.fabric.peers[peer].queue_other(PKT_READ_REQ, cfg.in_window[peer], offset, len);
endfunction

// Draw a read shape: any length from len_min to len_max, unaligned, across 4 KB if asked
function automatic void draw_read(output int unsigned offset, output int unsigned len, input bit cross_4k,
                                  input int unsigned len_min = 1, input int unsigned len_max = MaxPayloadBytes);
  case ($urandom_range(5))
    0: len = $urandom_range(32, 1);
    1: len = len_max;
    2: len = len_min;
    default: len = $urandom_range(len_max, len_min);
  endcase
  if (len < len_min) len = len_min;
  if (len > len_max) len = len_max;
  if (cross_4k && len >= 2) offset = 'h1000 * $urandom_range(6, 1) - $urandom_range(len - 1, 1);
  else offset = $urandom_range(cfg.in_span - len, 0);
endfunction

// A read that stays inside one 4 KB page, so one burst carries the whole fetch
function automatic void draw_page_read(output int unsigned offset, input int unsigned len);
  do offset = $urandom_range(cfg.in_span - len, 0); while ((offset % 'h1000) + len > 'h1000);
endfunction

// Slice address of a byte of a peer's own window
function automatic bit [MemAddrWidth-1:0] slice_addr(int peer, int unsigned offset);
  return cfg.in_base[peer] + MemAddrWidth'(offset);
endfunction

// The read request a peer sent with this number
function automatic qtm_read_req read_req(int peer, int number);
  if (number < env.sb.reads.reqs[peer].size()) return env.sb.reads.reqs[peer][number];
  return null;
endfunction

// Wait until every queued read has been sent and answered
task automatic wait_reads(longint unsigned limit = 300000);
  longint start = cycle;
  forever begin
    int open = 0;
    foreach (env.fabric.peers[p]) open += env.fabric.peers[p].pending.size() + env.sb.reads.in_flight(p);
    if (open == 0) break;
    if (cycle - start > limit) begin
      fail($sformatf("%0d reads still open after %0d cycles", open, limit));
      break;
    end
    @(posedge clk_i);
  end
  $display("[%0d] %s: every read answered", cycle, test_name);
endtask

// Wait for a READ_RSP copy of one request
task automatic wait_rsp(int peer, int number, int copies, longint unsigned limit = 60000);
  longint start = cycle;
  qtm_read_req req;
  forever begin
    req = read_req(peer, number);
    if (req != null && req.copies >= copies) break;
    if (cycle - start > limit) begin
      fail($sformatf("peer %0d read %0d: no READ_RSP copy %0d within %0d cycles", peer, number, copies, limit));
      break;
    end
    @(posedge clk_i);
  end
endtask

// Memory models with one latency each, the reference being the fastest
function automatic void set_latency(int unsigned lat0, int unsigned lat1, int unsigned lat2);
  int unsigned lat[NumSlices] = '{lat0, lat1, lat2};
  cfg.mem_latency_jitter = 0;
  foreach (env.mems[s]) begin
    env.mems[s].latency = lat[s];
    env.mems[s].read_latency = lat[s];
  end
endfunction

task automatic expect_live(bit [NumSlices-1:0] live);
  env.ref_model.final_live = live;
endtask

// Stop a halted hub's traffic: nothing more will be acknowledged
task automatic drop_peer_traffic();
  foreach (env.fabric.peers[p]) begin
    env.fabric.peers[p].pending.delete();
    env.fabric.peers[p].outstanding.delete();
  end
endtask

// Scenarios -------------------------------------------------------------------

// Random reads of 1 to 512 bytes with writes and a PIO program, +live=MASK picks the mode
task automatic test_read_basic(); /*verilator no_inline_task*/
  bit [NumSlices-1:0] live = 3'b111;
  if ($value$plusargs("live=%b", live)) cfg.live_mask = live;
  cfg.mem_latency = 40;
  cfg.mem_latency_jitter = 30;
  cfg.mem_stall_percent = 30;
  cfg.tx_stall_percent = 30;
  cfg.rx_gap_percent = 20;
  cfg.peer_window = 12;
  start_program(30);
  foreach (env.mems[s]) begin
    env.mems[s].stall_percent = cfg.mem_stall_percent;
    env.mems[s].latency = cfg.mem_latency;
  end
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_percent = cfg.tx_stall_percent;
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 48; i++) begin
      int unsigned offset;
      int unsigned len;
      draw_read(offset, len, i % 3 == 0);
      queue_read(p, offset, len);
      if (i % 4 == 3) env.queue_peer_writes(p, 1, 1);
    end
  end
  $display("%s: live mask %03b, 96 reads and 24 writes from the peers", test_name, cfg.live_mask);
  bring_up();
  env.run_slices();
  wait_reads();
  env.wait_quiet();
  expect_event(EVT_VOTE_OUT, 0, 0);
  finish_test();
endtask

// Both ports busy with 512-byte reads at 200 cycles of memory latency; 14.4 payload bytes per cycle.
// +len=N reads N bytes instead, for which the specification gives no figure, so the rate is printed only.
task automatic test_read_throughput(); /*verilator no_inline_task*/
  localparam int unsigned Slots = 32;
  int unsigned per_port = 1000;
  int unsigned warmup = 60;
  int unsigned window = 12;
  int unsigned len = MaxPayloadBytes;
  int issued[NumPorts] = '{0, 0};
  real rate[NumPorts];
  bit done[NumPorts] = '{0, 0};
  int open_max = 0;
  int unsigned no_resource;
  int unsigned rx_drops;
  void'($value$plusargs("reads=%d", per_port));
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("len=%d", len));
  cfg.weight_read = 0;
  cfg.rx_gap_percent = 0;
  cfg.peer_window = 32;
  cfg.mem_read_timeout = 100000;
  set_latency(200, 200, 200);
  foreach (env.mems[s]) env.mems[s].stall_percent = 0;
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_percent = 0;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.build_program(0);
  env.deal('{0, 0, 0});
  bring_up();
  $display("[%0d] %s: %0d reads of %0d bytes in flight per requester, %0d measured per port after %0d", cycle,
           test_name, window, len, per_port, warmup);

  // Reads accepted and not yet answered; the peers send nothing but READ_REQs here
  fork
    while (!(done[0] && done[1])) begin
      int open = 0;
      @(posedge clk_i);
      for (int p = 0; p < NumPorts; p++) open += env.fabric.peers[p].acked_ok - env.sb.reads.closed_count[p];
      if (open > open_max) open_max = open;
    end
  join_none
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      begin
        longint started;
        while (!done[port]) begin
            while (env.sb.reads.in_flight(port) + env.fabric.peers[port].pending.size() < window &&
                   issued[port] < warmup + per_port + 2 * window) begin
              queue_read(port, 32 * $urandom_range((cfg.in_size - len) / 32, 0), len);
              issued[port]++;
            end
            if (!env.sb.reads.metering[port] && env.sb.reads.port_rsps[port] >= warmup) begin
              env.sb.reads.meter_start(port);
              started = cycle;
            end
            if (env.sb.reads.metering[port] && env.sb.reads.meter_rsps[port] >= per_port) begin
              rate[port] = env.sb.reads.meter_stop(port);
              $display("[%0d] %s: port %0d carried %0d READ_RSP payload bytes in %0d cycles (%0d responses)", cycle,
                       test_name, port, env.sb.reads.meter_bytes[port], cycle - started, env.sb.reads.meter_rsps[port]);
              $display("[%0d] %s: port %0d READ_RSP payload %0.2f bytes per cycle with %0d-byte reads (%s)", cycle,
                       test_name, port, rate[port], len, len == MaxPayloadBytes ? "limit 14.4" : "no limit given");
              done[port] = 1;
            end
            @(posedge clk_i);
        end
      end
    join_none
  end
  while (!(done[0] && done[1])) @(posedge clk_i);
  wait_reads();
  env.wait_quiet();
  if (len == MaxPayloadBytes)
    foreach (rate[p])
      if (rate[p] < 14.4) fail($sformatf("port %0d READ_RSP payload rate %0.2f bytes per cycle, below 14.4", p, rate[p]));

  // With all 32 slots in use the requesters never have more than 32 reads in flight, so every slot must
  // fill and no READ_REQ may be refused. Shallower runs print the figures only.
  read_event(EVT_NO_RESOURCE, no_resource);
  read_event(EVT_RX_DROP, rx_drops);
  $display("[%0d] %s: at most %0d reads accepted and open at once, %0d READ_REQ copies refused", cycle, test_name,
           open_max, no_resource + rx_drops);
  if (window * NumPorts == Slots) begin
    if (open_max < Slots)
      fail($sformatf("at most %0d reads were accepted and open at once, expected %0d", open_max, Slots));
    if (no_resource + rx_drops != 0)
      fail($sformatf("%0d READ_REQ copies refused while at most %0d reads were in flight", no_resource + rx_drops,
                     Slots));
  end
  finish_test();
endtask

// PIO writes under read-response load. Port 0 carries 512-byte responses and PIO packets to
// peer 0, and PIO packets to a third node bound to port 0 that has no responses queued. Port 1
// carries PIO packets only. Each op to the third node follows an op to peer 0 closely, so that
// it finds that packet waiting behind older responses.
task automatic test_pio_latency_rsp_load(); /*verilator no_inline_task*/
  localparam int Third = NumPorts;
  localparam int IdleLimit = 12;
  localparam int BusyWait = 34;
  localparam int RspWait = 34;
  localparam int MaxQueued = 2;
  int unsigned skews[NumSlices] = '{0, 3, 9};
  int worst[NumPeers] = '{default: 0};
  int count[NumPeers] = '{default: 0};
  int over[NumPeers] = '{default: 0};
  int queued_worst = 0;
  int queued_seen[MaxQueued+2] = '{default: 0};
  int passes = 0;
  loading = 1;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.rx_gap_percent = 0;
  cfg.peer_window = 32;
  set_latency(60, 60, 60);
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.add_spare_peer();
  env.build_program(60);

  // Send every even op to peer 0 that follows one to peer 0 to the third node instead
  foreach (env.plan[i]) begin
    if (i > 0 && i % 2 == 0 && env.plan[i].peer == 0 && env.plan[i-1].peer == 0) begin
      env.plan[i].peer = Third;
      env.plan[i].build(cfg);
    end
  end
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) begin
      if (i == 0) continue;
      if (env.plan[i].peer == Third) env.slices[s].pause[i] = 5 + $urandom_range(15);
      else env.slices[s].pause[i] = 200 + $urandom_range(40);
    end
  end
  env.sb.latency_from = 0;
  bring_up();

  // Record the cycles in which port 0 presents a beat
  fork
    forever begin
      @(posedge clk_i);
      if (env.fabric.sinks[0].vif.tvalid) port0_presenting[cycle] = 1;
    end
  join_none

  fork
    env.run_slices();
    while (loading) begin
      while (env.sb.reads.in_flight(0) + env.fabric.peers[0].pending.size() < 12)
        queue_read(0, 32 * $urandom_range((cfg.in_span - MaxPayloadBytes) / 32, 0), MaxPayloadBytes);
      @(posedge clk_i);
    end
  join_any
  loading = 0;
  wait_reads();
  env.wait_quiet();

  // The limit follows Limits (Latency) of the interface specification. An idle port gives 12 cycles
  // from the last W handshake, so the packet is ready to leave at some cycle of the 12 after it,
  // which the port does not show. A packet in progress at that cycle adds at most 34 beats: 33 for
  // the longest packet (12-byte header, 512 payload bytes and 4-byte CRC in 16-byte beats) and one
  // ACK. Each response to the same node that starts after that cycle and ahead of the PIO packet
  // is older than it, because packets to one node leave in sequence order, so it was queued and
  // adds 33 beats and one ACK at its boundary. The limit is the largest over the possible ready
  // cycles. The queued count that is reported and held to two is taken at the latest of them.
  foreach (env.sb.latency[i]) begin
    int peer = env.plan[env.sb.latency_op[i]].peer;
    int port = env.sb.latency_port[i];
    longint first = env.sb.latency_first[i];
    longint from = first - env.sb.latency[i];
    int queued = 0;
    int limit = IdleLimit;
    for (longint ready = from; ready < from + IdleLimit && ready < first; ready++) begin
      int wait_beats = port0_presenting.exists(ready) ? BusyWait : 0;
      queued = 0;
      foreach (env.sb.read_rsps[peer][n])
        if (env.sb.read_rsps[peer][n].first_cycle > ready && env.sb.read_rsps[peer][n].first_cycle < first) queued++;
      wait_beats += RspWait * queued;
      if (port == 0 && IdleLimit + wait_beats > limit) limit = IdleLimit + wait_beats;
    end
    count[peer]++;
    if (env.sb.latency[i] > worst[peer]) worst[peer] = env.sb.latency[i];
    if (queued > queued_worst) queued_worst = queued;
    queued_seen[queued > MaxQueued + 1 ? MaxQueued + 1 : queued]++;
    $display("[%0d] %s: op %0d to %02h on port %0d: %0d cycles behind %0d queued responses (limit %0d)", cycle,
             test_name, env.sb.latency_op[i], cfg.peer_node[peer], port, env.sb.latency[i], queued, limit);
    if (env.sb.latency[i] > limit) begin
      over[peer]++;
      fail($sformatf("op %0d to %02h: %0d cycles behind %0d queued responses exceeds %0d", env.sb.latency_op[i],
                     cfg.peer_node[peer], env.sb.latency[i], queued, limit));
    end
  end
  // Count the packets to the third node that passed an older one to peer 0
  foreach (env.sb.latency[i]) begin
    if (env.plan[env.sb.latency_op[i]].peer != Third) continue;
    foreach (env.sb.latency[j])
      if (env.plan[env.sb.latency_op[j]].peer == 0 && env.sb.latency_op[j] < env.sb.latency_op[i] &&
          env.sb.latency_first[j] > env.sb.latency_first[i])
        passes++;
  end

  foreach (count[p])
    $display("[%0d] %s: PIO write to first flit to %02h on port %0d: %0d packets, worst %0d cycles, %0d over the limit",
             cycle, test_name, cfg.peer_node[p], env.fabric.peers[p].home_port, count[p], worst[p], over[p]);
  $display("[%0d] %s: packets behind 0, 1, 2 and more than 2 queued responses: %0d, %0d, %0d, %0d", cycle, test_name,
           queued_seen[0], queued_seen[1], queued_seen[2], queued_seen[3]);
  $display("[%0d] %s: %0d packets to %02h passed an older packet to %02h", cycle, test_name, passes,
           cfg.peer_node[Third], cfg.peer_node[0]);
  foreach (count[p]) if (count[p] == 0) fail($sformatf("no latency measured to %02h", cfg.peer_node[p]));
  if (queued_worst > MaxQueued)
    fail($sformatf("a PIO packet waited behind %0d queued responses, more than %0d", queued_worst, MaxQueued));
  if (queued_seen[1] + queued_seen[2] == 0) fail("no PIO packet waited behind a queued response");
  if (passes == 0) fail($sformatf("no packet to %02h passed one waiting behind responses", cfg.peer_node[Third]));
  finish_test();
endtask

// One slice's read data differs: +role=reference or other, +mode=whole, first, last or mid
task automatic test_read_diverge(); /*verilator no_inline_task*/
  string role = "reference";
  string mode_name = "whole";
  diverge_e mode;
  int target = 10;
  int unsigned offsets[$];
  int unsigned lane;
  int unsigned len = 200;
  void'($value$plusargs("role=%s", role));
  void'($value$plusargs("mode=%s", mode_name));
  case (mode_name)
    "first": mode = DIVERGE_FIRST;
    "last": mode = DIVERGE_LAST;
    "mid": mode = DIVERGE_MID;
    default: mode = DIVERGE_WHOLE;
  endcase
  cfg.weight_read = 0;
  start_program(10);
  if (role == "reference") set_latency(60, 90, 20);
  else set_latency(20, 50, 110);
  bring_up();
  env.run_slices();

  // The vote-out comes after the PIO program, so the voted program needs no change
  for (int i = 0; i < 24; i++) begin
    int unsigned offset;
    draw_page_read(offset, len);
    offsets.push_back(offset);
    queue_read(0, offset, len);
  end
  lane = mode == DIVERGE_FIRST ? offsets[target] % 32 : mode == DIVERGE_LAST ? (offsets[target] + len - 1) % 32 : 0;
  env.mems[2].diverge(mode, slice_addr(0, offsets[target]) & ~40'h1f, lane);
  env.queue_peer_writes(1, 10, 0);
  expect_live(3'b011);
  $display("[%0d] %s: slice 2 is the %s slice and diverges (%s, lane %0d) on read %0d at %010h", cycle, test_name,
           role, mode.name(), lane, target, slice_addr(0, offsets[target]));
  wait_reads();
  env.wait_quiet();
  expect_event(EVT_MISCOMPARE, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// The reference delivers each beat just inside the read timeout while the others wait ahead of it.
// Nobody may be timed out, and the others must be seen waiting with RREADY low.
task automatic slow_reference_phase(int leader, int reads, int unsigned gap);
  longint wait_max[NumSlices];
  env.mems[leader].r_gap = gap;
  foreach (env.mems[s]) env.mems[s].r_wait_max = 0;
  for (int i = 0; i < reads; i++) begin
    int unsigned offset;
    draw_page_read(offset, 160);
    queue_read(0, offset, 160);
  end
  wait_reads();
  env.mems[leader].r_gap = 0;
  env.mems[leader].r_gap_until = 0;
  foreach (env.mems[s]) begin
    wait_max[s] = env.mems[s].r_wait_max;
    $display("[%0d] %s: slice %0d waited at most %0d cycles with RVALID high and RREADY low", cycle, test_name, s,
             wait_max[s]);
  end
  foreach (env.mems[s])
    if (s != leader && cfg.live_mask[s] && wait_max[s] < gap / 2)
      fail($sformatf("slice %0d never waited on the slow reference, so the case was not reached", s));
  expect_event(EVT_MEM_TIMEOUT, 0, 0);
  expect_event(EVT_VOTE_OUT, 0, 0);
endtask

// A slice lags past its read timeout while the others agree; a slice ahead and waiting is never timed out
task automatic test_read_lag_timeout(); /*verilator no_inline_task*/
  cfg.mem_read_timeout = 2000;
  cfg.weight_read = 0;
  start_program(6);
  set_latency(20, 40, 40);
  bring_up();
  env.run_slices();
  slow_reference_phase(0, 4, 1500);

  // Slice 2 stops answering reads
  env.mems[2].hold_r = 1;
  $display("[%0d] %s: slice 2 stops its R channel", cycle, test_name);
  for (int i = 0; i < 12; i++) begin
    int unsigned offset;
    int unsigned len;
    draw_read(offset, len, i % 2);
    queue_read(i % 2, offset, len);
  end
  expect_live(3'b011);
  wait_reads();
  env.mems[2].hold_r = 0;
  env.wait_quiet();
  expect_event(EVT_MEM_TIMEOUT, 1, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// Two live slices miscompare on a read: +probation=other, reference or none
task automatic test_read_probation(); /*verilator no_inline_task*/
  string which = "other";
  int target = 6;
  int unsigned offsets[$];
  int dissenter = 1;
  int bursts[NumSlices];
  void'($value$plusargs("probation=%s", which));
  cfg.live_mask = 3'b011;
  cfg.probation = which == "none" ? 3'b000 : 3'b010;
  cfg.weight_read = 0;
  start_program(6);
  if (which == "reference") set_latency(80, 20, 20);
  else set_latency(20, 80, 20);
  env.sb.reads.min_agree = 1;
  bring_up();
  env.run_slices();
  for (int i = 0; i < 16; i++) begin
    int unsigned offset;
    draw_page_read(offset, 256);
    offsets.push_back(offset);
    queue_read(0, offset, 256);
  end
  env.mems[dissenter].diverge(DIVERGE_WHOLE, slice_addr(0, offsets[target]) & ~40'h1f, 0);
  $display("[%0d] %s: slice 1 diverges on read %0d, probation %03b, slice 1 is the %s", cycle, test_name, target,
           cfg.probation, which == "reference" ? "reference" : "other slice");
  if (which == "none") begin
    qtm_read_req req;
    while (!halt_o && cycle < 80000) @(posedge clk_i);
    if (!halt_o) fail("no halt after a two-slice read miscompare without a probation bit");

    // A halted hub issues no new slice memory requests
    repeat (2) @(posedge clk_i);
    foreach (env.mems[s]) bursts[s] = env.mems[s].events.size();
    repeat (2000) @(posedge clk_i);
    foreach (env.mems[s])
      if (env.mems[s].events.size() != bursts[s])
        fail($sformatf("slice %0d got %0d new bursts after the halt", s, env.mems[s].events.size() - bursts[s]));
    req = read_req(0, target);
    if (req != null && req.copies != 0) fail("the read that miscompared was answered");
    env.ref_model.halt = 1;
    env.sb.reads.allow_failed = 1;
    drop_peer_traffic();
    expect_event(EVT_HALT, 1);
    finish_test(0);
  end
  expect_live(3'b001);
  wait_reads();
  env.wait_quiet();
  expect_event(EVT_MISCOMPARE, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// The reference stalls mid-slot: it is voted out by its own timeout, the others are not
task automatic test_reference_stall(); /*verilator no_inline_task*/
  int unsigned offset;
  cfg.mem_read_timeout = 2000;
  cfg.weight_read = 0;
  start_program(6);
  // The others trail the reference by two cycles, so timers that ran while waiting would fire with its own
  set_latency(20, 22, 22);
  bring_up();
  env.run_slices();
  slow_reference_phase(0, 3, 1500);

  draw_page_read(offset, 320);
  env.mems[0].stall_addr = slice_addr(0, offset) & ~40'h1f;
  env.mems[0].stall_beat = 3;
  foreach (env.mems[s]) env.mems[s].r_wait_max = 0;
  queue_read(0, offset, 320);
  for (int i = 0; i < 8; i++) begin
    int unsigned other;
    int unsigned len;
    draw_read(other, len, i % 2);
    queue_read(i % 2, other, len);
  end
  expect_live(3'b110);
  wait_reads();
  env.mems[0].hold_r = 0;
  report_first_beats(slice_addr(0, offset) & ~40'h1f);
  env.wait_quiet();
  expect_event(EVT_MEM_TIMEOUT, 1, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// Slice 0 must have returned the first beat of the stalled slot first, or the case was not reached
function automatic void report_first_beats(bit [MemAddrWidth-1:0] addr);
  longint first[NumSlices] = '{-1, -1, -1};
  foreach (env.mems[s])
    foreach (env.mems[s].reads[i])
      if (env.mems[s].reads[i].addr == addr && first[s] < 0) first[s] = env.mems[s].reads[i].first_cycle;
  $display("[%0d] %s: first beat of %010h at cycles %0d, %0d and %0d; slices 1 and 2 waited up to %0d and %0d cycles",
           cycle, test_name, addr, first[0], first[1], first[2], env.mems[1].r_wait_max, env.mems[2].r_wait_max);
  if (first[0] < 0 || (first[1] >= 0 && first[1] < first[0]) || (first[2] >= 0 && first[2] < first[0]))
    fail("slice 0 was not the reference of the stalled slot");
endfunction

// The reference is voted out mid-slot, then the two survivors mismatch with a probation bit set
task automatic test_reference_promotion(); /*verilator no_inline_task*/
  int unsigned offset;
  int unsigned len = 320;
  cfg.mem_read_timeout = 2000;
  cfg.probation = 3'b010;
  cfg.weight_read = 0;
  start_program(6);
  set_latency(20, 50, 80);
  env.sb.reads.min_agree = 1;
  bring_up();
  env.run_slices();
  draw_page_read(offset, len);
  env.mems[0].stall_addr = slice_addr(0, offset) & ~40'h1f;
  env.mems[0].stall_beat = 3;
  env.mems[1].diverge(DIVERGE_LAST, slice_addr(0, offset) & ~40'h1f, (offset + len - 1) % 32);
  $display("[%0d] %s: slice 0 stalls at beat 3 of %010h, slice 1 (probation) differs in the last word", cycle,
           test_name, slice_addr(0, offset));
  queue_read(0, offset, len);
  for (int i = 0; i < 6; i++) begin
    int unsigned other;
    int unsigned other_len;
    draw_read(other, other_len, i % 2);
    queue_read(i % 2, other, other_len);
  end
  expect_live(3'b100);
  wait_reads();
  env.mems[0].hold_r = 0;
  env.wait_quiet();
  expect_event(EVT_MEM_TIMEOUT, 1, 1);
  expect_event(EVT_VOTE_OUT, 2, 2);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// A read, then a write to the same bytes; the corrupt reference forces a repeated fetch after the write
task automatic test_refetch_order(); /*verilator no_inline_task*/
  int unsigned offset = 'h2340;
  int unsigned len = 96;
  byte unsigned data[$];
  qtm_read_req req;
  cfg.weight_read = 0;
  start_program(6);
  set_latency(20, 60, 60);
  for (int i = 0; i < len; i++) data.push_back(8'($urandom()));
  env.mems[0].diverge(DIVERGE_WHOLE, slice_addr(0, offset) & ~40'h1f, 0);
  expect_live(3'b110);
  bring_up();
  env.run_slices();
  queue_read(0, offset, len);
  env.fabric.peers[0].queue_write(cfg.in_window[0], offset, data);
  $display("[%0d] %s: READ_REQ then WRITE of %0d bytes at offset %05h, slice 0 returns corrupt data", cycle,
           test_name, len, offset);
  wait_reads();
  env.wait_quiet();
  req = read_req(0, 0);
  if (req == null || req.first_rsp == null) fail("the read was never answered");
  else if (req.first_rsp.payload != data) fail("the repeated fetch did not see the write accepted after the read");
  else $display("[%0d] %s: the response carries the written bytes", cycle, test_name);
  expect_event(EVT_MISCOMPARE, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// The ACK of a READ_RSP is lost and the slices disagree on the replay: +live=111 or 011
task automatic test_replay_mismatch(); /*verilator no_inline_task*/
  bit [NumSlices-1:0] live = 3'b011;
  int unsigned offset = 'h4410;
  int unsigned len = 128;
  byte unsigned data[$];
  qtm_read_req req;
  qtm_packet resend;
  void'($value$plusargs("live=%b", live));
  cfg.live_mask = live;
  cfg.ack_timeout = 1500;
  cfg.weight_read = 0;
  start_program(4);
  set_latency(20, 40, 60);
  for (int i = 0; i < len; i++) data.push_back(8'($urandom()));
  bring_up();
  env.run_slices();
  env.fabric.peers[0].drop_rsp_acks = 1;
  queue_read(0, offset, len);
  wait_rsp(0, 0, 1);

  // The bytes change on every slice, then slice 1 returns different data on the replay
  env.fabric.peers[0].queue_write(cfg.in_window[0], offset, data);
  env.mems[1].diverge(DIVERGE_MID, slice_addr(0, offset) & ~40'h1f, 0);
  $display("[%0d] %s: first READ_RSP seen, its ACK lost, bytes rewritten, slice 1 differs on the replay", cycle,
           test_name);
  wait_rsp(0, 0, 2, 20000);
  wait_reads();
  env.wait_quiet();
  req = read_req(0, 0);
  if (req != null && req.rsps.size() >= 2) begin
    resend = req.rsps[1];
    $display("[%0d] %s: replay %s", cycle, test_name, resend.describe());
    if (resend.seq != req.first_rsp.seq || resend.tag != req.first_rsp.tag)
      fail("the replay changed its sequence number or tag");
    if ($countones(live) == 3) begin
      if (resend.addr[RspErrBit] || resend.payload != data) fail("the replay does not carry the majority data");
    end else if (!resend.addr[RspErrBit]) begin
      fail("the two-slice replay mismatch was not answered with an error response");
    end
  end
  expect_event(EVT_VOTE_OUT, 0, 0);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// A read and a write to the same bytes from two sources, a few cycles apart in both orders
task automatic test_read_write_order(); /*verilator no_inline_task*/
  int unsigned shared_window = 8;
  int rounds = 13;
  int saw_old = 0;
  int saw_new = 0;
  byte unsigned old_data[$][$];
  byte unsigned new_data[$][$];
  int unsigned len = 64;
  cfg.weight_read = 0;
  cfg.rx_gap_percent = 0;
  start_program(4);
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  bring_up();
  // Window 8 lets peer 1 read peer 0's slice range
  env.regs.window(shared_window, cfg.peer_node[1], cfg.in_base[0], cfg.in_size, 1, 0);
  env.sb.reads.add_window(shared_window, cfg.in_base[0]);
  env.run_slices();
  for (int r = 0; r < rounds + 2; r++) begin
    int unsigned offset = 'h5000 + r * 'h100;
    int delta = r - rounds / 2;
    byte unsigned previous[$];
    byte unsigned after[$];
    for (int i = 0; i < len; i++) begin
      previous.push_back(env.mems[0].peek(slice_addr(0, offset + i)));
      after.push_back(8'($urandom()));
    end
    old_data.push_back(previous);
    new_data.push_back(after);
    if (r < rounds) begin
      // Two sources: the read comes delta cycles after the write
      if (delta < 0) begin
        env.fabric.peers[1].queue_other(PKT_READ_REQ, shared_window, offset, len);
        repeat (-delta) @(posedge clk_i);
        env.fabric.peers[0].queue_write(cfg.in_window[0], offset, after);
      end else begin
        env.fabric.peers[0].queue_write(cfg.in_window[0], offset, after);
        repeat (delta) @(posedge clk_i);
        env.fabric.peers[1].queue_other(PKT_READ_REQ, shared_window, offset, len);
      end
    end else begin
      // One source: sequence order decides
      if (r == rounds) begin
        queue_read(0, offset, len);
        env.fabric.peers[0].queue_write(cfg.in_window[0], offset, after);
      end else begin
        env.fabric.peers[0].queue_write(cfg.in_window[0], offset, after);
        queue_read(0, offset, len);
      end
    end
    wait_reads();
  end
  env.wait_quiet();
  for (int r = 0; r < rounds + 2; r++) begin
    qtm_read_req req = r < rounds ? read_req(1, r) : read_req(0, r - rounds);
    string seen;
    if (req == null || req.first_rsp == null) begin
      fail($sformatf("round %0d: no response", r));
      continue;
    end
    if (req.first_rsp.payload == old_data[r]) begin
      seen = "before the write";
      if (r < rounds) saw_old++;
    end else if (req.first_rsp.payload == new_data[r]) begin
      seen = "after the write";
      if (r < rounds) saw_new++;
    end else begin
      seen = "neither";
      fail($sformatf("round %0d: response matches neither the old nor the new bytes", r));
    end
    $display("%s: round %0d (%s, read %0d cycles after the write): read placed %s", test_name, r,
             r < rounds ? "two sources" : "one source", r < rounds ? r - rounds / 2 : 0, seen);
    if (r == rounds && req.first_rsp.payload != old_data[r]) fail("a read sequenced before a write saw the write");
    if (r == rounds + 1 && req.first_rsp.payload != new_data[r]) fail("a read sequenced after a write missed it");
  end
  $display("%s: two-source rounds: %0d reads before the write, %0d after", test_name, saw_old, saw_new);
  if (saw_old == 0 || saw_new == 0) fail("the sweep did not produce both orders");
  finish_test();
endtask

// Remote reads under drop, corruption, duplication and delay on both ports
task automatic test_read_lossy(); /*verilator no_inline_task*/
  cfg.fault_drop_percent = 4;
  cfg.fault_corrupt_percent = 4;
  cfg.fault_dup_percent = 5;
  cfg.fault_delay_percent = 4;
  cfg.fault_rx_drop_percent = 4;
  cfg.fault_ack_drop_percent = 4;
  cfg.other_port_percent = 30;
  cfg.ack_timeout = 1500;
  cfg.rx_gap_percent = 10;
  cfg.weight_read = 5;
  start_program(40);
  env.sb.reads.check_port = 0;
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 40; i++) begin
      int unsigned offset;
      int unsigned len;
      draw_read(offset, len, i % 4 == 0);
      queue_read(p, offset, len);
      if (i % 3 == 2) env.queue_peer_writes(p, 1, 0);
    end
  end
  bring_up();
  env.run_slices();
  wait_reads(600000);
  env.wait_quiet();
  expect_event(EVT_VOTE_OUT, 0, 0);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// One R beat answered SLVERR votes its own slice out
task automatic test_read_mem_error(); /*verilator no_inline_task*/
  cfg.weight_read = 0;
  start_program(6);
  bring_up();
  env.run_slices();
  for (int i = 0; i < 10; i++) begin
    int unsigned offset;
    int unsigned len;
    draw_read(offset, len, i % 2);
    queue_read(i % 2, offset, len);
  end
  wait_reads();
  env.mems[1].error_r = 1;
  expect_live(3'b101);
  $display("[%0d] %s: slice 1 answers its next R beat with SLVERR", cycle, test_name);
  for (int i = 0; i < 10; i++) begin
    int unsigned offset;
    int unsigned len;
    draw_read(offset, len, i % 2);
    queue_read(i % 2, offset, len);
  end
  wait_reads();
  env.wait_quiet();
  expect_event(EVT_MEM_ERROR, 1, 1);
  expect_event(EVT_VOTE_OUT, 1, 1);
  finish_test();
endtask

// The requester goes down with responses outstanding; after a destination reset more reads than slots succeed
task automatic test_read_dest_down(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] value;
  int unsigned count;
  int polls = 0;
  cfg.ack_timeout = 600;
  cfg.weight_read = 0;
  start_program(6);
  bring_up();
  env.run_slices();
  for (int i = 0; i < 10; i++) begin
    int unsigned offset;
    int unsigned len;
    draw_read(offset, len, i % 2);
    queue_read(0, offset, len);
    queue_read(1, offset, len);
  end
  wait_reads();

  // Peer 0 loses every packet of the hub's from now on, ACKs for its own requests excepted.
  // The retries fail over, and a destination reset keeps the new binding.
  env.fabric.peers[0].blackhole = 1;
  env.sb.reads.check_port = 0;
  for (int i = 0; i < 8; i++) begin
    int unsigned offset;
    int unsigned len;
    draw_read(offset, len, 0);
    queue_read(0, offset, len);
  end
  $display("[%0d] %s: peer 0 drops every response from now on", cycle, test_name);
  do begin
    repeat (500) @(posedge clk_i);
    read_event(EVT_DEST_DOWN, count);
    polls++;
  end while (count == 0 && polls < 100);
  if (count == 0) fail("the requester never went down");
  while (env.fabric.peers[0].pending.size() + env.fabric.peers[0].outstanding.size() != 0) @(posedge clk_i);
  repeat (200) @(posedge clk_i);
  env.sb.reads.expect_failed(0);
  value = 0;
  value[qtm_reg_pkg::DestCmdNodeLsb+:8] = cfg.peer_node[0];
  value[qtm_reg_pkg::DestCmdResetLsb] = 1;
  env.apb.write(qtm_reg_pkg::RegDestCmd, value);
  do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
  env.fabric.peers[0].blackhole = 0;
  $display("[%0d] %s: destination %02h reset, 40 more reads from each peer", cycle, test_name, cfg.peer_node[0]);

  // More reads than buffer slots: a slot held by a failed response would stall them
  for (int i = 0; i < 40; i++) begin
    int unsigned offset;
    int unsigned len;
    draw_read(offset, len, i % 3 == 0);
    queue_read(0, offset, len);
    queue_read(1, offset, len);
  end
  wait_reads();
  env.wait_quiet();
  expect_event(EVT_DEST_DOWN, 1);
  expect_event(EVT_VOTE_OUT, 0, 0);
  finish_test();
endtask

// A READ_REQ to a window without the read right gets DENIED and no READ_REQ reaches a slice
task automatic test_read_denied(); /*verilator no_inline_task*/
  int unsigned write_only = 9;
  int bursts[NumSlices];
  cfg.weight_read = 0;
  start_program(4);
  bring_up();
  // Window 9 grants peer 0 the write right only
  env.regs.window(write_only, cfg.peer_node[0], cfg.in_base[0], cfg.in_size, 0, 1);
  env.sb.reads.add_window(write_only, cfg.in_base[0]);
  env.run_slices();
  for (int i = 0; i < 6; i++) begin
    int unsigned offset;
    int unsigned len;
    draw_read(offset, len, 0);
    queue_read(0, offset, len);
  end
  wait_reads();
  foreach (env.mems[s]) bursts[s] = env.mems[s].reads.size();
  env.fabric.peers[0].allow_denied = 1;
  env.fabric.peers[0].queue_other(PKT_READ_REQ, write_only, 'h100, 64);
  $display("[%0d] %s: peer 0 reads through write-only window %0d", cycle, test_name, write_only);
  wait_reads();
  repeat (2000) @(posedge clk_i);
  foreach (env.mems[s])
    if (env.mems[s].reads.size() != bursts[s]) fail($sformatf("slice %0d was read for a denied request", s));
  if (env.fabric.peers[0].denied_seen == 0) fail("the READ_REQ was not answered DENIED");

  // The peer's next incarnation reads normally
  for (int i = 0; i < 6; i++) begin
    int unsigned offset;
    int unsigned len;
    draw_read(offset, len, 1);
    queue_read(0, offset, len);
  end
  wait_reads();
  env.wait_quiet();
  expect_event(EVT_DENIED_SENT, 1);
  finish_test();
endtask

// Check the READ_RSP that answers a peer's READ_REQ against every slice's memory
task automatic check_read_rsp(int peer, qtm_packet req, int unsigned offset);
  qtm_packet rsp;
  int found;
  int mismatches;
  bit [MemAddrWidth-1:0] base;
  found = 0;
  foreach (env.sb.read_rsps[peer][n]) begin
    qtm_packet seen;
    seen = env.sb.read_rsps[peer][n];
    if (seen.addr[15:0] == req.seq && seen.addr[RspTagLsb+:TagWidth] == req.tag) begin
      rsp = seen;
      found++;
    end
  end
  if (found != 1) begin
    fail($sformatf("%0d READ_RSPs to peer %0d answer seq %0d tag %0d, expected 1", found, peer,
                   req.seq, req.tag));
    return;
  end
  if (rsp.addr[RspErrBit]) fail("READ_RSP carries the error flag");
  if (rsp.len != req.len || rsp.payload.size() != int'(req.len)) begin
    fail($sformatf("READ_RSP len %0d with %0d payload bytes, expected %0d", rsp.len,
                   rsp.payload.size(), req.len));
    return;
  end
  base = cfg.in_base[peer] + offset;
  mismatches = 0;
  for (int s = 0; s < NumSlices; s++) begin
    for (int i = 0; i < int'(req.len); i++) begin
      if (rsp.payload[i] != env.mems[s].peek(base + i)) mismatches++;
    end
  end
  if (mismatches != 0) fail($sformatf("%0d READ_RSP bytes differ from the slices' memory", mismatches));
  $display("[%0d] %s: READ_RSP of %0d bytes at slice address %010h matches every slice", cycle,
           test_name, rsp.len, base);
endtask

// A peer reads an unaligned range of its window while the slices write to the fabric. A second
// read loses its first READ_RSP at the peer, so the hub replays it after the ACK timeout.
task automatic test_read_smoke(); /*verilator no_inline_task*/
  qtm_packet req;
  qtm_packet lost_req;
  int unsigned offset = 'h413;
  int unsigned lost_offset = 'h1000;
  int replays;
  cfg.weight_read = 0;
  start_program(6);
  env.fabric.peers[0].queue_other(PKT_READ_REQ, cfg.in_window[0], offset, 200);
  req = env.fabric.peers[0].pending[$];
  bring_up();
  env.run_slices();
  env.wait_quiet();
  check_read_rsp(0, req, offset);

  $display("[%0d] %s: second read, its first READ_RSP lost at the peer", cycle, test_name);
  replays = 0;
  env.fabric.peers[0].queue_other(PKT_READ_REQ, cfg.in_window[0], lost_offset, 96);
  lost_req = env.fabric.peers[0].pending[$];
  env.fabric.peers[0].blackhole = 1;
  fork
    begin
      while (env.sb.read_rsps[0].size() < 2) @(posedge clk_i);
      env.fabric.peers[0].blackhole = 0;
      $display("[%0d] %s: first copy dropped", cycle, test_name);
    end
    while (env.sb.resends[0] == 0) begin
      @(posedge clk_i);
      if (dut.replay.req_valid && dut.replay.req_ready) replays++;
    end
  join
  env.wait_quiet();
  if (replays != 1) fail($sformatf("%0d replay requests reached the comparator, expected 1", replays));
  check_read_rsp(0, lost_req, lost_offset);
  if (env.sb.rsp_delivered[0] != 2) fail($sformatf("%0d READ_RSPs delivered, expected 2",
                                                   env.sb.rsp_delivered[0]));
  expect_event(EVT_NO_RESOURCE, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_read_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_read_basic": test_read_basic();
    "top_read_throughput": test_read_throughput();
    "top_pio_latency_rsp_load": test_pio_latency_rsp_load();
    "top_read_diverge": test_read_diverge();
    "top_read_lag_timeout": test_read_lag_timeout();
    "top_read_probation": test_read_probation();
    "top_reference_stall": test_reference_stall();
    "top_reference_promotion": test_reference_promotion();
    "top_refetch_order": test_refetch_order();
    "top_replay_mismatch": test_replay_mismatch();
    "top_read_write_order": test_read_write_order();
    "top_read_lossy": test_read_lossy();
    "top_read_mem_error": test_read_mem_error();
    "top_read_dest_down": test_read_dest_down();
    "top_read_denied": test_read_denied();
    "top_read_smoke": test_read_smoke();
    default: found = 1'b0;
  endcase
endtask
