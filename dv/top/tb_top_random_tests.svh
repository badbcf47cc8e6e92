// Random and liveness tests

// Ring of the random test, large enough that it never fills
localparam int unsigned RandomRingSize = 4096;

// Knobs of the random test, set from plusargs
class qtm_random_knobs;
  int unsigned ops = 20000;
  int unsigned peer_writes = 1200;
  int unsigned fault_percent = 1;
  bit diverge = 1;
  bit lag_out = 1;
  int unsigned lags_within = 6;
  int unsigned read_weight = 10;

  // Inbound reads and INTERRUPTs per inbound write, rendezvous rounds per thousand ops, one join
  int unsigned inbound_read_percent = 0;
  int unsigned interrupt_percent = 0;
  int unsigned rendezvous_per_thousand = 0;
  bit joins = 0;

  // A ring small enough to fill, the corner cases at random times, and a halt by a two-slice miscompare.
  // With halt_last the lag comes first, the divergence follows in DMR with its probation bit, the joins
  // follow in simplex, and the run ends with a DMR miscompare without a probation bit.
  int unsigned ring_size = 0;
  bit corners = 0;
  bit dmr_halt = 0;
  bit halt_last = 0;

  function void from_plusargs();
    int value;
    if ($value$plusargs("random_ops=%d", value)) ops = value;
    if ($value$plusargs("random_writes=%d", value)) peer_writes = value;
    if ($value$plusargs("fault_percent=%d", value)) fault_percent = value;
    if ($value$plusargs("lags_within=%d", value)) lags_within = value;
    if ($value$plusargs("read_weight=%d", value)) read_weight = value;
    if ($value$plusargs("inbound_reads=%d", value)) inbound_read_percent = value;
    if ($value$plusargs("interrupts=%d", value)) interrupt_percent = value;
    if ($value$plusargs("rendezvous=%d", value)) rendezvous_per_thousand = value;
    if ($test$plusargs("no_diverge")) diverge = 0;
    if ($test$plusargs("no_lag_out")) lag_out = 0;
    if ($test$plusargs("joins")) joins = 1;
    if ($value$plusargs("ring_size=%d", value)) ring_size = value;
    if ($test$plusargs("corners")) corners = 1;
    if ($test$plusargs("dmr_halt")) dmr_halt = 1;
    if ($test$plusargs("halt_last")) halt_last = 1;
  endfunction
endclass

// Draw one program op with $urandom; randomize() is too slow for long programs in Verilator
function automatic qtm_pio_op draw_op(int index);
  qtm_pio_op op = new();
  int unsigned weights[7] = '{cfg.weight_write, cfg.weight_irq, cfg.weight_read, cfg.weight_local / 2,
                              cfg.weight_local - cfg.weight_local / 2, cfg.weight_bad, cfg.weight_bad};
  op_kind_e kinds[7] = '{OP_WRITE, OP_IRQ, OP_READ, OP_LOC_WRITE, OP_LOC_READ, OP_BAD_WRITE, OP_BAD_READ};
  int unsigned loc_weights[6] = '{3, 6, 1, 1, 1, 1};
  bad_kind_e bad_writes[5] = '{BAD_REGION, BAD_STROBE_GAP, BAD_STROBE_ALIGN, BAD_RESERVED_BITS, BAD_BURST};
  bad_kind_e bad_reads[5] = '{BAD_REGION, BAD_READ_ALIGN, BAD_IRQ_READ, BAD_RESERVED_BITS, BAD_BURST};
  int unsigned total = 0;
  int unsigned roll;

  // Pick the kind and the local register by weight
  foreach (weights[i]) total += weights[i];
  roll = $urandom_range(total - 1);
  op.kind = OP_WRITE;
  foreach (weights[i]) begin
    if (roll < weights[i]) begin
      op.kind = kinds[i];
      break;
    end
    roll -= weights[i];
  end
  roll = $urandom_range(12);
  op.loc_reg = 0;
  foreach (loc_weights[i]) begin
    if (roll < loc_weights[i]) begin
      op.loc_reg = i;
      break;
    end
    roll -= loc_weights[i];
  end

  // Fill the remaining fields
  op.peer = $urandom_range(NumPorts - 1);
  op.size_log = 2'($urandom_range(3));
  op.window = WindowWidth'($urandom());
  op.offset = OffsetWidth'($urandom_range('h1fff));
  op.data = {$urandom(), $urandom()};
  op.id = PioIdWidth'($urandom());
  op.bus_aligned = 1'($urandom());
  op.bad = op.kind == OP_BAD_WRITE ? bad_writes[$urandom_range(4)] : bad_reads[$urandom_range(4)];
  op.index = index;
  op.build(cfg);
  return op;
endfunction

// Build the program without randomize() and deal it to the slices
task automatic draw_program(int unsigned count);
  env.plan.delete();
  for (int i = 0; i < count; i++) begin
    qtm_pio_op op = draw_op(i);
    env.plan.push_back(op);
    env.cov.sample_op(op);
  end
endtask

// First program write at or after index that a miscompare can be seen on
function automatic int data_write_from(int index);
  while (index < env.plan.size() && env.plan[index].kind != OP_WRITE) index++;
  return index;
endfunction

// INTERRUPTs the peers queued in their send order, and the rendezvous rounds with their words per slice
qtm_packet random_irqs[NumPorts][$];
bit [63:0] random_rounds[$][NumSlices][4];
int round_at[$];

// Ring filling and corner cases, the slice that leaves first and joins again, the slice that never
// leaves, the two commits in the program, and what the run did
bit random_ring_fill;
bit random_corners;
int random_join_slice = -1;
int random_survivor = -1;
int random_rejoined = -1;
int random_commit_fail = -1;
int random_commit_ok = -1;
bit random_halted;
bit random_feed_paused;
int random_halt_op = -1;
int random_halt_slice = -1;
int random_rounds_due = -1;

// Keep the peers supplied with inbound writes until each has sent its share. Each write may bring a
// READ_REQ and an INTERRUPT along; the dice are not thrown at zero percent, so a run without them
// draws the same stimulus as before.
task automatic feed_peer_writes(int unsigned per_peer, ref bit done, input int unsigned read_percent = 0,
                                input int unsigned interrupt_percent = 0);
  int unsigned queued[NumPorts] = '{0, 0};
  done = 0;
  while ((queued[0] < per_peer || queued[1] < per_peer) && !random_halted) begin
    while (random_feed_paused) @(posedge clk_i);
    foreach (env.fabric.peers[p]) begin
      if (queued[p] < per_peer && env.fabric.peers[p].pending.size() < 3) begin
        env.queue_peer_writes(p, 1, 1);
        queued[p]++;
        if (read_percent != 0 && $urandom_range(99) < read_percent) begin
          int unsigned offset;
          int unsigned len;
          draw_read(offset, len, 1'($urandom_range(1)));
          queue_read(p, offset, len);
        end
        if (interrupt_percent != 0 && $urandom_range(99) < interrupt_percent) begin
          env.fabric.peers[p].queue_other(PKT_INTERRUPT, cfg.in_window[p], 0, $urandom_range(8, 1));
          random_irqs[p].push_back(env.fabric.peers[p].pending[$]);
        end
      end
    end
    repeat (4) @(posedge clk_i);
  end
  done = 1;
endtask


// Replace program ops by rendezvous rounds of four full-word writes; other rendezvous accesses become
// scratch accesses so that every completed round is one of ours
function automatic void plan_rounds(int unsigned per_thousand);
  int rounds = env.plan.size() * per_thousand / 1000;
  random_rounds.delete();
  foreach (env.plan[i]) begin
    if (env.plan[i].kind inside {OP_LOC_WRITE, OP_LOC_READ} && env.plan[i].loc_reg == LOC_RENDEZVOUS) begin
      env.plan[i].loc_reg = LOC_SCRATCH;
      env.plan[i].build(cfg);
    end
  end
  for (int r = 0; r < rounds; r++) begin
    int at = (r + 1) * env.plan.size() / (rounds + 1) + $urandom_range(20);
    bit [63:0] words[NumSlices][4];
    if (at + 4 > env.plan.size()) break;
    for (int w = 0; w < 4; w++) begin
      qtm_pio_op op = env.plan[at+w];
      op.kind = OP_LOC_WRITE;
      op.loc_reg = LOC_RENDEZVOUS;
      op.size_log = 3;
      op.bus_aligned = 0;
      op.offset = 0;
      op.build(cfg);
      op.axaddr = {2'(PIO_REGION_LOCAL), 34'd0, 12'(qtm_reg_pkg::LocRegRendezvous + 8 * w)};
      foreach (words[s]) words[s][w] = {$urandom(), $urandom()};
      op.data = words[0][w];
      op.wdata[0] = op.data;
    end
    random_rounds.push_back(words);
    round_at.push_back(at);
  end
endfunction

// Let the program drive the ring as software does: a consumer read whose offset bit 3 is set reads
// RING_PRODUCER instead, and each consumer write writes the value of the last producer read ahead of it.
// One write in four writes a value 0x4000 or more beyond, which the hub must ignore.
function automatic void plan_ring_software();
  int source = -1;
  foreach (env.plan[i]) begin
    qtm_pio_op op = env.plan[i];
    if (op.kind == OP_LOC_READ && op.loc_reg == LOC_RING && op.offset[3]) begin
      op.loc_reg = LOC_RING_PRODUCER;
      op.build(cfg);
    end else if (op.kind == OP_LOC_WRITE && op.loc_reg == LOC_RING) begin
      op.size_log = 3;
      op.build(cfg);
      op.ring_software = 1;
      op.ring_ahead = op.data[63:62] == 0;
      op.ring_source = source;
    end
    if (op.kind == OP_LOC_READ && op.loc_reg == LOC_RING_PRODUCER) source = i;
  end
endfunction

// Give each slice its own words in the dealt copies; the voter compares these on address and strobes only
function automatic void deal_rounds();
  foreach (round_at[r]) begin
    for (int s = 1; s < NumSlices; s++) begin
      for (int w = 0; w < 4; w++) begin
        qtm_pio_op mine = env.slices[s].ops[round_at[r]+w].clone();
        mine.data = random_rounds[r][s][w];
        mine.wdata[0] = mine.data;
        env.slices[s].ops[round_at[r]+w] = mine;
        env.ref_model.slice_ops[s][round_at[r]+w] = mine;
      end
    end
  end
endfunction

// Ring entries of one slice in the order they were written to it, with the cycle of each write and its B
function automatic void ring_log(int slice, int unsigned size, output logic [127:0] entries[$],
                                 output longint written[$], output longint completed[$]);
  foreach (env.mems[slice].log[w]) begin
    qtm_mem_write write = env.mems[slice].log[w];
    logic [127:0] entry;
    if (write.addr.size() == 0 || write.addr[0] < RingBase || write.addr[0] >= RingBase + 16 * size) continue;
    if (write.addr.size() != 16 || write.addr[0][3:0] != RingBase[3:0]) begin
      fail($sformatf("slice %0d ring write %0d at %010h of %0d bytes is no whole entry", slice, write.order,
                     write.addr[0], write.addr.size()));
      continue;
    end
    foreach (write.data[b]) entry[8*b+:8] = write.data[b];
    entries.push_back(entry);
    written.push_back(write.cycle);
    completed.push_back(write.b_cycle);
    if (write.addr[0] != entry_addr(int'(entry[8*14+:16]), size))
      fail($sformatf("slice %0d ring entry %0d written at %010h", slice, entry[8*14+:16], write.addr[0]));
  end
endfunction

// Consumer writes that took effect, with the first cycle in which a slice presented each
function automatic void consumer_moves(output longint first[$], output int value[$]);
  longint seen[int];
  foreach (env.ref_model.outcomes[i]) if (env.ref_model.outcomes[i].consumer_moved) seen[env.ref_model.outcomes[i].index] = -1;
  foreach (env.slices[s])
    foreach (env.slices[s].results[r]) begin
      qtm_slice_result result = env.slices[s].results[r];
      if (result.op.extra || !seen.exists(result.op.index) || result.aw_cycle < 0) continue;
      if (seen[result.op.index] < 0 || result.aw_cycle < seen[result.op.index]) seen[result.op.index] = result.aw_cycle;
    end
  foreach (env.ref_model.outcomes[i]) begin
    if (!env.ref_model.outcomes[i].consumer_moved || seen[env.ref_model.outcomes[i].index] < 0) continue;
    first.push_back(seen[env.ref_model.outcomes[i].index]);
    value.push_back(int'(env.ref_model.outcomes[i].consumer));
  end
endfunction

// Every slice that stayed live was written the same ring entries, and one that left a prefix of them. The
// producer indices count up from zero, no entry is placed over one beyond the consumer index, and each
// peer's INTERRUPTs appear once, in its send order, with their payload. A ring that fills drops some of
// them, and its first overflow entry takes the last place while the consumer index is still zero.
function automatic void check_random_ring(int unsigned size, int unsigned rounds_done);
  logic [127:0] entries[NumSlices][$];
  longint written[NumSlices][$];
  longint completed[NumSlices][$];
  string problems[$];
  int leader = -1;
  int next_irq[NumPorts] = '{0, 0};
  int kinds[5] = '{0, 0, 0, 0, 0};
  int last_round = 0;
  int first_overflow = -1;
  longint move_first[$];
  int move_value[$];
  env.ref_model.resolve_ring(problems);
  consumer_moves(move_first, move_value);
  for (int s = 0; s < NumSlices; s++) begin
    if (!cfg.live_mask[s] || s == random_rejoined) continue;
    ring_log(s, size, entries[s], written[s], completed[s]);
    if (env.ref_model.final_live[s] && leader < 0) leader = s;
  end
  if (leader < 0) return;
  if (!random_ring_fill && entries[leader].size() >= size - 1) fail($sformatf("ring of %0d entries filled up", size));
  for (int s = 0; s < NumSlices; s++) begin
    int n;
    if (!cfg.live_mask[s] || s == leader || s == random_rejoined) continue;
    n = entries[s].size() < entries[leader].size() ? entries[s].size() : entries[leader].size();
    if (env.ref_model.final_live[s] && entries[s].size() != entries[leader].size())
      fail($sformatf("slice %0d was written %0d ring entries, slice %0d %0d", s, entries[s].size(), leader,
                     entries[leader].size()));
    if (!env.ref_model.final_live[s] && entries[s].size() > entries[leader].size())
      fail($sformatf("slice %0d left with %0d ring entries, more than the %0d of slice %0d", s, entries[s].size(),
                     entries[leader].size(), leader));
    for (int i = 0; i < n; i++) begin
      if (entries[s][i] !== entries[leader][i]) begin
        fail($sformatf("ring entry %0d is %032h on slice %0d and %032h on slice %0d", i, entries[s][i], s,
                       entries[leader][i], leader));
        break;
      end
    end
  end

  // Walk the leader's entries
  for (int i = 0; i < entries[leader].size(); i++) begin
    logic [127:0] entry = entries[leader][i];
    int kind = int'(entry[8*8+:8]);
    int room = kind == 3 ? size - 1 : size - 2;
    int bound = 0;
    // The consumer index can be no higher than the latest moving write presented before this entry
    foreach (move_first[m]) if (move_first[m] < written[leader][i] && move_value[m] > bound) bound = move_value[m];
    if (entry[8*14+:16] != 16'(i) || entry[8*13+:8] != 0)
      fail($sformatf("ring entry %0d carries index %0d and byte 13 %02h", i, entry[8*14+:16], entry[8*13+:8]));
    if (i - bound > room)
      fail($sformatf("ring entry %0d of kind %0d written at cycle %0d with the consumer index at most %0d", i, kind,
                     written[leader][i], bound));
    if (kind < 1 || kind > 4) begin
      fail($sformatf("ring entry %0d has kind %0d", i, kind));
      continue;
    end
    kinds[kind]++;
    if (kind != 1 && entry[8*12+:8] != cfg.hub_node) fail($sformatf("ring entry %0d node %02h", i, entry[8*12+:8]));
    case (kind)
      1: begin
        int peer = -1;
        bit found = 0;
        foreach (cfg.peer_node[p]) if (entry[8*12+:8] == cfg.peer_node[p]) peer = p;
        // Entries dropped by a full ring are skipped
        while (peer >= 0 && next_irq[peer] < random_irqs[peer].size() && !found) begin
          qtm_packet pkt = random_irqs[peer][next_irq[peer]++];
          bit [63:0] want = '0;
          foreach (pkt.payload[b]) want[8*b+:8] = pkt.payload[b];
          found = entry[63:0] == want && entry[8*9+:8] == 8'(pkt.len) && entry[8*10+:16] == 16'(cfg.in_window[peer]);
          if (!found && !random_ring_fill) begin
            fail($sformatf("ring entry %0d is %032h for INTERRUPT seq %0d from %02h, payload %016h length %0d", i,
                           entry, pkt.seq, pkt.src, want, pkt.len));
            found = 1;
          end
        end
        if (!found) fail($sformatf("ring entry %0d is an INTERRUPT from %02h that no peer sent", i, entry[8*12+:8]));
      end
      2:
      if (entry[8*10+:16] != 16'd15 && !(random_corners && entry[8*10+:16] == 16'd9))
        fail($sformatf("ring entry %0d is hub event %0d", i, entry[8*10+:16]));
      3: begin
        if (!random_ring_fill || entry[63:0] != 0) fail($sformatf("ring entry %0d is an overflow entry %032h", i, entry));
        if (first_overflow < 0) first_overflow = i;
      end
      4: begin
        if (entry[63:32] != 0 || entry[31:0] <= 32'(last_round))
          fail($sformatf("ring entry %0d is a rendezvous-done entry for round %0d after round %0d", i, entry[31:0],
                         last_round));
        last_round = int'(entry[31:0]);
      end
      default: ;
    endcase
  end

  // Consumer writes wait for the first overflow entry, which therefore fills the last place
  if (random_ring_fill && first_overflow != int'(size) - 1)
    fail($sformatf("the first overflow entry of a ring of %0d is entry %0d", size, first_overflow));
  foreach (random_irqs[p])
    if (!random_ring_fill && next_irq[p] != random_irqs[p].size())
      fail($sformatf("%0d of %0d INTERRUPTs from peer %0d reached the ring", next_irq[p], random_irqs[p].size(), p));
  if (!random_ring_fill && last_round != int'(rounds_done))
    fail($sformatf("the last rendezvous-done entry is for round %0d, %0d rounds completed", last_round, rounds_done));
  check_producer_reads(size);
  $display("%s: %0d ring entries on slice %0d: %0d INTERRUPTs, %0d hub events, %0d overflow, %0d rendezvous done",
           test_name, entries[leader].size(), leader, kinds[1], kinds[2], kinds[3], kinds[4]);
endfunction

// A RING_PRODUCER value reaches a slice only once that slice has the B of every entry below it. The
// joined slice is left out after its commit, because the entries placed while it was out reached it
// only in the memory that the test copied.
function automatic void check_producer_reads(int unsigned size);
  int checked = 0;
  int moved = 0;
  for (int s = 0; s < NumSlices; s++) begin
    logic [127:0] entries[$];
    longint written[$];
    longint completed[$];
    if (!cfg.live_mask[s]) continue;
    ring_log(s, size, entries, written, completed);
    foreach (env.slices[s].results[r]) begin
      qtm_slice_result result = env.slices[s].results[r];
      int value;
      int done = 0;
      if (result.op.kind != OP_LOC_READ || result.op.loc_reg != LOC_RING_PRODUCER || result.rresp != RSP_OKAY ||
          (s == random_rejoined && result.op.index > random_commit_ok))
        continue;
      value = int'(result.rdata[15:0]);
      foreach (entries[i])
        if (completed[i] >= 0 && completed[i] <= result.rsp_cycle && int'(entries[i][8*14+:16]) + 1 > done)
          done = int'(entries[i][8*14+:16]) + 1;
      if (done < value)
        fail($sformatf("slice %0d read RING_PRODUCER %0d at op %0d in cycle %0d with %0d entries completed", s,
                       value, result.op.index, result.rsp_cycle, done));
      checked++;
    end
  end
  foreach (env.ref_model.outcomes[i]) if (env.ref_model.outcomes[i].consumer_moved) moved++;
  $display("%s: %0d RING_PRODUCER reads checked against the slices' entries, %0d consumer writes took effect",
           test_name, checked, moved);
endfunction

// irq_o of every slice while the run goes on: high only while the slice holds an entry, with its B, beyond
// the consumer index. The index is known to be in effect once a later read has returned to some slice.
// The first overflow entry also lets the consumer writes of a ring that fills take effect.
task automatic watch_random_irq(int unsigned size);
  int log_at[NumSlices] = '{0, 0, 0};
  int result_at[NumSlices] = '{0, 0, 0};
  int completed[NumSlices] = '{0, 0, 0};
  int wrong_for[NumSlices] = '{0, 0, 0};
  int executed = -1;
  int write_at = 0;
  int writes[$];
  bit [15:0] consumer = '0;
  foreach (env.plan[i]) if (env.plan[i].ring_software) writes.push_back(i);
  while (!halt_o) begin
    @(posedge clk_i);
    foreach (env.slices[s]) begin
      while (log_at[s] < env.mems[s].log.size() && env.mems[s].log[log_at[s]].b_cycle >= 0) begin
        qtm_mem_write write = env.mems[s].log[log_at[s]++];
        if (write.addr.size() != 16 || write.addr[0] < RingBase || write.addr[0] >= RingBase + 16 * size) continue;
        completed[s] = int'({write.data[15], write.data[14]}) + 1;
        if (write.data[8] == 8'd3) cfg.ring_consume_held = 0;
      end
      while (result_at[s] < env.slices[s].results.size() && env.slices[s].results[result_at[s]].done) begin
        qtm_slice_result result = env.slices[s].results[result_at[s]++];
        if (!result.op.is_write() && result.rresp == RSP_OKAY && !result.op.extra && result.op.index > executed)
          executed = result.op.index;
      end
    end

    // Apply the consumer writes known to have executed, by the reference model's rule
    while (write_at < writes.size() && writes[write_at] < executed) begin
      qtm_pio_op op = env.plan[writes[write_at++]];
      bit [15:0] reached;
      bit [15:0] value;
      if (!cfg.ring_consumer_set.exists(op.index)) continue;
      value = cfg.ring_consumer_set[op.index];
      reached = op.ring_source >= 0 && cfg.ring_producer_seen.exists(op.ring_source) ?
          cfg.ring_producer_seen[op.ring_source] : '0;
      if (16'(value - consumer) <= 16'(reached - consumer)) consumer = value;
    end

    foreach (completed[s]) begin
      bit beyond = 16'(completed[s] - consumer) != 0 && 16'(completed[s] - consumer) < 16'h8000;
      wrong_for[s] = irq_o[s] && !beyond ? wrong_for[s] + 1 : 0;
      if (wrong_for[s] == 3)
        fail($sformatf("irq_o[%0d] high with %0d entries completed and the consumer index at %0d or more", s,
                       completed[s], consumer));
    end
  end
endtask

// Once traffic has settled, irq_o is high exactly for the live slices with entries beyond the consumer index.
// A joined slice counts only the entries the hub wrote to it, not those the test copied while it was out.
function automatic void check_random_irq(int unsigned size, bit [NumSlices-1:0] live, bit [15:0] consumer,
                                         string when);
  for (int s = 0; s < NumSlices; s++) begin
    logic [127:0] entries[$];
    longint written[$];
    longint completed[$];
    int done = 0;
    bit want;
    ring_log(s, size, entries, written, completed);
    foreach (entries[i]) if (completed[i] >= 0) done = int'(entries[i][8*14+:16]) + 1;
    want = live[s] && 16'(done - consumer) != 0 && 16'(done - consumer) < 16'h8000;
    if (irq_o[s] != want)
      fail($sformatf("%s: irq_o[%0d] %0d with %0d entries completed, consumer index %0d and live mask %03b", when, s,
                     irq_o[s], done, consumer, live));
    else $display("[%0d] %s: %s: irq_o[%0d] %0d, %0d entries completed, consumer index %0d", cycle, test_name, when,
                  s, irq_o[s], done, consumer);
  end
endfunction

// Every reflection a slice got: round numbers count up from 1 without a gap while the slice is live, the
// live mask holds the slice, and each live slice's proposal is the words it wrote for that round
function automatic int check_random_blocks();
  int rounds_done = 0;
  for (int s = 0; s < NumSlices; s++) begin
    byte unsigned blocks[$][128];
    bit filled[$][128];
    int expected_round = 1;
    if (!cfg.live_mask[s] || s == random_rejoined) continue;
    foreach (env.mems[s].log[w]) begin
      qtm_mem_write write = env.mems[s].log[w];
      if (write.addr.size() == 0 || write.addr[0] < BlockBase || write.addr[0] >= BlockBase + 128) continue;
      if (write.addr[0] == BlockBase || blocks.size() == 0) begin
        byte unsigned block[128];
        bit none[128];
        foreach (none[b]) none[b] = 0;
        blocks.push_back(block);
        filled.push_back(none);
      end
      foreach (write.addr[b]) begin
        int at = int'(write.addr[b] - BlockBase);
        if (at >= 0 && at < 128) begin
          blocks[$][at] = write.data[b];
          filled[$][at] = 1;
        end
      end
    end
    foreach (blocks[k]) begin
      int round = 0;
      bit [NumSlices-1:0] live = 3'(blocks[k][100]);
      for (int b = 0; b < 4; b++) round |= int'(blocks[k][96+b]) << (8 * b);
      for (int b = 0; b < 128; b++)
        if (!filled[k][b]) fail($sformatf("slice %0d reflection %0d: byte %0d not written", s, k, b));
      if (round != expected_round)
        fail($sformatf("slice %0d reflection %0d carries round %0d, expected %0d", s, k, round, expected_round));
      expected_round = round + 1;
      if (!live[s] || (live & ~cfg.live_mask) != 0 || blocks[k][100][7:NumSlices] != 0)
        fail($sformatf("slice %0d reflection of round %0d has live mask byte %02h", s, round, blocks[k][100]));
      if (round < 1 || round > random_rounds.size()) begin
        fail($sformatf("slice %0d got a reflection of round %0d, only %0d rounds planned", s, round,
                       random_rounds.size()));
        continue;
      end
      for (int j = 0; j < NumSlices; j++) begin
        for (int w = 0; w < 4; w++) begin
          bit [63:0] got;
          bit [63:0] want = live[j] ? random_rounds[round-1][j][w] : '0;
          for (int b = 0; b < 8; b++) got[8*b+:8] = blocks[k][32*j+8*w+b];
          if (got != want)
            fail($sformatf("slice %0d reflection of round %0d: slice %0d word %0d is %016h, expected %016h", s,
                           round, j, w, got, want));
        end
      end
      for (int b = 101; b < 128; b++)
        if (blocks[k][b] != 0) fail($sformatf("slice %0d reflection of round %0d: byte %0d not zero", s, round, b));
    end
    if (env.ref_model.final_live[s] && expected_round - 1 > rounds_done) rounds_done = expected_round - 1;
    $display("%s: slice %0d got %0d reflections", test_name, s, blocks.size());
  end
  return rounds_done;
endfunction

// Joins, corner cases and ring filling --------------------------------------------


// First op at or after index that, with the op ahead of it, is no vote-out op and no rendezvous write
function automatic int free_op(int index, int avoid_a, int avoid_b);
  forever begin
    bit busy = 0;
    for (int at = index - 1; at <= index; at++) begin
      if (at == avoid_a || at == avoid_b) busy = 1;
      foreach (round_at[r]) if (at >= round_at[r] && at < round_at[r] + 4) busy = 1;
    end
    if (!busy) return index;
    index++;
  end
endfunction

// Two commits go between the vote-outs, each behind a scratch read. The test starts each join while the
// live slices wait before a commit and that read has returned, so the reference model can place the join
// between two ops, and the program's own join and HUB_ID accesses stay.
function automatic void plan_joins(int first_out, int second_out);
  int commits[2];
  random_commit_fail = free_op(first_out + (second_out - first_out) * 2 / 5, first_out, second_out);
  random_commit_ok = free_op(first_out + (second_out - first_out) * 4 / 5, first_out, second_out);
  commits = '{random_commit_fail, random_commit_ok};
  foreach (commits[c]) begin
    qtm_pio_op fence = env.plan[commits[c]-1];
    qtm_pio_op op = env.plan[commits[c]];
    fence.kind = OP_LOC_READ;
    fence.loc_reg = LOC_SCRATCH;
    fence.build(cfg);
    op.kind = OP_LOC_WRITE;
    op.loc_reg = LOC_JOIN;
    op.size_log = 3;
    op.bus_aligned = 0;
    op.offset = 0;
    op.build(cfg);
    op.axaddr = {2'(PIO_REGION_LOCAL), 34'd0, 12'(qtm_reg_pkg::LocRegJoin)};
    op.data = '0;
    op.wdata[0] = '0;
  end
  env.ref_model.plan_join(random_join_slice, random_commit_fail, 1, 0);
  env.ref_model.plan_join(random_join_slice, random_commit_fail, 0, 0);
  env.ref_model.plan_join(random_join_slice, random_commit_ok, 0, 1);
endfunction

// Wait until the live slices are held before op index and the read ahead of it has returned to each of
// them, so every earlier op has executed; then compare the live mask with the reference model's
task automatic random_hold_at(int index, string what);
  bit [ApbDataWidth-1:0] status;
  qtm_expect_op outcome = env.ref_model.outcome_of(index);
  bit [NumSlices-1:0] live = outcome == null ? '0 : outcome.live;
  foreach (env.slices[s]) begin
    bit done = 0;
    if (!live[s]) continue;
    while (!done && !halt_o) begin
      @(posedge clk_i);
      for (int i = env.slices[s].results.size() - 1; i >= 0; i--) begin
        if (env.slices[s].results[i].op.index < index - 1) break;
        if (env.slices[s].results[i].op.index == index - 1 && !env.slices[s].results[i].op.extra) begin
          done = env.slices[s].results[i].done;
          break;
        end
      end
    end
  end
  env.regs.read_status(status);
  if (status[qtm_reg_pkg::StatusLiveLsb+:NumSlices] != live)
    fail($sformatf("%s: live mask %03b before op %0d, the reference model has %03b", what,
                   status[qtm_reg_pkg::StatusLiveLsb+:NumSlices], index, live));
  else $display("[%0d] %s: %s: slices held before op %0d, live mask %03b as predicted", cycle, test_name, what,
                index, live);
endtask

task automatic random_soft_reset(int slice);
  bit [ApbDataWidth-1:0] value;
  int polls = 0;
  env.regs.slice_ctl(slice, 1, 0, 0);
  do begin
    repeat (20) @(posedge clk_i);
    env.apb.read(qtm_reg_pkg::RegSliceCtl, value);
    polls++;
  end while (value[slice*qtm_reg_pkg::SliceCtlStride+qtm_reg_pkg::SliceCtlSoftResetLsb] && polls < 2000);
  if (value[slice*qtm_reg_pkg::SliceCtlStride+qtm_reg_pkg::SliceCtlSoftResetLsb])
    fail($sformatf("soft reset of slice %0d did not complete", slice));
endtask

// Poll JOINING until the slice's bit and its started bit match, or the limit
task automatic random_wait_joining(int slice, bit joining, bit started, longint unsigned limit, string what);
  bit [ApbDataWidth-1:0] value;
  longint start = cycle;
  do begin
    repeat (50) @(posedge clk_i);
    read_joining(value);
  end while ((value[qtm_reg_pkg::JoiningMaskLsb+slice] != joining ||
              (joining && value[qtm_reg_pkg::JoiningStartedLsb+slice] != started)) && cycle - start < limit);
  if (value[qtm_reg_pkg::JoiningMaskLsb+slice] != joining ||
      (joining && value[qtm_reg_pkg::JoiningStartedLsb+slice] != started))
    fail($sformatf("%s: JOINING %03h after %0d cycles", what, value, limit));
  else $display("[%0d] %s: %s, JOINING %03h", cycle, test_name, what, value);
endtask

// The joining mask must be the one the reference model has ahead of the commit
task automatic random_expect_joining(int index);
  bit [ApbDataWidth-1:0] value;
  bit [NumSlices-1:0] want = env.ref_model.outcome_of(index).joining;
  read_joining(value);
  if (value[qtm_reg_pkg::JoiningMaskLsb+:NumSlices] != want)
    fail($sformatf("JOINING mask %03b ahead of op %0d, the reference model has %03b",
                   value[qtm_reg_pkg::JoiningMaskLsb+:NumSlices], index, want));
endtask

// Receive channel and state of the long write that a mid-burst parity error waits for
int burst_port = -1;
bit burst_open;
bit random_parity_mid_burst;

// Wait for the first beat of a WRITE of 256 bytes or more from node, and follow it to its last beat
task automatic watch_long_write(bit [NodeWidth-1:0] node);
  bit within_packet[NumPorts] = '{0, 0};
  burst_port = -1;
  while (burst_port < 0) begin
    @(posedge clk_i);
    foreach (env.fabric.sources[p]) begin
      virtual qtm_tb_stream_if vif = env.fabric.sources[p].vif;
      if (!(vif.tvalid && vif.tready)) continue;
      if (burst_port < 0 && !within_packet[p] && !vif.tlast && vif.tdata[15:8] == node &&
          vif.tdata[18:16] == PKT_WRITE && vif.tdata[63:54] >= 10'd256)
        burst_port = p;
      within_packet[p] = !vif.tlast;
    end
  end
  burst_open = 1;
  fork
    begin
      virtual qtm_tb_stream_if vif = env.fabric.sources[burst_port].vif;
      do @(posedge clk_i); while (!(vif.tvalid && vif.tready && vif.tlast));
      burst_open = 0;
    end
  join_none
endtask

// Store a peer's window with bad parity while its packets arrive, and repair it once it is reported.
// With mid_burst the entry is staged first and committed while a long write of that peer is on a
// receive channel, which must still be open when the commit has been taken.
task automatic random_parity_error(int peer, bit mid_burst = 0);
  bit [ApbDataWidth-1:0] value;
  int unsigned count_before;
  int unsigned count;
  longint start;
  read_event(EVT_ACC_PARITY, count_before);
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdInjectParityLsb);
  if (mid_burst) begin
    byte unsigned data[$];
    bit [ApbDataWidth-1:0] flags = 0;
    flags[qtm_reg_pkg::AccFlagsValidLsb] = 1;
    flags[qtm_reg_pkg::AccFlagsReadLsb] = 1;
    flags[qtm_reg_pkg::AccFlagsWriteLsb] = 1;
    flags[qtm_reg_pkg::AccFlagsSrcNodeLsb+:8] = cfg.peer_node[peer];
    flags[qtm_reg_pkg::AccFlagsSrcMaskLsb+:8] = 8'hff;
    env.apb.write(qtm_reg_pkg::RegAccIndex, cfg.in_window[peer]);
    env.apb.write(qtm_reg_pkg::RegAccFlags, flags);
    env.apb.write(qtm_reg_pkg::RegAccBaseLo, cfg.in_base[peer][31:0]);
    env.apb.write(qtm_reg_pkg::RegAccBaseHi, 32'(cfg.in_base[peer][MemAddrWidth-1:32]));
    env.apb.write(qtm_reg_pkg::RegAccSize, cfg.in_size);
    for (int b = 0; b < MaxPayloadBytes; b++) data.push_back(8'($urandom()));
    env.fabric.peers[peer].queue_write(cfg.in_window[peer], $urandom_range(cfg.in_span - MaxPayloadBytes), data);
    watch_long_write(cfg.peer_node[peer]);
    env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdCommitLsb);
    do env.apb.read(qtm_reg_pkg::RegAccCmd, value); while (value[qtm_reg_pkg::AccCmdBusyLsb]);
    $display("[%0d] %s: window %0d of peer %0d committed with bad parity while a long write is %s on port %0d",
             cycle, test_name, cfg.in_window[peer], peer, burst_open ? "still" : "no longer", burst_port);
    if (!burst_open) fail("the long write had ended before the bad entry was committed");
    random_parity_mid_burst = burst_open;
  end else begin
    env.regs.window(cfg.in_window[peer], cfg.peer_node[peer], cfg.in_base[peer], cfg.in_size, 1, 1);
    $display("[%0d] %s: window %0d of peer %0d stored with bad parity", cycle, test_name, cfg.in_window[peer],
             peer);
  end
  env.queue_peer_writes(peer, 3, 1);
  start = cycle;
  do begin
    repeat (100) @(posedge clk_i);
    read_event(EVT_ACC_PARITY, count);
  end while (count == count_before && cycle - start < 40000);
  if (count == count_before) fail("no access-table parity error reported");
  env.apb.write(qtm_reg_pkg::RegAccIndex, cfg.in_window[peer]);
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdReadLsb);
  do env.apb.read(qtm_reg_pkg::RegAccCmd, value); while (value[qtm_reg_pkg::AccCmdBusyLsb]);
  if (!value[qtm_reg_pkg::AccCmdParityErrLsb]) fail("read-back of the bad entry shows no parity error");
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdCommitLsb);
  do env.apb.read(qtm_reg_pkg::RegAccCmd, value); while (value[qtm_reg_pkg::AccCmdBusyLsb]);
  $display("[%0d] %s: window %0d repaired", cycle, test_name, cfg.in_window[peer]);
endtask

// Ops the survivor has presented
function automatic int random_progress();
  return env.slices[random_survivor].results.size();
endfunction

// A peer holds every copy of the hub's that arrives on its bound port past the same-port retries,
// so the retry on the other port is delivered and the late copies arrive as duplicates
task automatic random_late_failover(int at_op);
  int peer = $urandom_range(NumPorts - 1);
  while (random_progress() < at_op && !halt_o) @(posedge clk_i);
  env.fabric.peers[peer].hold_port = env.fabric.peers[peer].home_port;
  env.fabric.peers[peer].hold_until = cycle + cfg.ack_timeout * (cfg.same_port_retries + 2);
  $display("[%0d] %s: peer %0d holds the copies on port %0d until cycle %0d", cycle, test_name, peer,
           env.fabric.peers[peer].home_port, env.fabric.peers[peer].hold_until);
endtask

// The APB side of the run, in one thread: an access-table parity error, then, once the first slice has
// left, a join that stalls on a replicated write, a join whose marker never comes and one that succeeds
task automatic random_membership(qtm_random_knobs knobs, int first_out);
  int slice = random_join_slice;
  int resume;
  bit [ApbDataWidth-1:0] status;
  qtm_pio_op ops[$];
  int unsigned pauses[$];
  exp_rsp_e expect_list[$];
  qtm_pio_op marker;
  if (knobs.joins) foreach (env.slices[s]) if (s != slice) env.slices[s].hold_before = random_commit_fail;
  if (knobs.corners) begin
    int at = $urandom_range(first_out * 9 / 10, first_out / 5);
    while (random_progress() < at && !halt_o) @(posedge clk_i);
    if (!halt_o) random_parity_error($urandom_range(NumPorts - 1), knobs.halt_last);
  end
  if (!knobs.joins) return;

  // The first slice leaves; its link controller stops and its port is reset
  do begin
    repeat (200) @(posedge clk_i);
    env.regs.read_status(status);
  end while (status[qtm_reg_pkg::StatusLiveLsb+slice] && !halt_o);
  env.slices[slice].abandon = 1;
  while (!env.slices[slice].finished) @(posedge clk_i);
  resume = env.slices[slice].results.size();
  random_soft_reset(slice);
  $display("[%0d] %s: slice %0d left after %0d ops and is reset", cycle, test_name, slice, resume);

  // Join that stalls on a replicated write: the write timeout drops it
  random_hold_at(random_commit_fail, "first join");
  env.mems[slice].hold_b = 1;
  env.apb.write(qtm_reg_pkg::RegJoining, 1 << slice);
  random_wait_joining(slice, 1, 1, 40000, "first join started");
  for (int p = 0; p < NumPorts; p++) env.queue_peer_writes(p, 2, 1);
  random_wait_joining(slice, 0, 0, 4 * cfg.mem_write_timeout + 40000, "joining slice dropped after its stall");
  env.mems[slice].hold_b = 0;
  random_soft_reset(slice);

  // Join whose marker never comes: the live slices commit, and the join fails after the skew limit. No
  // later op runs until then.
  random_hold_at(random_commit_fail, "second join");
  env.apb.write(qtm_reg_pkg::RegJoining, 1 << slice);
  random_wait_joining(slice, 1, 1, 40000, "second join started");
  random_expect_joining(random_commit_fail);
  foreach (env.slices[s]) if (s != slice) env.slices[s].hold_before = random_commit_fail + 1;
  random_wait_joining(slice, 0, 0, 4 * cfg.skew_limit + 40000, "join without a marker failed");
  foreach (env.slices[s]) if (s != slice) env.slices[s].hold_before = random_commit_ok;
  random_soft_reset(slice);

  // Join that succeeds: copy memory once it has started, then marker and commit together
  random_hold_at(random_commit_ok, "third join");
  env.apb.write(qtm_reg_pkg::RegJoining, 1 << slice);
  random_wait_joining(slice, 1, 1, 40000, "third join started");
  random_expect_joining(random_commit_ok);
  foreach (env.slices[s])
    if (s != slice) while (env.slices[s].results.size() < random_commit_ok) @(posedge clk_i);
  env.mems[slice].mem = env.mems[random_survivor].mem;
  marker = local_op(1, 12'(qtm_reg_pkg::LocRegJoin), 0, random_commit_ok);
  marker.extra = 1;
  for (int i = 0; i < resume; i++) begin
    ops.push_back(env.slices[slice].ops[i]);
    pauses.push_back(env.slices[slice].pause[i]);
    expect_list.push_back(env.ref_model.slice_expect[slice][i]);
  end
  ops.push_back(marker);
  pauses.push_back(0);
  expect_list.push_back(EXP_OKAY);
  for (int i = random_commit_ok + 1; i < env.ref_model.slice_ops[slice].size(); i++) begin
    ops.push_back(env.ref_model.slice_ops[slice][i]);
    pauses.push_back(env.slices[slice].pause[i]);
    expect_list.push_back(env.ref_model.slice_expect[random_survivor][i]);
  end
  env.slices[slice].ops = ops;
  env.slices[slice].pause = pauses;
  env.slices[slice].resume_at = resume;
  env.slices[slice].abandon = 0;
  env.ref_model.slice_ops[slice] = ops;
  env.ref_model.slice_expect[slice] = expect_list;

  // With halt_last every slice stops ahead of the final miscompare until the checks there are done
  if (knobs.halt_last) env.slices[slice].hold_before = resume + random_halt_op - random_commit_ok;
  fork
    env.slices[slice].run_program();
  join_none
  foreach (env.slices[s]) if (s != slice) env.slices[s].hold_before = knobs.halt_last ? random_halt_op : -1;
  do begin
    repeat (100) @(posedge clk_i);
    env.regs.read_status(status);
  end while (!status[qtm_reg_pkg::StatusLiveLsb+slice] && !halt_o);
  random_rejoined = slice;
  $display("[%0d] %s: slice %0d joined again, STATUS %08h", cycle, test_name, slice, status);
  if (knobs.halt_last) random_quiesce(knobs, slice);
endtask

// Hold every slice ahead of the final miscompare and the peers' writes, let the traffic settle, and
// check the joined slice, the reflections and the ring while the hub is still running
task automatic random_quiesce(qtm_random_knobs knobs, int slice);
  int rounds_done;
  while ((random_progress() < random_halt_op || env.slices[slice].results.size() < env.slices[slice].hold_before) &&
         !halt_o)
    @(posedge clk_i);
  random_feed_paused = 1;
  if (knobs.inbound_read_percent != 0) wait_reads(600000);
  env.wait_quiet(800, 600000);
  $display("[%0d] %s: slices held before op %0d and traffic settled, checking the joined slice and the ring", cycle,
           test_name, random_halt_op);
  check_same_memory(random_survivor, slice, "joined slice before the final miscompare");
  if (knobs.rendezvous_per_thousand != 0) begin
    rounds_done = check_random_blocks();
    if (rounds_done != random_rounds_due)
      fail($sformatf("%0d of %0d rendezvous rounds before op %0d completed", rounds_done, random_rounds_due,
                     random_halt_op));
  end
  if (knobs.interrupt_percent != 0) begin
    check_random_ring(random_ring_fill ? knobs.ring_size : RandomRingSize, rounds_done);
    check_random_irq(random_ring_fill ? knobs.ring_size : RandomRingSize, env.ref_model.outcome_of(random_halt_op).live,
                     env.ref_model.consumer_before(random_halt_op), "slices held");
    if (random_ring_fill) expect_event(EVT_RING_OVERFLOW, 1);
  end
  foreach (env.slices[s]) env.slices[s].hold_before = -1;
  random_feed_paused = 0;
  $display("[%0d] %s: slices released, slice %0d miscompares at op %0d with no probation bit", cycle, test_name,
           random_halt_slice, random_halt_op);
endtask

// Every feature at once on one long program, checked by the scoreboard's three invariants
task automatic test_random(); /*verilator no_inline_task*/
  qtm_random_knobs knobs = new();
  int unsigned skews[NumSlices];
  int diverge_op = -1;
  int lag_op = -1;
  int lag_slice = -1;
  int order;
  int seed;
  bit feeding_done;
  longint started;
  int unsigned retries;
  int unsigned dups;
  int unsigned crcs;
  int executed = 0;
  int reads = 0;
  int packets_out = 0;
  int rounds_done = 0;
  bit uses_ring;

  knobs.from_plusargs();
  if (knobs.joins && (knobs.dmr_halt || !knobs.diverge || !knobs.lag_out))
    $fatal(1, "%s: joins need both vote-outs and no halt", test_name);
  if (knobs.halt_last && !knobs.joins) $fatal(1, "%s: halt_last needs joins", test_name);
  uses_ring = knobs.interrupt_percent != 0 || knobs.rendezvous_per_thousand != 0;
  random_ring_fill = knobs.ring_size != 0;
  random_corners = knobs.corners;
  if (random_ring_fill && knobs.interrupt_percent == 0) $fatal(1, "%s: a ring that fills needs INTERRUPTs", test_name);

  // Limits and fault rates for a long run
  cfg.watchdog_cycles = 40 * longint'(knobs.ops) + 2000000;
  cfg.skew_limit = 3000;
  cfg.ack_timeout = 1200;
  cfg.peer_ack_timeout = 2000;
  cfg.pio_read_timeout = 60000;
  cfg.allow_simplex = 1;
  cfg.tx_stall_percent = 10;
  cfg.rx_gap_percent = 10;
  cfg.fault_drop_percent = knobs.fault_percent;
  cfg.fault_corrupt_percent = knobs.fault_percent;
  cfg.fault_dup_percent = knobs.fault_percent;
  cfg.fault_delay_percent = knobs.fault_percent;
  cfg.fault_rx_drop_percent = knobs.fault_percent;
  cfg.fault_ack_drop_percent = knobs.fault_percent;
  cfg.other_port_percent = 20;
  cfg.weight_write = 50;
  cfg.weight_irq = 10;
  cfg.weight_read = knobs.read_weight;
  cfg.weight_local = 10;
  cfg.weight_bad = 4;
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_percent = cfg.tx_stall_percent;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = cfg.rx_gap_percent;

  // Program, then the membership story: one slice diverges, another lags past the limit.
  // The seed picks the slices and the order; the second vote-out relies on the probation bit in DMR.
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  draw_program(knobs.ops);
  if (knobs.rendezvous_per_thousand != 0) plan_rounds(knobs.rendezvous_per_thousand);
  order = seed % 2;
  if (knobs.halt_last) begin
    // The lag, then the divergence in DMR, then the joins, then the final miscompare, each at a random op
    cfg.diverge_slice = seed % NumSlices;
    lag_slice = (cfg.diverge_slice + 1 + (seed / 2) % 2) % NumSlices;
    lag_op = $urandom_range(knobs.ops / 4, knobs.ops / 8);
    diverge_op = data_write_from($urandom_range(knobs.ops * 2 / 5, lag_op + knobs.ops / 10));
    cfg.diverge_op = diverge_op;
    random_halt_op = data_write_from($urandom_range(knobs.ops * 9 / 10, knobs.ops * 17 / 20));
    if (random_halt_op >= knobs.ops) $fatal(1, "%s: no write left for the final miscompare", test_name);
  end else if (knobs.diverge) begin
    cfg.diverge_slice = seed % NumSlices;
    diverge_op = data_write_from(knobs.ops * (order == 0 ? 1 : 2) / 3);
    if (diverge_op >= knobs.ops) diverge_op = -1;
    cfg.diverge_op = diverge_op;
    if (diverge_op < 0) cfg.diverge_slice = -1;
  end
  if (knobs.lag_out && !knobs.halt_last) begin
    lag_slice = (cfg.diverge_slice < 0 ? 0 : cfg.diverge_slice) + 1 + (seed / 2) % 2;
    lag_slice = lag_slice % NumSlices;
    lag_op = knobs.ops * (order == 0 ? 2 : 1) / 3 + $urandom_range(50);
    if (lag_op >= knobs.ops) lag_op = -1;
  end

  // The slice that leaves second must be on probation
  cfg.probation = '0;
  if (diverge_op >= 0 && lag_op >= 0) begin
    if (diverge_op < lag_op) cfg.probation[lag_slice] = 1;
    else cfg.probation[cfg.diverge_slice] = 1;
  end
  // Without the probation bit the second vote-out halts the hub
  if (knobs.dmr_halt) cfg.probation = '0;

  // The first slice to leave joins again between the vote-outs
  for (int s = 0; s < NumSlices; s++) if (s != cfg.diverge_slice && s != lag_slice) random_survivor = s;
  if (knobs.joins) begin
    int first_out = diverge_op < lag_op ? diverge_op : lag_op;
    int second_out = diverge_op < lag_op ? lag_op : diverge_op;
    random_join_slice = diverge_op < lag_op ? cfg.diverge_slice : lag_slice;
    // With halt_last the commits follow both vote-outs and the joined slice votes again
    if (knobs.halt_last) begin
      plan_joins(diverge_op, random_halt_op);
      random_halt_slice = (seed / 4) % 2 == 0 ? random_survivor : random_join_slice;
    end else begin
      plan_joins(first_out, second_out);
    end
    cfg.mem_write_timeout = 4000;
    $display("%s: slice %0d joins again, commits at ops %0d and %0d", test_name, random_join_slice,
             random_commit_fail, random_commit_ok);
  end
  plan_ring_software();
  cfg.ring_consume_held = random_ring_fill;
  begin
    int counts[6] = '{0, 0, 0, 0, 0, 0};
    foreach (env.plan[i]) begin
      qtm_pio_op op = env.plan[i];
      if (op.kind == OP_LOC_READ && op.loc_reg == LOC_HUB_ID) counts[0]++;
      if (op.kind == OP_LOC_WRITE && op.loc_reg == LOC_HUB_ID) counts[5]++;
      if (op.kind inside {OP_LOC_READ, OP_LOC_WRITE} && op.loc_reg == LOC_JOIN) counts[1]++;
      if (op.kind == OP_LOC_READ && op.loc_reg == LOC_RING_PRODUCER) counts[2]++;
      if (op.kind == OP_LOC_READ && op.loc_reg == LOC_RING) counts[3]++;
      if (op.ring_software) counts[4]++;
    end
    $display("%s: program holds %0d HUB_ID reads and %0d writes, %0d JOIN accesses, %0d RING_PRODUCER reads, %0d RING_CONSUMER reads and %0d writes",
             test_name, counts[0], counts[5], counts[1], counts[2], counts[3], counts[4]);
  end
  if (knobs.corners) env.sb.reads.check_port = 0;
  env.draw_skews(skews);
  if (lag_op >= 0) env.ref_model.absent_from[lag_slice] = lag_op;
  env.deal(skews);
  deal_rounds();
  if (lag_op >= 0) env.slices[lag_slice].pause[lag_op] = cfg.skew_limit + 3000;

  // The final miscompare: one of the two slices live then writes other data, and neither is on probation
  if (knobs.halt_last) begin
    qtm_pio_op other = env.slices[random_halt_slice].ops[random_halt_op].clone();
    other.data = ~other.data;
    other.wdata[0] = other.data;
    env.slices[random_halt_slice].ops[random_halt_op] = other;
    env.ref_model.slice_ops[random_halt_slice][random_halt_op] = other;
    env.ref_model.predict();
    if (!env.ref_model.halt || env.ref_model.halt_op != random_halt_op)
      $fatal(1, "%s: the reference model halts at op %0d, planned %0d", test_name, env.ref_model.halt_op,
             random_halt_op);
    random_rounds_due = 0;
    foreach (round_at[r]) if (round_at[r] + 4 <= random_halt_op) random_rounds_due++;
  end

  // The model must commit the joins at the planned ops, the first without its marker
  if (knobs.joins && (env.ref_model.join_commits.size() != 2 || env.ref_model.join_commits[0] != random_commit_fail ||
                      env.ref_model.join_commits[1] != random_commit_ok || env.ref_model.join_failures.size() != 1))
    $fatal(1, "%s: the reference model commits joins at ops %p and fails %p", test_name, env.ref_model.join_commits,
           env.ref_model.join_failures);

  // Lags within the skew limit on any slice, away from the vote-outs
  for (int i = 0; i < knobs.lags_within; i++) begin
    int at = $urandom_range(knobs.ops - 1, 1);
    int slice = $urandom_range(NumSlices - 1);
    if ((lag_op >= 0 && at >= lag_op - 40 && at <= lag_op + 40) ||
        (diverge_op >= 0 && at >= diverge_op - 40 && at <= diverge_op + 40))
      continue;
    env.slices[slice].pause[at] = cfg.skew_limit * 7 / 10;
  end
  $display("%s: %0d ops, %0d inbound writes per peer, faults %0d%% each, probation %03b", test_name, knobs.ops,
           knobs.peer_writes, knobs.fault_percent, cfg.probation);
  $display("%s: slice %0d diverges at op %0d, slice %0d lags past the skew limit at op %0d, expect live %03b",
           test_name, cfg.diverge_slice, diverge_op, lag_slice, lag_op, env.ref_model.final_live);
  if (knobs.halt_last)
    $display("%s: slice %0d rejoins with commits at ops %0d and %0d, slice %0d miscompares at op %0d in DMR", test_name,
             random_join_slice, random_commit_fail, random_commit_ok, random_halt_slice, random_halt_op);
  if (uses_ring || knobs.inbound_read_percent != 0)
    $display("%s: %0d%% inbound reads, %0d%% INTERRUPTs per inbound write, %0d rendezvous rounds at ops %p",
             test_name, knobs.inbound_read_percent, knobs.interrupt_percent, random_rounds.size(), round_at);

  // Run the slices and the peers together
  if (uses_ring) ring_bring_up(random_ring_fill ? knobs.ring_size : RandomRingSize);
  else bring_up();
  started = cycle;
  // A response needs as many agreeing slices as the live mask allows; after the second vote-out that is one
  if (knobs.inbound_read_percent != 0)
    fork
      forever begin
        @(posedge clk_i);
        env.sb.reads.min_agree = $countones(dut.member.live) >= 2 ? 2 : 1;
      end
    join_none
  // A halted hub acknowledges nothing, so the peers stop sending
  if (env.ref_model.halt)
    fork
      begin
        while (!halt_o) @(posedge clk_i);
        random_halted = 1;
        env.sb.reads.allow_failed = 1;
        drop_peer_traffic();
        $display("[%0d] %s: the hub halted, the peers stop", cycle, test_name);
      end
    join_none
  if (uses_ring)
    fork
      watch_random_irq(random_ring_fill ? knobs.ring_size : RandomRingSize);
    join_none
  fork
    env.run_slices();
    feed_peer_writes(knobs.peer_writes, feeding_done, knobs.inbound_read_percent, knobs.interrupt_percent);
    if (knobs.joins || knobs.corners) random_membership(knobs, diverge_op < lag_op ? diverge_op : lag_op);
    if (knobs.corners)
      random_late_failover($urandom_range(knobs.halt_last ? random_halt_op - 100 : knobs.ops * 3 / 4, knobs.ops / 4));
  join
  if (random_halted) begin
    drop_peer_traffic();
    if (knobs.halt_last) random_halt_checks(knobs);
    random_summary(knobs, started);
    expect_event(EVT_HALT, 1);
    finish_test(0);
  end
  $display("[%0d] %s: slices and peers done after %0d cycles", cycle, test_name, cycle - started);
  if (knobs.inbound_read_percent != 0 && !env.ref_model.halt) wait_reads(600000);
  env.wait_quiet(800, 600000);

  // Counts for the log
  foreach (env.ref_model.outcomes[i]) begin
    if (env.ref_model.outcomes[i].exec) executed++;
    if (env.ref_model.outcomes[i].op != null && env.ref_model.outcomes[i].op.kind == OP_READ) reads++;
  end
  foreach (env.ref_model.packets[p]) packets_out += env.ref_model.packets[p].size();
  read_event(EVT_RETRY, retries);
  read_event(EVT_DUPLICATE, dups);
  read_event(EVT_CRC, crcs);
  $display("[%0d] %s: %0d ops, %0d executed, %0d remote reads, %0d packets out, %0d inbound writes, %0d cycles",
           cycle, test_name, knobs.ops, executed, reads, packets_out,
           env.sb.inbound[0].size() + env.sb.inbound[1].size(), cycle - started);
  $display("[%0d] %s: %0d retries, %0d duplicates, %0d CRC errors at the hub, %0d corrupted by the peers", cycle,
           test_name, retries, dups, crcs, env.fabric.peers[0].corrupted + env.fabric.peers[1].corrupted);

  // Vote-outs as planned
  if (!env.ref_model.halt) begin
    int leaving = (diverge_op >= 0) + (lag_op >= 0) + (knobs.joins ? 2 : 0);
    expect_event(EVT_VOTE_OUT, leaving, leaving);
    if (knobs.joins) expect_event(EVT_MEM_TIMEOUT, 1);
    if (diverge_op >= 0) expect_event(EVT_MISCOMPARE, 1);
    if (lag_op >= 0) expect_event(EVT_SKEW_TIMEOUT, 1);
  end
  // A peer may give up only on a packet whose every send the test spoiled
  foreach (env.fabric.peers[p]) env.fabric.peers[p].check_give_ups();
  expect_event(EVT_DEST_DOWN, 0, 0);
  if (knobs.corners) begin
    expect_event(EVT_ACC_PARITY, 1);
    expect_event(EVT_FAILOVER, 1);
    expect_event(EVT_STALE_ACK, 1);
  end

  // Reflections and ring entries on every slice
  if (knobs.rendezvous_per_thousand != 0) begin
    rounds_done = check_random_blocks();
    if (!env.ref_model.halt && rounds_done != random_rounds.size())
      fail($sformatf("%0d of %0d rendezvous rounds completed", rounds_done, random_rounds.size()));
  end
  if (uses_ring) begin
    qtm_expect_op last = env.ref_model.outcomes[$];
    check_random_ring(random_ring_fill ? knobs.ring_size : RandomRingSize, rounds_done);
    check_random_irq(random_ring_fill ? knobs.ring_size : RandomRingSize, env.ref_model.final_live, last.consumer,
                     "end of run");
    if (random_ring_fill) expect_event(EVT_RING_OVERFLOW, 1);
    else expect_event(EVT_RING_OVERFLOW, 0, 0);
  end

  // The joined slice holds the survivor's memory; it missed writes while it was out, so the
  // inbound order checks leave it out
  if (random_rejoined >= 0) begin
    check_same_memory(random_survivor, random_rejoined, "joined slice");
    env.ref_model.final_live[random_rejoined] = 1;
    cfg.live_mask[random_rejoined] = 0;
  end else if (knobs.joins) begin
    fail("the third join did not complete");
  end
  random_summary(knobs, started);
  finish_test();
endtask

// Events that a halt_last run must have counted by its halt; the checks at the hold came before
task automatic random_halt_checks(qtm_random_knobs knobs);
  bit [ApbDataWidth-1:0] cause;
  if (random_rejoined < 0) fail("the third join did not complete before the halt");
  if (env.ref_model.halt_op != random_halt_op) fail($sformatf("halt predicted at op %0d", env.ref_model.halt_op));
  expect_event(EVT_VOTE_OUT, 4, 4);
  expect_event(EVT_SKEW_TIMEOUT, 1);
  expect_event(EVT_MISCOMPARE, 2);
  expect_event(EVT_MEM_TIMEOUT, 1);
  if (knobs.corners) begin
    expect_event(EVT_ACC_PARITY, 1);
    expect_event(EVT_FAILOVER, 1);
    expect_event(EVT_STALE_ACK, 1);
  end
  env.apb.read(qtm_reg_pkg::RegHaltCause, cause);
  if (!cause[qtm_reg_pkg::HaltCauseHaltedLsb] || !cause[qtm_reg_pkg::HaltCauseMemberLsb])
    fail($sformatf("HALT_CAUSE %08h, expected halted by membership", cause));
  foreach (env.fabric.peers[p]) env.fabric.peers[p].check_give_ups();

  // The joined slice missed writes while it was out, so the inbound order checks leave it out
  env.ref_model.final_live[random_rejoined] = 1;
  cfg.live_mask[random_rejoined] = 0;
endtask

// What the run did, read from the event counters and the membership story
task automatic random_summary(qtm_random_knobs knobs, longint started);
  int unsigned counts[6];
  string story = "";
  evt_code_e codes[6] = '{EVT_SKEW_TIMEOUT, EVT_MISCOMPARE, EVT_MEM_TIMEOUT, EVT_ACC_PARITY, EVT_FAILOVER,
                          EVT_RING_OVERFLOW};
  foreach (codes[i]) read_event(codes[i], counts[i]);
  if (random_rejoined >= 0) story = {story, " stalled, failed and successful joins;"};
  if (random_parity_mid_burst) story = {story, " parity error committed mid-burst;"};
  if (knobs.halt_last && halt_o) story = {story, " DMR miscompares with and without a probation bit;"};
  $display("[%0d] %s: seed summary: %0d cycles, skew vote-outs %0d, miscompares %0d, write timeouts %0d", cycle,
           test_name, cycle - started, counts[0], counts[1], counts[2]);
  $display("[%0d] %s: seed summary: parity errors %0d, failovers %0d, ring overflows %0d, halted %0d;%s", cycle,
           test_name, counts[3], counts[4], counts[5], halt_o, story);
endtask

// Liveness -----------------------------------------------------------------

// Monitor state: last beat of every packet by destination, incarnation and sequence; resends checked and
// too early; the cycle after which old-incarnation packets are refused, and how many were seen
longint last_beat_of[bit [31:0]];
int resends_checked;
int resends_early;
int held_past_timeout;
longint old_watch_from = -1;
int old_started;
int old_in_progress[NumPorts] = '{-1, -1};

// Destination command: reset, or rebind to a port; waits until the table takes it
task automatic dest_command(bit [NodeWidth-1:0] node, int port, bit reset);
  bit [ApbDataWidth-1:0] value = 0;
  value[qtm_reg_pkg::DestCmdNodeLsb+:8] = node;
  value[qtm_reg_pkg::DestCmdPortLsb] = 1'(port);
  value[qtm_reg_pkg::DestCmdResetLsb] = reset;
  env.apb.write(qtm_reg_pkg::RegDestCmd, value);
  do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
endtask

task automatic read_port_down(output bit [NumPorts-1:0] down);
  bit [ApbDataWidth-1:0] value;
  env.apb.read(16'(qtm_reg_pkg::RegPortCmd), value);
  down = value[qtm_reg_pkg::PortCmdDownLsb+:NumPorts];
endtask

// A program of writes only, each to the peer that peer_of picks (-1 alternates)
task automatic write_program(int unsigned count, int peer, int unsigned skews[NumSlices]);
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  env.build_program(count);
  foreach (env.plan[i]) begin
    env.plan[i].kind = OP_WRITE;
    env.plan[i].peer = peer < 0 ? i % NumPorts : peer;
    env.plan[i].build(cfg);
  end
  env.deal(skews);
endtask

// Header fields of a first beat
function automatic bit [31:0] beat_key(bit [FabDataWidth-1:0] beat);
  return {beat[7:0], beat[31:24], beat[47:32]};
endfunction

// Watch one transmit port: a resend must start no earlier than the ACK timeout after the last beat of
// the copy before it
task automatic watch_retry_gaps(int port, int unsigned timeout);
  virtual qtm_tb_stream_if vif = env.fabric.sinks[port].vif;
  bit presenting = 0;
  bit [31:0] key;
  bit is_ack;
  longint first_valid;
  forever begin
    @(posedge clk_i);
    if (!rst_n || !vif.tvalid) continue;
    if (!presenting) begin
      presenting = 1;
      first_valid = cycle;
      key = beat_key(vif.tdata);
      is_ack = vif.tdata[18:16] == PKT_ACK;
      if (!is_ack && last_beat_of.exists(key)) begin
        longint gap = cycle - last_beat_of[key];
        resends_checked++;
        if (gap < timeout) begin
          resends_early++;
          fail($sformatf("port %0d resent dst %02h inc %0d seq %0d %0d cycles after the last beat of its copy",
                         port, key[31:24], key[23:16], key[15:0], gap));
        end
      end
    end
    if (vif.tready && vif.tlast) begin
      if (!is_ack) last_beat_of[key] = cycle;
      if (!is_ack && cycle - first_valid > timeout) held_past_timeout++;
      presenting = 0;
    end
  end
endtask

// Watch one transmit port for packets to node of incarnation inc that start after the given cycle, and
// keep the sequence number of such a packet while it is on the link
task automatic watch_old_incarnation(int port, bit [NodeWidth-1:0] node, bit [IncWidth-1:0] inc);
  virtual qtm_tb_stream_if vif = env.fabric.sinks[port].vif;
  bit presenting = 0;
  forever begin
    @(posedge clk_i);
    if (!rst_n || !vif.tvalid) continue;
    if (!presenting) begin
      presenting = 1;
      if (vif.tdata[7:0] == node && vif.tdata[31:24] == inc && vif.tdata[18:16] != PKT_ACK) begin
        old_in_progress[port] = int'(vif.tdata[47:32]);
        if (old_watch_from >= 0 && cycle > old_watch_from) begin
          old_started++;
          fail($sformatf("port %0d started seq %0d to %02h of incarnation %0d at cycle %0d, after %0d", port,
                         vif.tdata[47:32], node, inc, cycle, old_watch_from));
        end
      end
    end
    if (vif.tready && vif.tlast) begin
      presenting = 0;
      old_in_progress[port] = -1;
    end
  end
endtask

// Both links stall with writes and a PIO remote read outstanding (+lose_sync: the peers drop
// everything once the first packet to peer 0 has started, so the sync packet to peer 1 is never
// acknowledged, and the READ_REQ to peer 0 must still leave)
task automatic test_both_links_stall(); /*verilator no_inline_task*/
  bit lose_sync = $test$plusargs("lose_sync");
  int read_op = 15;
  int first_lost_op = 12;
  int read_packet = -1;
  int first_lost = -1;
  int unsigned failed_count;
  int unsigned undelivered;
  longint last_ar = -1;
  longint deadline;
  longint started;
  cfg.ack_timeout = 600;
  cfg.link_stall_limit = 2000;
  cfg.pio_read_timeout = 20000;
  cfg.peer_ack_timeout = 3000;
  write_program(24, -1, '{0, 4, 8});
  env.plan[read_op].kind = OP_READ;
  env.plan[read_op].peer = 0;
  env.plan[read_op].size_log = 3;
  env.plan[read_op].build(cfg);
  env.deal('{0, 4, 8});
  for (int s = 0; s < NumSlices; s++) env.ref_model.slice_expect[s][read_op] = EXP_SLVERR;
  foreach (env.slices[s]) env.slices[s].pause[first_lost_op] = 400;
  for (int n = 0; n < env.ref_model.packet_op[0].size(); n++)
    if (env.ref_model.packet_op[0][n] == read_op) read_packet = n;
  bring_up();
  fork
    env.run_slices();
    begin
      // Lose everything from the op before the read on, then stall both links once the READ_REQ is out
      if (lose_sync) while (env.sb.seen_pkts[0].num() == 0) @(posedge clk_i);
      else while (env.slices[0].results.size() <= first_lost_op) @(posedge clk_i);
      foreach (env.fabric.peers[p]) env.fabric.peers[p].blackhole = 1;
      $display("[%0d] %s: the peers drop every packet from now on", cycle, test_name);

      // The READ_REQ must leave before the read is answered
      while (!env.sb.seen_pkts[0].exists(read_packet)) begin
        if (env.slices[0].results.size() > read_op && env.slices[0].results[read_op].rsp_cycle >= 0) begin
          fail($sformatf("the read of op %0d was answered at cycle %0d before its READ_REQ left", read_op,
                         env.slices[0].results[read_op].rsp_cycle));
          finish_test(0);
        end
        @(posedge clk_i);
      end
      foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_burst = 40000;
      started = cycle;
      $display("[%0d] %s: both links held for 40000 cycles with the READ_REQ and %0d writes unacknowledged", cycle,
               test_name, env.ref_model.packets[0].size() + env.ref_model.packets[1].size() - env.sb.delivered[0] -
               env.sb.delivered[1]);
    end
  join

  // The read fails within the PIO read timeout of its hand-off, which follows the last AR
  foreach (env.slices[s]) begin
    qtm_slice_result result = env.slices[s].results[read_op];
    if (result.aw_cycle > last_ar) last_ar = result.aw_cycle;
  end
  deadline = last_ar + cfg.pio_read_timeout + 64;
  foreach (env.slices[s]) begin
    qtm_slice_result result = env.slices[s].results[read_op];
    $display("%s: slice %0d read R %0d at cycle %0d, %0d cycles after the last AR (timeout %0d)", test_name, s,
             result.rresp, result.rsp_cycle, result.rsp_cycle - last_ar, cfg.pio_read_timeout);
    if (result.rsp_cycle > deadline) fail($sformatf("slice %0d got its read response after cycle %0d", s, deadline));
  end

  // Every voted packet is delivered once or failed
  do begin
    repeat (500) @(posedge clk_i);
    read_event(EVT_DEST_DOWN, failed_count);
    undelivered = 0;
    foreach (env.ref_model.packets[p]) undelivered += env.ref_model.packets[p].size() - env.sb.delivered[p];
  end while (failed_count < undelivered && cycle < started + 250000);
  $display("[%0d] %s: %0d voted packets undelivered, %0d failed by the hub", cycle, test_name, undelivered,
           failed_count);
  if (failed_count != undelivered)
    fail($sformatf("%0d packets neither delivered nor failed", int'(undelivered) - int'(failed_count)));
  foreach (env.fabric.peers[p]) env.fabric.peers[p].blackhole = 0;
  while (!env.fabric.peers[0].idle() || !env.fabric.peers[1].idle()) @(posedge clk_i);
  expect_event(EVT_PIO_READ_FAIL, 1, 1);
  expect_event(EVT_LINK_STALL, 2, 2);
  finish_test(0);
endtask

// A timed-out packet rebinds its destination while its port stalls: packets start and arrive in order
task automatic test_rebind_stall_order(); /*verilator no_inline_task*/
  cfg.ack_timeout = 500;
  cfg.same_port_retries = 1;
  cfg.other_port_retries = 3;
  write_program(80, 0, '{0, 3, 6});
  foreach (env.slices[s]) foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 40;
  bring_up();
  fork
    env.run_slices();
    begin
      // Lose every copy for 700 cycles, then stall port 0 with packets still arriving for it
      while (env.sb.delivered[0] < 10) @(posedge clk_i);
      env.fabric.peers[0].blackhole = 1;
      repeat (700) @(posedge clk_i);
      env.fabric.sinks[0].stall_burst = 3000;
      repeat (20) @(posedge clk_i);
      env.fabric.peers[0].blackhole = 0;
      $display("[%0d] %s: port 0 held for 3000 cycles with timed-out packets to %02h", cycle, test_name,
               cfg.peer_node[0]);
    end
  join
  env.wait_quiet();
  expect_event(EVT_FAILOVER, 1);
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// A packet waiting for the other port is failed, not sent, when its destination is reset (+down: goes down).
// A failed packet whose first beat is already on a link completes there and may arrive once.
task automatic test_handoff_dest_reset(); /*verilator no_inline_task*/
  bit down_variant = $test$plusargs("down");
  int resume_op = 10;
  int lost_from;
  longint retry_start;
  int unsigned stalls;
  int unsigned stale;
  int late;
  write_program(16, 0, '{0, 3, 6});
  cfg.ack_timeout = 800;
  cfg.link_stall_limit = 1500;
  foreach (env.slices[s]) env.slices[s].pause[resume_op] = 20000;
  bring_up();
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      watch_old_incarnation(port, cfg.peer_node[0], cfg.inc_base);
    join_none
  end
  fork
    env.run_slices();
    begin
      // Lose the last four packets before the pause, then stall port 0 for good
      while (env.sb.delivered[0] < 6) @(posedge clk_i);
      env.fabric.peers[0].blackhole = 1;
      lost_from = env.sb.delivered[0];
      while (env.sb.seen_pkts[0].num() < resume_op) @(posedge clk_i);
      env.fabric.sinks[0].stall_burst = 1000000;

      // Their retries start on the stalled port; hold port 1 short of its own limit
      while (!env.fabric.sinks[0].vif.tvalid) @(posedge clk_i);
      retry_start = cycle;
      repeat (1000) @(posedge clk_i);
      env.fabric.sinks[1].stall_burst = 1400;
      do read_event(EVT_LINK_STALL, stalls); while (stalls == 0 && cycle < retry_start + 6000);
      if (stalls == 0) fail("port 0 was not marked down by its link stall");

      // Port 0 is down and port 1 still held: the handoff holds the next retry. Packets may start until
      // the command or the RESYNC has been taken, so the watch begins once it has.
      for (int n = lost_from; n < resume_op; n++) env.sb.expect_failed(0, n);
      if (down_variant) begin
        int unsigned downs;
        env.fabric.peers[0].send_ack(env.sb.seen_pkts[0][lost_from], 0, ACK_RESYNC);
        do read_event(EVT_DEST_DOWN, downs); while (downs == 0 && cycle < retry_start + 8000);
        if (downs == 0) fail("RESYNC did not take the destination down");
        old_watch_from = cycle;
        $display("[%0d] %s: destination %02h down by RESYNC with port 1 held", cycle, test_name, cfg.peer_node[0]);
        dest_command(cfg.peer_node[0], 0, 1);
      end else begin
        dest_command(cfg.peer_node[0], 0, 1);
        old_watch_from = cycle;
        $display("[%0d] %s: destination %02h reset with port 1 held", cycle, test_name, cfg.peer_node[0]);
      end
      // Only a packet still on a link when the command was taken may reach the peer
      foreach (old_in_progress[p]) begin
        for (int n = lost_from; n < resume_op; n++) begin
          if (old_in_progress[p] == int'(env.sb.seen_pkts[0][n].seq)) begin
            env.sb.allow_late_delivery(0, n);
            $display("[%0d] %s: packet %0d (seq %0d) is on port %0d at the command and may arrive", cycle,
                     test_name, n, old_in_progress[p], p);
          end
        end
      end
      env.fabric.peers[0].blackhole = 0;
    end
  join
  env.wait_quiet();
  $display("[%0d] %s: %0d packets of the old incarnation started after the command", cycle, test_name, old_started);

  // Every lost packet is failed once, also one that arrived; the ACK of one that arrived is stale
  late = env.sb.late_deliveries(0);
  expect_event(EVT_DEST_DOWN, resume_op - lost_from, resume_op - lost_from);
  read_event(EVT_STALE_ACK, stale);
  $display("[%0d] %s: %0d failed packets arrived, EVT_STALE_ACK %0d", cycle, test_name, late, stale);
  if (stale < late) fail($sformatf("%0d failed packets arrived but only %0d stale ACKs were counted", late, stale));
  finish_test();
endtask

// A port marked down by a link stall returns to service over APB and carries traffic after a rebind
task automatic test_port_return(); /*verilator no_inline_task*/
  bit [NumPorts-1:0] down;
  int unsigned stalls;
  longint rebind_at;
  longint stall_at;
  int on_port0 = 0;
  int phase_b = 20;
  int phase_c = 40;
  // The ACK timeout exceeds the stall limit, so the port goes down before any packet times out
  cfg.ack_timeout = 3000;
  cfg.link_stall_limit = 1500;
  write_program(60, -1, '{0, 3, 6});
  foreach (env.slices[s]) begin
    env.slices[s].pause[phase_b] = 12000;
    env.slices[s].pause[phase_c] = 12000;
  end
  bring_up();
  fork
    env.run_slices();
    begin
      // Phase A: port 0 stalls past its limit while it carries traffic, then recovers
      while (env.sb.delivered[0] < 3) @(posedge clk_i);
      env.fabric.sinks[0].stall_burst = 4000;
      repeat (4100) @(posedge clk_i);
      read_event(EVT_LINK_STALL, stalls);
      read_port_down(down);
      $display("[%0d] %s: link recovered, EVT_LINK_STALL %0d, PORT_CMD down %02b", cycle, test_name, stalls, down);
      if (stalls != 1 || down != 2'b01) fail($sformatf("after the stall: EVT_LINK_STALL %0d, down %02b", stalls, down));

      // Return port 0 to service and bind peer 0 to it again; the transmitter takes the request in a few cycles
      env.apb.write(16'(qtm_reg_pkg::RegPortCmd), 1 << (qtm_reg_pkg::PortCmdUpLsb + 0));
      for (int poll = 0; poll < 20; poll++) begin
        read_port_down(down);
        if (down == 2'b00) break;
      end
      if (down != 2'b00) fail($sformatf("PORT_CMD down %02b after the return", down));
      dest_command(cfg.peer_node[0], 0, 0);
      rebind_at = cycle;
      $display("[%0d] %s: port 0 returned to service, %02h bound to it", cycle, test_name, cfg.peer_node[0]);

      // Phase C: the link stalls again for good, and a return while it stalls does not hold
      while (env.slices[0].results.size() <= phase_c) @(posedge clk_i);
      env.fabric.sinks[0].stall_burst = 9000;
      stall_at = cycle;
      do read_event(EVT_LINK_STALL, stalls); while (stalls < 2 && cycle < rebind_at + 30000);
      if (stalls != 2) fail($sformatf("second stall: EVT_LINK_STALL %0d", stalls));
      env.apb.write(16'(qtm_reg_pkg::RegPortCmd), 1 << (qtm_reg_pkg::PortCmdUpLsb + 0));
      repeat (cfg.link_stall_limit + 100) @(posedge clk_i);
      read_port_down(down);
      read_event(EVT_LINK_STALL, stalls);
      if (!down[0] || stalls != 3)
        fail($sformatf("port 0 returned while stalled: down %02b, EVT_LINK_STALL %0d after the limit", down, stalls));
    end
  join
  env.wait_quiet();

  // Packets to peer 0 first sent between the rebind and the second stall leave on port 0
  for (int n = 0; n < env.ref_model.packets[0].size(); n++) begin
    qtm_packet pkt;
    if (!env.sb.seen_pkts[0].exists(n)) continue;
    pkt = env.sb.seen_pkts[0][n];
    if (pkt.first_cycle > rebind_at + 20 && pkt.first_cycle < stall_at) begin
      if (pkt.port == 0) on_port0++;
      else fail($sformatf("packet %0d to %02h left on port %0d after the rebind to port 0", n, pkt.dst, pkt.port));
    end
  end
  $display("%s: %0d packets to %02h on port 0 after its return", test_name, on_port0, cfg.peer_node[0]);
  if (on_port0 == 0) fail("no packet used port 0 after its return");
  finish_test();
endtask

// tready held low in bursts: no packet is resent before the ACK timeout after its last beat
task automatic test_ack_timer_backpressure(); /*verilator no_inline_task*/
  bit done = 0;
  cfg.ack_timeout = 600;
  cfg.fault_rx_drop_percent = 3;
  write_program(400, -1, '{0, 3, 6});
  foreach (env.slices[s]) foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 15;
  bring_up();
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      watch_retry_gaps(port, cfg.ack_timeout);
    join_none
  end
  fork
    env.run_slices();
    while (!done) begin
      // Hold one port before a packet or after its first beat, past the ACK timeout every other time
      int port = $urandom_range(NumPorts - 1);
      int unsigned length = $urandom_range(1) ? $urandom_range(cfg.ack_timeout + 400, cfg.ack_timeout + 50) :
          $urandom_range(cfg.ack_timeout, 50);
      repeat ($urandom_range(500, 150)) @(posedge clk_i);
      if (cfg.verbose) $display("[%0d] %s: port %0d held for %0d cycles", cycle, test_name, port, length);
      if ($urandom_range(1)) env.fabric.sinks[port].hold_after_first = length;
      else env.fabric.sinks[port].stall_burst = length;
      if (env.slices[0].finished && env.slices[1].finished && env.slices[2].finished) done = 1;
    end
  join
  env.wait_quiet();
  $display("[%0d] %s: %0d resends checked, %0d too early, %0d packets took longer than the ACK timeout to send",
           cycle, test_name, resends_checked, resends_early, held_past_timeout);
  if (resends_checked == 0) fail("no packet was resent, so the timer was not exercised");
  if (held_past_timeout == 0) fail("no packet was held past the ACK timeout, so the early timer was not exercised");
  finish_test();
endtask

// PIO reads answered at once by an idle peer with no gaps on the receive channel
task automatic test_read_fast_answer(); /*verilator no_inline_task*/
  cfg.weight_write = 0;
  cfg.weight_irq = 0;
  cfg.weight_read = 100;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  cfg.rx_gap_percent = 0;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  cfg.peer_len_min = 1;
  cfg.peer_len_max = 16;
  cfg.peer_window = 16;
  draw_program(400);
  env.deal('{0, 2, 4});
  bring_up();
  fork
    env.run_slices();
    // Short inbound writes on both receive channels at the same time
    if ($test$plusargs("busy")) begin
      bit done;
      feed_peer_writes(600, done);
    end
  join
  env.wait_quiet();
  expect_event(EVT_PIO_READ_FAIL, 0, 0);
  expect_event(EVT_RX_DROP, 0, 0);
  finish_test();
endtask

// PIO reads to one peer while the other transmitter resends to the other peer
task automatic test_read_during_retry(); /*verilator no_inline_task*/
  bit done = 0;
  cfg.ack_timeout = 600;
  cfg.pio_read_timeout = 20000;
  cfg.weight_write = 50;
  cfg.weight_irq = 0;
  cfg.weight_read = 50;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  draw_program(600);
  foreach (env.plan[i]) begin
    env.plan[i].peer = env.plan[i].kind == OP_READ ? 0 : 1;
    env.plan[i].build(cfg);
  end
  env.deal('{0, 2, 4});
  bring_up();
  fork
    env.run_slices();
    while (!done) begin
      // Lose the hub's packets to peer 1 now and then, so that its transmitter resends in bursts
      repeat ($urandom_range(2500, 1000)) @(posedge clk_i);
      env.fabric.peers[1].blackhole = 1;
      repeat ($urandom_range(60, 10)) @(posedge clk_i);
      env.fabric.peers[1].blackhole = 0;
      if (env.slices[0].finished && env.slices[1].finished && env.slices[2].finished) done = 1;
    end
  join
  env.wait_quiet();
  expect_event(EVT_RETRY, 1);
  expect_event(EVT_DEST_DOWN, 0, 0);
  expect_event(EVT_PIO_READ_FAIL, 0, 0);
  expect_event(EVT_RX_DROP, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_random_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_random": test_random();
    "top_read_fast_answer": test_read_fast_answer();
    "top_read_during_retry": test_read_during_retry();
    "top_both_links_stall": test_both_links_stall();
    "top_rebind_stall_order": test_rebind_stall_order();
    "top_handoff_dest_reset": test_handoff_dest_reset();
    "top_port_return": test_port_return();
    "top_ack_timer_backpressure": test_ack_timer_backpressure();
    default: found = 1'b0;
  endcase
endtask
