// Failed destinations with fetched read responses

typedef enum {
  FailReset,
  FailDenied,
  FailResync,
  FailRetries
} fail_cause_e;

// Where the response's slot read stood when its destination failed
typedef enum {
  ReadBefore,
  ReadBegins,
  ReadRuns,
  ReadEnded
} read_place_e;

// First beats seen on the links
typedef struct {
  int cycle;
  int port;
  pkt_hdr_t hdr;
} first_beat_t;

first_beat_t first_beats[$];
bit beat_shown[2];
bit beat_open[2];

// Failed incarnations, by stream, and the cycle of their failure
int failed_since[longint];

// Slot reads and frees, counted from the release of the slot's response
int slot_read_cycles[NumSlots][$];
int slot_free_count[NumSlots];
int slot_free_cycle[NumSlots];

// Last response taken by the destination table and its allocation result
int rsp_taken_at = -1;
int rsp_done_at = -1;
int rsp_done_count = 0;
logic [SeqWidth-1:0] rsp_done_seq;
logic [TagWidth-1:0] rsp_done_tag;

// Last good replay handed back
int replay_done_at = -1;
logic [SlotWidth-1:0] replay_done_slot;

// Failures of the watched node as the unit sees them
int watch_node = -1;
int failure_seen_at;

// Incarnation of each node, advanced by every software reset
logic [IncWidth-1:0] node_inc[int];

// Cases reached, by cause and place of the slot read
int places_reached[string];

function automatic string case_name(input fail_cause_e cause, input read_place_e place);
  return $sformatf("%s %s", cause.name(), place.name());
endfunction

function automatic logic [IncWidth-1:0] inc_of(input logic [NodeWidth-1:0] node);
  return node_inc.exists(int'(node)) ? node_inc[int'(node)] : IncBase;
endfunction

function automatic void clear_slot(input logic [SlotWidth-1:0] slot);
  slot_read_cycles[slot].delete();
  slot_free_count[slot] = 0;
  slot_free_cycle[slot] = -1;
endfunction

// Check a first beat against the failed incarnations
function automatic void note_first_beat(input int port, input pkt_hdr_t hdr);
  first_beat_t beat;
  longint stream;
  beat.cycle = cycle;
  beat.port = port;
  beat.hdr = hdr;
  first_beats.push_back(beat);
  if (hdr.ptype == PKT_ACK) return;
  stream = stream_of(hdr.dst, hdr.inc);
  if (failed_since.exists(stream) && cycle > failed_since[stream]) begin
    fail_check($sformatf(
               "cycle %0d port %0d: %s to %0h seq %0d inc %0h tag %0h starts %0d cycles after its destination failed",
               cycle, port, hdr.ptype.name(), hdr.dst, hdr.seq, hdr.inc, hdr.tag,
               cycle - failed_since[stream]));
  end
endfunction

always @(posedge clk) begin
  pkt_hdr_t hdr;
  if (!rst_n) begin
    beat_shown = '{0, 0};
    beat_open  = '{0, 0};
  end else begin
    // Note every first beat in the cycle it becomes valid
    for (int p = 0; p < 2; p++) begin
      if (tvalid[p]) begin
        if (!beat_open[p] && !beat_shown[p]) begin
          hdr = pkt_hdr_t'(tdata[p][$bits(pkt_hdr_t)-1:0]);
          beat_shown[p] = 1'b1;
          note_first_beat(p, hdr);
        end
        if (tready[p]) begin
          beat_open[p]  = !tlast[p];
          beat_shown[p] = 1'b0;
        end
      end
    end

    // Count slot reads and frees
    if (drain0.req_valid && drain0.req_ready && !drain0.req_write) begin
      slot_read_cycles[drain0.req_addr[BufAddrWidth-1:WordIndexWidth]].push_back(cycle);
    end
    if (drain1.req_valid && drain1.req_ready && !drain1.req_write) begin
      slot_read_cycles[drain1.req_addr[BufAddrWidth-1:WordIndexWidth]].push_back(cycle);
    end
    if (slot0.free_valid) begin
      slot_free_count[slot0.free_slot]++;
      slot_free_cycle[slot0.free_slot] = cycle;
    end
    if (slot1.free_valid) begin
      slot_free_count[slot1.free_slot]++;
      slot_free_cycle[slot1.free_slot] = cycle;
    end

    // Start the records of a slot when its response or replay is handed over
    if (rsp_req.valid && rsp_req.ready && rsp_req.req.has_slot) begin
      clear_slot(rsp_req.req.slot);
      rsp_taken_at = cycle;
    end
    if (replay0.done_valid && !replay0.done_err) begin
      clear_slot(replay0.done_slot);
      replay_done_at   = cycle;
      replay_done_slot = replay0.done_slot;
    end
    if (rsp_req.done_valid) begin
      rsp_done_count++;
      rsp_done_at  = cycle;
      rsp_done_seq = rsp_req.done_seq;
      rsp_done_tag = rsp_req.done_tag;
    end

    // Note the failure of the watched node
    if (watch_node >= 0) begin
      if (sw_upd.valid && sw_upd.ready && 2'(sw_upd.op) == NodeReset && int'(sw_upd.node) == watch_node)
        failure_seen_at = cycle;
      if (ack_in0.valid && ack_in0.status != ACK_OK && int'(ack_in0.node) == watch_node)
        failure_seen_at = cycle;
      if (ack_in1.valid && ack_in1.status != ACK_OK && int'(ack_in1.node) == watch_node)
        failure_seen_at = cycle;
    end
  end
end

// Wait for the first beat of a packet of one type to a node, after entry `since` of the log
task automatic wait_first_beat(input logic [NodeWidth-1:0] node, input pkt_type_e ptype,
                               input int since, input int limit, output int found);
  found = -1;
  for (int waited = 0; waited < limit && found < 0; waited++) begin
    @(posedge clk);
    for (int i = since; i < first_beats.size() && found < 0; i++) begin
      if (first_beats[i].hdr.dst == node && first_beats[i].hdr.ptype == ptype) found = i;
    end
  end
  if (found < 0) fail_check($sformatf("no %s to %0h on the links", ptype.name(), node));
endtask

// Present a destination command so that the unit takes it at a cycle
task automatic node_command_at(input logic [1:0] op, input logic [NodeWidth-1:0] node,
                               input logic port, input int at);
  @(negedge clk);
  while (cycle < at) @(negedge clk);
  sw_upd.valid <= 1'b1;
  if (!$cast(sw_upd.op, op)) fail_check("bad node command");
  sw_upd.node <= node;
  sw_upd.port <= port;
  @(posedge clk);
  while (!sw_upd.ready) @(posedge clk);
  sw_upd.valid <= 1'b0;
endtask

// Present a failure of a node at a cycle: a software reset, or an ACK DENIED or RESYNC for one of
// its sent packets
task automatic fail_node_at(input fail_cause_e cause, input logic [NodeWidth-1:0] node,
                            input logic port, input pkt_hdr_t packet, input int at);
  pending_ack_t item;
  watch_node = int'(node);
  failure_seen_at = -1;
  failed_since[stream_of(node, inc_of(node))] = at;
  if (cause == FailReset) begin
    node_command_at(NodeReset, node, port, at);
  end else begin
    item.due = at;
    item.port = 0;
    item.ack.node = node;
    item.ack.seq = packet.seq;
    item.ack.inc = packet.inc;
    item.ack.tag = packet.tag;
    item.ack.status = (cause == FailDenied) ? ACK_DENIED : ACK_RESYNC;
    pending.push_back(item);
    while (cycle <= at) @(posedge clk);
  end
endtask

// Count the slot reads done by a cycle
function automatic int words_read(input logic [SlotWidth-1:0] slot, input int at);
  int done;
  done = 0;
  for (int i = 0; i < slot_read_cycles[slot].size(); i++) begin
    if (slot_read_cycles[slot][i] <= at) done++;
  end
  return done;
endfunction

// Name the place of a slot read at a cycle
function automatic read_place_e read_place(input logic [SlotWidth-1:0] slot, input int words,
                                           input int at);
  int done;
  done = words_read(slot, at);
  if (done == 0) return ReadBefore;
  if (slot_read_cycles[slot][0] == at) return ReadBegins;
  if (done < words) return ReadRuns;
  return ReadEnded;
endfunction

// Send a write to a node after its failure and check that it opens the next incarnation
task automatic check_restart(input string what, input logic [NodeWidth-1:0] node);
  int since;
  int found;
  since = first_beats.size();
  issue(1'b1, PKT_WRITE, node, 8);
  wait_first_beat(node, PKT_WRITE, since, 2000, found);
  if (found >= 0) begin
    $display("%s: next write to %0h leaves on port %0d with inc %0h seq %0d sync %0d", what, node,
             first_beats[found].port, first_beats[found].hdr.inc, first_beats[found].hdr.seq,
             first_beats[found].hdr.sync);
    if (first_beats[found].hdr.inc != inc_of(node) || !first_beats[found].hdr.sync ||
        first_beats[found].hdr.seq != 0) begin
      fail_check($sformatf("%s: write after the failure has inc %0h seq %0d sync %0d, expected inc %0h seq 0 sync 1",
                           what, first_beats[found].hdr.inc, first_beats[found].hdr.seq,
                           first_beats[found].hdr.sync, inc_of(node)));
    end
  end
  drain();
endtask

// Send a read to a node whose copy the peer loses, so that it waits for its ACK
task automatic send_lost_read(input logic [NodeWidth-1:0] node, output pkt_hdr_t read);
  int since;
  int found;
  since = first_beats.size();
  drop_packets[node] = 1;
  issue(1'b1, PKT_READ_REQ, node, 8, 1'b0);
  wait_first_beat(node, PKT_READ_REQ, since, 500, found);
  read = (found >= 0) ? first_beats[found].hdr : '0;
  repeat (4) @(posedge clk);
endtask

// Hold a link on the first beat of a write to another node
task automatic hold_link_on_write(input int port, input logic [NodeWidth-1:0] node);
  int since;
  int found;
  since = first_beats.size();
  ready_forced_low[port] = 1'b1;
  issue(1'b1, PKT_WRITE, node, 8);
  wait_first_beat(node, PKT_WRITE, since, 500, found);
endtask

// Check the failure counts of one case and report what happened to the response
task automatic check_failure_counts(input string what, input int downs, input int expected_downs,
                                    input int fails, input bit read_failed, input pkt_hdr_t read);
  if (events(EVT_DEST_DOWN) - downs != expected_downs) begin
    fail_check($sformatf("%s: %0d destination down events, expected %0d", what,
                         events(EVT_DEST_DOWN) - downs, expected_downs));
  end
  if (fail_reports - fails != int'(read_failed)) begin
    fail_check($sformatf("%s: %0d failed reads reported, expected %0d", what, fail_reports - fails,
                         read_failed));
  end else if (read_failed && (last_fail_node != read.dst || last_fail_seq != read.seq ||
                               last_fail_tag != read.tag)) begin
    fail_check($sformatf("%s: failed read reported as node %0h seq %0d tag %0h, sent as seq %0d tag %0h",
                         what, last_fail_node, last_fail_seq, last_fail_tag, read.seq, read.tag));
  end
endtask

// Print the first beats of a node since an entry of the log
function automatic void show_starts(input string what, input logic [NodeWidth-1:0] node,
                                    input int since);
  for (int i = since; i < first_beats.size(); i++) begin
    if (first_beats[i].hdr.dst == node && first_beats[i].hdr.ptype != PKT_ACK) begin
      $display("%s: cycle %0d port %0d %s to %0h seq %0d inc %0h tag %0h sync %0d", what,
               first_beats[i].cycle, first_beats[i].port, first_beats[i].hdr.ptype.name(),
               first_beats[i].hdr.dst, first_beats[i].hdr.seq, first_beats[i].hdr.inc,
               first_beats[i].hdr.tag, first_beats[i].hdr.sync);
    end
  end
endfunction

// Index of the first beat of a response, by its sequence number, after an entry of the log
function automatic int rsp_beat(input logic [NodeWidth-1:0] node, input logic [SeqWidth-1:0] seq,
                                input logic [IncWidth-1:0] inc, input int since, input int until_cycle);
  for (int i = since; i < first_beats.size(); i++) begin
    if (first_beats[i].hdr.dst == node && first_beats[i].hdr.ptype == PKT_READ_RSP &&
        first_beats[i].hdr.seq == seq && first_beats[i].hdr.inc == inc &&
        first_beats[i].cycle <= until_cycle)
      return i;
  end
  return -1;
endfunction

// A failed response and what the case expects of its node
typedef struct {
  string what;
  fail_cause_e cause;
  logic [NodeWidth-1:0] node;
  logic [IncWidth-1:0] inc;
  logic [SeqWidth-1:0] seq;
  logic [TagWidth-1:0] tag;
  logic [SlotWidth-1:0] slot;
  int words;
  int failed_at;
  int since;
  int downs;
  int expected_downs;
  int fails;
  bit read_failed;
  pkt_hdr_t read;
} fail_case_t;

// Hold the links for 100 cycles after the failure, then check that the response was dropped with
// its slot returned once, and that nothing of its node's old incarnation starts once the links
// move. The place of the slot read at the failure is noted for the test's own check.
task automatic settle_case(input fail_case_t failure, output read_place_e place);
  int started;

  // Time the case from the cycle in which the unit took the failure, once the monitor has seen it
  repeat (2) @(posedge clk);
  if (failure.cause != FailRetries && failure_seen_at != failure.failed_at) begin
    $display("%s: failure taken at cycle %0d, planned for %0d", failure.what, failure_seen_at,
             failure.failed_at);
    if (failure_seen_at < 0) fail_check({failure.what, ": the failure was never taken"});
    else failure.failed_at = failure_seen_at;
    failed_since[stream_of(failure.node, failure.inc)] = failure.failed_at;
  end
  while (cycle < failure.failed_at + 100) @(posedge clk);
  place = read_place(failure.slot, failure.words, failure.failed_at);
  started = rsp_beat(failure.node, failure.seq, failure.inc, failure.since, failure.failed_at);
  if (started < 0) places_reached[case_name(failure.cause, place)]++;
  $display("%s: response seq %0d inc %0h tag %0h in slot %0d failed at cycle %0d, read %s (%0d of %0d words, first at %0d), slot returned %0d times with the links held",
           failure.what, failure.seq, failure.inc, failure.tag, failure.slot, failure.failed_at, place.name(),
           words_read(failure.slot, failure.failed_at), failure.words,
           slot_read_cycles[failure.slot].size() != 0 ? slot_read_cycles[failure.slot][0] : -1,
           slot_free_count[failure.slot]);
  if (started >= 0) fail_check($sformatf("%s: the response started before its failure", failure.what));
  if (slot_free_count[failure.slot] != 1) begin
    fail_check($sformatf("%s: slot %0d returned %0d times in the 100 cycles after the failure",
                         failure.what, failure.slot, slot_free_count[failure.slot]));
  end else if (slot_free_cycle[failure.slot] < failure.failed_at) begin
    fail_check($sformatf("%s: slot %0d returned before the failure", failure.what, failure.slot));
  end

  // Let the links go and count the failures
  ready_forced_low = '0;
  drain0_held = 1'b0;
  drain();
  show_starts(failure.what, failure.node, failure.since);
  if (slot_free_count[failure.slot] != 1) begin
    fail_check($sformatf("%s: slot %0d returned %0d times in all", failure.what, failure.slot,
                         slot_free_count[failure.slot]));
  end
  check_failure_counts(failure.what, failure.downs, failure.expected_downs, failure.fails, failure.read_failed, failure.read);
  drop_packets[failure.node] = 0;
endtask

// Bring a node back after a failure of the given cause, bind it to a port and send to it
task automatic restart_node(input string what, input fail_cause_e cause,
                            input logic [NodeWidth-1:0] node, input logic bound,
                            input logic port);
  if (cause != FailReset) node_command(NodeReset, node, bound);
  node_inc[int'(node)] = inc_of(node) + 1'b1;
  if (port != bound) node_command(NodeRebind, node, port);
  check_restart(what, node);
endtask

// Start a case record after the response has been released
function automatic fail_case_t new_case(input string what, input fail_cause_e cause,
                                        input logic [NodeWidth-1:0] node, input int len,
                                        input int since, input int downs, input int fails);
  fail_case_t failure;
  failure.what = what;
  failure.cause = cause;
  failure.node = node;
  failure.inc = inc_of(node);
  failure.words = (len + MemStrbWidth - 1) / MemStrbWidth;
  failure.since = since;
  failure.downs = downs;
  failure.fails = fails;
  failure.read = '0;
  failure.read_failed = 1'b0;
  failure.expected_downs = 1;
  return failure;
endfunction

// A response to 2c is fetched by port 0 while port 0's link holds the first beat of a write to 2e.
// 2c also has a read that the peer lost, waiting for its ACK. The failure comes `delay` cycles
// after the destination table takes the response, and with `hold` above 0 port 0's slot reads
// are held until `hold` cycles after the failure.
task automatic held_rsp_case(input fail_cause_e cause, input int len, input int delay,
                             input int hold);
  localparam logic [NodeWidth-1:0] Node = 8'h2c;
  fail_case_t failure;
  read_place_e place;
  pkt_hdr_t read;
  string what;
  int since;
  int downs;
  int fails;
  int dones;
  int at;

  what = $sformatf("fail_held_rsp %s %0d bytes +%0d", cause.name(), len, delay);
  if (hold > 0) what = $sformatf("%s, reads held %0d", what, hold);
  since = first_beats.size();
  send_lost_read(Node, read);
  hold_link_on_write(0, 8'h2e);

  // Release the response and fail its node at the chosen cycle
  downs = events(EVT_DEST_DOWN);
  fails = fail_reports;
  take_credit(0);
  drain0_held = (hold > 0);
  dones = rsp_done_count;
  at = -1;
  fork
    issue_rsp(Node, len, 0, 1'b0, 1'b0);
    begin
      int taken;
      taken = rsp_taken_at;
      while (rsp_taken_at == taken) @(posedge clk);
      at = rsp_taken_at + delay;
      fork
        fail_node_at(cause, Node, 1'b0, read, at);
        if (hold > 0) begin
          while (cycle < at + hold - 1) @(posedge clk);
          drain0_held = 1'b0;
        end
      join
    end
  join
  while (rsp_done_count == dones) @(posedge clk);
  if (rsp_done_at > at) fail_check({what, ": response allocated after the failure"});

  failure = new_case(what, cause, Node, len, since, downs, fails);
  failure.seq = rsp_done_seq;
  failure.tag = rsp_done_tag;
  failure.slot = rsp_req.req.slot;
  failure.failed_at = at;
  failure.expected_downs = 2;
  failure.read_failed = 1'b1;
  failure.read = read;
  settle_case(failure, place);
  restart_node(what, cause, Node, 1'b0, 1'b0);
endtask

function automatic void check_reached(input string test, input fail_cause_e cause,
                                      input read_place_e place);
  if (!places_reached.exists(case_name(cause, place))) begin
    fail_check($sformatf("%s: no case failed by %s with the response's read %s", test,
                         cause.name(), place.name()));
  end
endfunction

function automatic void show_reached(input string test);
  foreach (places_reached[name]) begin
    $display("%s: %0d cases failed by %s", test, places_reached[name], name);
  end
endfunction

task automatic test_fail_held_rsp(); /*verilator no_inline_task*/
  fail_cause_e causes[3] = '{FailReset, FailDenied, FailResync};
  int short_delays[6] = '{2, 3, 4, 5, 12, 60};
  int long_delays[3] = '{4, 8, 60};
  int holds[3] = '{2, 5, 10};

  $display("fail_held_rsp: responses fetched behind a held write on port 0, node failed");
  sync_nodes(8'h2c, 3);
  foreach (causes[c]) begin
    foreach (short_delays[d]) held_rsp_case(causes[c], 64, short_delays[d], 0);
    foreach (long_delays[d]) held_rsp_case(causes[c], 512, long_delays[d], 0);
    foreach (holds[h]) held_rsp_case(causes[c], 64, 2, holds[h]);
  end
  show_reached("fail_held_rsp");
  foreach (causes[c]) begin
    check_reached("fail_held_rsp", causes[c], ReadBefore);
    check_reached("fail_held_rsp", causes[c], ReadBegins);
    check_reached("fail_held_rsp", causes[c], ReadRuns);
    check_reached("fail_held_rsp", causes[c], ReadEnded);
  end
  check_read_idle("fail_held_rsp");
endtask

// A response to 2c waits unfetched in port 0's response register, because port 0's link holds
// the first beat of a 512-byte response to 2e whose slot read has stopped. 2c also has a read
// that the peer lost. Software rebinds 2c to port 1, whose link holds the first beat of a write
// to 2d, and port 1 fetches the response. The failure comes `delay` cycles after the rebind.
task automatic rebound_register_case(input fail_cause_e cause, input int len, input int delay);
  localparam logic [NodeWidth-1:0] Node = 8'h2c;
  fail_case_t failure;
  read_place_e place;
  pkt_hdr_t read;
  string what;
  int since;
  int downs;
  int fails;
  int dones;
  int found;
  int rebind_at;

  what = $sformatf("fail_rebound_rsp register %s %0d bytes +%0d", cause.name(), len, delay);
  since = first_beats.size();
  send_lost_read(Node, read);
  hold_link_on_write(1, 8'h2d);
  ready_forced_low[0] = 1'b1;
  issue_rsp(8'h2e, 512, 0);
  wait_first_beat(8'h2e, PKT_READ_RSP, since, 500, found);
  repeat (30) @(posedge clk);

  // Leave the response in port 0's response register
  downs = events(EVT_DEST_DOWN);
  fails = fail_reports;
  dones = rsp_done_count;
  issue_rsp(Node, len, 0, 1'b0);
  failure = new_case(what, cause, Node, len, since, downs, fails);
  failure.slot = rsp_req.req.slot;
  while (rsp_done_count == dones) @(posedge clk);
  repeat (20) @(posedge clk);
  failure.seq = rsp_done_seq;
  failure.tag = rsp_done_tag;
  if (slot_read_cycles[failure.slot].size() != 0) fail_check({what, ": response fetched before the rebind"});

  // Rebind, then fail the node
  rebind_at = cycle + 4;
  failure.failed_at = rebind_at + delay;
  fork
    node_command_at(NodeRebind, Node, 1'b1, rebind_at);
    fail_node_at(cause, Node, 1'b1, read, failure.failed_at);
  join
  failure.expected_downs = 2;
  failure.read_failed = 1'b1;
  failure.read = read;
  settle_case(failure, place);
  restart_node(what, cause, Node, 1'b1, 1'b0);
endtask

// A response to 2c is reserved in port 0's table and released after software has rebound 2c to
// port 1, whose link holds the first beat of a write to 2d. Port 1 fetches it, and software
// resets 2c `delay` cycles after the destination table takes the response.
task automatic rebound_input_case(input int len, input int delay);
  localparam logic [NodeWidth-1:0] Node = 8'h2c;
  fail_case_t failure;
  read_place_e place;
  string what;
  int since;
  int downs;
  int fails;
  int dones;
  int at;

  what = $sformatf("fail_rebound_rsp input FailReset %0d bytes +%0d", len, delay);
  since = first_beats.size();
  take_credit(0);
  node_command(NodeRebind, Node, 1'b1);
  hold_link_on_write(1, 8'h2d);

  // Release the response and reset its node at the chosen cycle
  downs = events(EVT_DEST_DOWN);
  fails = fail_reports;
  dones = rsp_done_count;
  at = -1;
  fork
    issue_rsp(Node, len, 0, 1'b0, 1'b0);
    begin
      int taken;
      taken = rsp_taken_at;
      while (rsp_taken_at == taken) @(posedge clk);
      at = rsp_taken_at + delay;
      fail_node_at(FailReset, Node, 1'b1, '0, at);
    end
  join
  while (rsp_done_count == dones) @(posedge clk);
  if (rsp_done_at > at) fail_check({what, ": response allocated after the failure"});
  failure = new_case(what, FailReset, Node, len, since, downs, fails);
  failure.seq = rsp_done_seq;
  failure.tag = rsp_done_tag;
  failure.slot = rsp_req.req.slot;
  failure.failed_at = at;
  settle_case(failure, place);
  restart_node(what, FailReset, Node, 1'b1, 1'b0);
endtask

task automatic test_fail_rebound_rsp(); /*verilator no_inline_task*/
  fail_cause_e causes[2] = '{FailReset, FailDenied};
  int short_delays[5] = '{4, 10, 11, 12, 40};
  int long_delays[2] = '{14, 40};
  int input_delays[5] = '{3, 6, 9, 12, 40};

  $display("fail_rebound_rsp: responses rebound to port 1 and fetched behind its held write, node failed");
  sync_nodes(8'h2c, 3);
  foreach (causes[c]) begin
    foreach (short_delays[d]) rebound_register_case(causes[c], 64, short_delays[d]);
    foreach (long_delays[d]) rebound_register_case(causes[c], 512, long_delays[d]);
  end
  foreach (input_delays[d]) rebound_input_case(64, input_delays[d]);
  rebound_input_case(512, 12);
  show_reached("fail_rebound_rsp");
  foreach (causes[c]) begin
    check_reached("fail_rebound_rsp", causes[c], ReadBegins);
    check_reached("fail_rebound_rsp", causes[c], ReadRuns);
    check_reached("fail_rebound_rsp", causes[c], ReadEnded);
  end
  check_read_idle("fail_rebound_rsp");
endtask

// Count the first beats of one packet since an entry of the log, and note the port of the last
function automatic int sends_of(input logic [NodeWidth-1:0] node, input pkt_type_e ptype,
                                input logic [SeqWidth-1:0] seq, input int since,
                                output int last_port);
  int count;
  count = 0;
  last_port = -1;
  for (int i = since; i < first_beats.size(); i++) begin
    if (first_beats[i].hdr.dst == node && first_beats[i].hdr.ptype == ptype &&
        first_beats[i].hdr.seq == seq) begin
      count++;
      last_port = first_beats[i].port;
    end
  end
  return count;
endfunction

// Every copy to 2c is lost: a read, then a response. With one retry on each port, the read's
// third send is its last. Once it has left, its link is held on the first beat of a write to
// another node, so that the response's replay for that round is fetched and waits. The read's
// timeout then takes 2c down.
task automatic test_fail_retry_rsp(); /*verilator no_inline_task*/
  localparam logic [NodeWidth-1:0] Node = 8'h2c;
  localparam int Sends = 3;
  fail_case_t failure;
  read_place_e place;
  pkt_hdr_t read;
  string what;
  int since;
  int found;
  int port;
  int round_at;
  int round_index;
  int waited;

  $display("fail_retry_rsp: a replayed response waits behind a held write when its node's retries run out");
  what = "fail_retry_rsp";
  sync_nodes(8'h2c, 3);
  cfg.same_port_retries <= 4'd1;
  cfg.other_port_retries <= 4'd1;
  replay_delay = 200;

  // Send the read and the response, and lose every copy
  since = first_beats.size();
  failure = new_case(what, FailRetries, Node, 256, since, events(EVT_DEST_DOWN), fail_reports);
  drop_packets[Node] = -1;
  issue(1'b1, PKT_READ_REQ, Node, 8, 1'b0);
  wait_first_beat(Node, PKT_READ_REQ, since, 500, found);
  read = (found >= 0) ? first_beats[found].hdr : '0;
  issue_rsp(Node, 256, 0, 1'b0);
  wait_first_beat(Node, PKT_READ_RSP, since, 500, found);
  failure.seq = (found >= 0) ? first_beats[found].hdr.seq : '0;
  failure.tag = (found >= 0) ? first_beats[found].hdr.tag : '0;

  // Hold the link of the read's last send once it has left
  waited = 0;
  while (sends_of(Node, PKT_READ_REQ, read.seq, since, port) < Sends && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (port < 0 || sends_of(Node, PKT_READ_REQ, read.seq, since, port) != Sends) begin
    fail_check($sformatf("%s: the read was sent %0d times, expected %0d", what,
                         sends_of(Node, PKT_READ_REQ, read.seq, since, port), Sends));
    return;
  end
  round_at = cycle;
  round_index = first_beats.size();
  $display("%s: last send of the read on port %0d at cycle %0d, %0d failovers, %0d replays asked",
           what, port, round_at, events(EVT_FAILOVER), replays_asked);
  hold_link_on_write(port, port == 0 ? 8'h2e : 8'h2d);

  // Wait for the destination to go down
  waited = 0;
  while (events(EVT_DEST_DOWN) == failure.downs && waited < 8 * timeout_longest()) begin
    @(posedge clk);
    waited++;
  end
  if (events(EVT_DEST_DOWN) == failure.downs) begin
    fail_check({what, ": the node did not go down"});
    ready_forced_low = '0;
    return;
  end
  failure.failed_at = cycle;
  failed_since[stream_of(Node, failure.inc)] = failure.failed_at;
  failure.slot = replay_done_slot;
  if (replay_done_at < round_at) fail_check({what, ": no replay answered in the last round"});
  $display("%s: node down at cycle %0d, replay answered at cycle %0d in slot %0d", what,
           failure.failed_at, replay_done_at, failure.slot);
  show_starts(what, Node, since);
  failure.since = round_index;
  failure.expected_downs = 2;
  failure.read_failed = 1'b1;
  failure.read = read;
  settle_case(failure, place);
  if (place == ReadBefore) fail_check({what, ": the replayed response was not fetched at the failure"});
  cfg.same_port_retries <= 4'd2;
  cfg.other_port_retries <= 4'd2;
  replay_delay = 40;
  restart_node(what, FailRetries, Node, 1'(port), 1'(port));
  check_read_idle(what);
endtask
