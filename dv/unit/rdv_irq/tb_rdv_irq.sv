// Interrupt unit testbench

module tb_rdv_irq;
  import qtm_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned EventQueueDepth = 8;
  localparam bit [7:0] HubNode = 8'h3C;

  // Ring entry kinds and hub event codes, as the specification gives them
  localparam bit [7:0] KindInterrupt = 8'd1;
  localparam bit [7:0] KindHubEvent = 8'd2;
  localparam bit [7:0] KindOverflow = 8'd3;
  localparam bit [7:0] KindRdvDone = 8'd4;
  localparam bit [15:0] CodeVoteOut = 16'd15;
  localparam bit [15:0] CodeDestDown = 16'd13;
  localparam bit [15:0] CodeAccParity = 16'd9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED tb_rdv_irq");
      $finish;
    end
  end

  // Unit and its interfaces
  cfg_t cfg;
  logic [NumSlices-1:0] irq;
  evt_t member_evt = '0;
  evt_t accept_evt = '0;

  qtm_member_if member ();
  qtm_rdv_regs_if regs ();
  qtm_inb_op_if from_voter ();
  qtm_inb_op_if from_accept ();
  qtm_inb_op_if to_repl ();
  qtm_ring_if ring ();
  qtm_node_upd_if upd0 ();
  qtm_node_upd_if upd1 ();
  qtm_node_upd_if upd_sw ();
  qtm_evt_if unit_evt ();
  qtm_check_if check ();

  // Code of the voter's read value, as the voter sends it
  logic voter_bad_parity = 1'b0;
  logic voter_drop_valid_b = 1'b0;
  logic voter_valid_b;
  logic voter_parity;
  logic code_phase;
  logic [1:0] voter_rail;

  assign voter_valid_b = from_voter.valid && !voter_drop_valid_b;
  assign voter_parity = (^{from_voter.op.data, from_voter.op.err, from_voter.op.len}) ^
      voter_bad_parity;

  always @(posedge clk) begin
    code_phase <= rst_n ? !code_phase : 1'b0;
  end

  qtm_rdv_irq dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .member(member),
      .regs(regs),
      .from_voter(from_voter),
      .voter_valid_b_i(voter_valid_b),
      .voter_parity_i(voter_parity),
      .phase_i(code_phase),
      .phase_n_i(!code_phase),
      .voter_rail_o(voter_rail),
      .from_accept(from_accept),
      .to_repl(to_repl),
      .ring(ring),
      .join_start_i(join_start),
      .join_ring_skip_i(join_skip),
      .member_evt_i(member_evt),
      .accept_evt_i(accept_evt),
      .node_upd0(upd0),
      .node_upd1(upd1),
      .node_upd_sw(upd_sw),
      .irq_o(irq),
      .evt(unit_evt),
      .check(check)
  );

  task automatic fail(input string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endtask

  task automatic expect_eq(input string what, input logic [127:0] got, input logic [127:0] want);
    if (got !== want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Configuration and membership, driven by the test
  logic [NumSlices-1:0] live = 3'b111;
  logic [NumSlices-1:0] joining = '0;
  logic [NumSlices-1:0] join_start = '0;
  logic [15:0] join_skip = '0;
  logic [39:0] ring_base = 40'h12_3456_7890;
  int unsigned ring_size = 8;
  logic [39:0] block_base = 40'h7_0000_0080;
  logic [15:0] cons = '0;
  logic cons_we = 1'b0;
  logic [15:0] cons_wdata = '0;
  logic proposal_we = 1'b0;
  logic [1:0] proposal_word = '0;
  logic [7:0] proposal_strb = '0;
  logic [2:0][63:0] proposal_wdata = '0;

  always_comb begin
    cfg = '0;
    cfg.node_id = HubNode;
  end

  assign member.live = live;
  assign member.joining = joining;
  assign member.probation = '0;
  assign regs.ring_base = ring_base;
  assign regs.ring_mask = 16'(ring_size - 1);
  assign regs.block_base = block_base;
  assign regs.consumer_we = cons_we;
  assign regs.consumer_wdata = cons_wdata;
  assign regs.proposal_we = proposal_we;
  assign regs.proposal_word = proposal_word;
  assign regs.proposal_strb = proposal_strb;
  assign regs.proposal_wdata = proposal_wdata;

  // Destination updates, seen by the unit as a monitor
  logic [2:0] upd_valid = '0;
  logic [1:0] upd_op[3] = '{2'd0, 2'd0, 2'd0};
  logic [7:0] upd_node[3] = '{8'd0, 8'd0, 8'd0};

  typedef upd0.node_op_e node_op_t;
  assign upd0.valid = upd_valid[0];
  assign upd0.ready = 1'b1;
  assign upd0.op = node_op_t'(upd_op[0]);
  assign upd0.node = upd_node[0];
  assign upd0.port = 1'b0;
  assign upd1.valid = upd_valid[1];
  assign upd1.ready = 1'b1;
  assign upd1.op = node_op_t'(upd_op[1]);
  assign upd1.node = upd_node[1];
  assign upd1.port = 1'b1;
  assign upd_sw.valid = upd_valid[2];
  assign upd_sw.ready = 1'b1;
  assign upd_sw.op = node_op_t'(upd_op[2]);
  assign upd_sw.node = upd_node[2];
  assign upd_sw.port = 1'b0;

  // ---------------------------------------------------------------------------
  // Model of the ring and the reflection, written from the specification
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [15:0] code;
    bit [31:0] info;
  } hub_event_t;

  inb_op_t accepted[$];  // offered to the unit, in order
  hub_event_t hub_expect[$];  // hub events in queue order
  bit [31:0] done_expect[$];  // rendezvous sequence numbers in order
  int reflect_beats = 0;
  int interleaved = 0;
  int refusals = 0;
  bit watch_refusals = 1'b0;

  always @(posedge clk) if (watch_refusals && from_accept.valid && !from_accept.ready) refusals++;
  bit [31:0] beat_seq;
  bit [127:0] block_expect[8];
  bit [15:0] ring_count = '0;  // entries seen in the output so far
  bit [NodeWidth-1:0] down_nodes[$];
  bit node_down[256];
  int drops_expected = 0;
  int drops_reported = 0;
  int lost_pending = 0;
  int entries_kept = 0;
  int entries_overflow = 0;
  int events_written = 0;
  int reflections = 0;
  int unsigned reflection_seq = 0;
  bit [2:0][3:0][63:0] proposals;

  function automatic bit [15:0] used();
    return ring_count - cons;
  endfunction

  function automatic bit [39:0] slot_addr(bit [15:0] index);
    return ring_base + 40'((index & 16'(ring_size - 1)) * 16);
  endfunction

  // Check one ring entry's own fields
  task automatic check_entry(input string what, input inb_op_t op, input bit [7:0] kind);
    expect_eq({what, " address"}, op.addr, slot_addr(ring_count));
    expect_eq({what, " length"}, op.len, 16);
    expect_eq({what, " slot flag"}, op.has_slot, 1'b0);
    expect_eq({what, " kind"}, op.data[8*8+:8], kind);
    expect_eq({what, " index"}, op.data[8*14+:16], ring_count);
    if (kind != KindInterrupt) expect_eq({what, " node"}, op.data[8*12+:8], HubNode);
    expect_eq({what, " byte 13"}, op.data[8*13+:8], 8'h0);
  endtask

  // Interrupts that the ring cannot hold leave nothing
  task automatic skip_dropped();
    while (accepted.size() != 0 && accepted[0].kind == INB_IRQ && used() >= 16'(ring_size)) begin
      void'(accepted.pop_front());
      drops_expected++;
    end
  endtask

  task automatic model_output(input inb_op_t op);
    if (op.kind == INB_REFLECT) begin
      expect_eq("reflection beat address", op.addr, block_base + 40'(16 * reflect_beats));
      expect_eq("reflection beat length", op.len, 16);
      expect_eq($sformatf("reflection %0d beat %0d", reflection_seq, reflect_beats), op.data,
                block_expect[reflect_beats]);
      if (reflect_beats == 6) beat_seq = op.data[31:0];
      reflect_beats++;
      if (reflect_beats == 8) begin
        reflect_beats = 0;
        done_expect.push_back(beat_seq);
      end
      return;
    end
    if (op.kind == INB_EVENT) begin
      bit [7:0] kind = op.data[8*8+:8];
      if (reflect_beats != 0) fail("ring entry inserted between reflection beats");
      check_entry("inserted entry", op, kind);
      if (used() >= 16'(ring_size)) fail("inserted entry into a full ring");
      if (kind == KindOverflow) begin
        if (lost_pending == 0) fail("overflow entry without a lost event");
        lost_pending = 0;
        expect_eq("overflow entry bytes 0 to 7", op.data[63:0], 64'h0);
      end else begin
        if (used() >= 16'(ring_size - 1)) fail("event entry into the reserved last entry");
        if (kind == KindRdvDone) begin
          // A later round that completes before the entry is placed takes its place
          while (done_expect.size() > 1 && done_expect[0] != op.data[31:0])
          void'(done_expect.pop_front());
          if (done_expect.size() == 0) fail("rendezvous-done entry without a reflection");
          else expect_eq("rendezvous-done sequence", op.data[31:0], done_expect.pop_front());
          expect_eq("rendezvous-done bytes 4 to 7", op.data[63:32], 32'h0);
        end else if (kind == KindHubEvent) begin
          if (hub_expect.size() == 0) begin
            fail("unexpected hub event entry");
          end else begin
            hub_event_t want = hub_expect.pop_front();
            expect_eq("hub event code", op.data[8*10+:16], want.code);
            expect_eq("hub event info", op.data[63:0], 64'(want.info));
          end
        end else begin
          fail($sformatf("inserted entry of kind %0d", kind));
        end
        events_written++;
      end
      ring_count++;
      return;
    end

    // Anything else comes from acceptance, in its order
    if (reflect_beats != 0) interleaved++;
    skip_dropped();
    if (accepted.size() == 0) begin
      fail($sformatf("op of kind %0d that acceptance did not offer", op.kind));
      return;
    end
    begin
      inb_op_t want = accepted.pop_front();
      if (want.kind != INB_IRQ) begin
        if (op !== want) fail($sformatf("passed op %p, expected %p", op, want));
        return;
      end
      expect_eq("interrupt op kind", op.kind, INB_IRQ);
      if (used() < 16'(ring_size - 1)) begin
        check_entry("interrupt entry", op, KindInterrupt);
        expect_eq("interrupt entry bytes 0 to 13", op.data[111:0], want.data[111:0]);
        entries_kept++;
      end else begin
        check_entry("interrupt overflow entry", op, KindOverflow);
        expect_eq("overflow entry bytes 0 to 7", op.data[63:0], 64'h0);
        drops_expected++;
        entries_overflow++;
      end
      ring_count++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Replicator model: random backpressure, in-order completion per live slice
  // ---------------------------------------------------------------------------

  int unsigned ready_percent = 70;
  int unsigned done_delay_max = 30;
  logic repl_ready = 1'b0;
  logic [NumSlices-1:0] done = '0;
  longint due[NumSlices][$];
  bit [15:0] comp[NumSlices] = '{default: 0};
  bit [15:0] handed = '0;

  assign to_repl.ready = repl_ready;
  assign ring.done = done;

  always @(negedge clk) repl_ready <= rst_n && ($urandom_range(0, 99) < ready_percent);

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (due[s]) due[s].delete();
    end else begin
      if (to_repl.valid && to_repl.ready) begin
        inb_op_t op;
        op = to_repl.op;
        model_output(op);
        if (op.kind inside {INB_IRQ, INB_EVENT}) begin
          handed++;
          for (int s = 0; s < NumSlices; s++) begin
            if (live[s] || joining[s]) begin
              longint when;
              when = cycle + $urandom_range(2, done_delay_max);
              if (due[s].size() != 0 && due[s][$] >= when) when = due[s][$] + 1;
              due[s].push_back(when);
            end
          end
        end
      end
      if (unit_evt.evt.valid) begin
        if (unit_evt.evt.code == EVT_RING_OVERFLOW) drops_reported++;
        else if (unit_evt.evt.code != EVT_PARITY_FATAL)
          fail($sformatf("unit event code %0d", unit_evt.evt.code));
      end
    end
  end

  // Send a completion pulse per slice in entry order; a slice that leaves stops
  always @(negedge clk) begin
    for (int s = 0; s < NumSlices; s++) begin
      done[s] <= 1'b0;
      if (!live[s] && !joining[s]) due[s].delete();
      if (rst_n && (live[s] || joining[s]) && due[s].size() != 0 && due[s][0] <= cycle) begin
        void'(due[s].pop_front());
        done[s] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // irq_o: high while a live slice has completed entries beyond the consumer index
  // ---------------------------------------------------------------------------

  bit pending_history[NumSlices][4];
  bit fresh[NumSlices] = '{default: 0};
  int irq_checked = 0;
  int irq_high_cycles = 0;

  bit [15:0] handed_at_edge = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      handed_at_edge = '0;
      foreach (comp[s]) comp[s] = '0;
      foreach (pending_history[s, k]) pending_history[s][k] = 1'b0;
      if (irq !== '0) fail("irq_o in reset");
    end else begin
      if (to_repl.valid && to_repl.ready && to_repl.op.kind inside {INB_IRQ, INB_EVENT})
        handed_at_edge++;
      for (int s = 0; s < NumSlices; s++) begin
        bit stable;
        // The output may follow the model by up to three sampled edges
        stable = pending_history[s][0] == pending_history[s][1] &&
            pending_history[s][1] == pending_history[s][2];
        if (stable && irq[s] !== pending_history[s][0])
          fail($sformatf(
               "irq_o[%0d] is %0d with condition steady at %0d", s, irq[s], pending_history[s][0]));
        if (irq[s] && !(pending_history[s][0] || pending_history[s][1] || pending_history[s][2]))
          fail($sformatf("irq_o[%0d] rose without a completed entry beyond the consumer", s));
        irq_checked++;
        if (irq[s]) irq_high_cycles++;
        // A joining slice starts with the entries ahead of its writer counted as completed
        if (join_start[s]) begin
          comp[s]  = handed_at_edge - join_skip;
          fresh[s] = 1'b1;
        end else if (done[s]) begin
          comp[s]++;
          fresh[s] = 1'b0;
        end
        if ((live[s] || joining[s]) && 16'(comp[s] - cons) > 16'(handed - cons))
          fail($sformatf("slice %0d completed more than handed", s));
        for (int k = 3; k > 0; k--) pending_history[s][k] = pending_history[s][k-1];
        begin
          bit [15:0] next_cons;
          next_cons = cons_we ? cons_wdata : cons;
          pending_history[s][0] = (live[s] || joining[s]) && !fresh[s] && (comp[s] != next_cons) &&
              (16'(comp[s] - next_cons) <= 16'(handed_at_edge - next_cons));
        end
      end
      if (cons_we) cons = cons_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  logic accept_valid = 1'b0;
  inb_op_t accept_op = '0;
  logic voter_valid = 1'b0;
  inb_op_t voter_op = '0;
  int passed_run = 0;
  int passed_run_max = 0;

  assign from_accept.valid = accept_valid;
  assign from_accept.op = accept_op;
  assign from_voter.valid = voter_valid;
  assign from_voter.op = voter_op;

  // Record the order the two inputs were taken in, a read value first within a cycle
  always @(posedge clk) begin
    if (from_voter.valid && from_voter.ready) accepted.push_back(from_voter.op);
    if (from_accept.valid && from_accept.ready) accepted.push_back(from_accept.op);
  end

  function automatic inb_op_t random_op(bit irq_only);
    inb_op_t op = '0;
    int pick = irq_only ? 0 : $urandom_range(0, 5);
    op.data = {$urandom, $urandom, $urandom, $urandom};
    if (pick <= 1) begin
      op.kind = INB_IRQ;
      op.len = 16;
      op.data[8*8+:8] = KindInterrupt;
      op.data[8*9+:8] = 8'($urandom_range(1, 8));
      op.data[8*12+:8] = 8'($urandom);
      op.data[127:8*13] = '0;
    end else begin
      op.kind = (pick == 2) ? INB_RDVAL : (pick == 3) ? INB_READ : INB_WRITE;
      op.addr = {$urandom, $urandom};
      op.len = 10'($urandom_range(1, 512));
      op.has_slot = 1'($urandom);
      op.slot = 5'($urandom);
      op.err = 1'($urandom);
    end
    return op;
  endfunction

  task automatic offer(input inb_op_t op);
    @(negedge clk);
    accept_valid = 1'b1;
    accept_op = op;
    do @(posedge clk); while (!from_accept.ready);
    @(negedge clk);
    accept_valid = 1'b0;
    accept_op = '0;
  endtask

  // A read value from the voter, which waits while it is refused
  task automatic offer_voter(input inb_op_t op);
    @(negedge clk);
    voter_valid = 1'b1;
    voter_op = op;
    do @(posedge clk); while (!from_voter.ready);
    @(negedge clk);
    voter_valid = 1'b0;
    voter_op = '0;
  endtask

  task automatic offer_burst(input int count, input bit irq_only, input int gap_percent = 20);
    for (int i = 0; i < count; i++) begin
      offer(random_op(irq_only));
      while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
    end
  endtask

  // Wait until the output is drained and nothing is offered
  task automatic settle(input int cycles = 60);
    int quiet = 0;
    while (quiet < cycles) begin
      @(negedge clk);
      if (to_repl.valid || accept_valid || voter_valid) quiet = 0;
      else quiet++;
    end
    skip_dropped();
  endtask

  // Software consumes entries up to what every live slice has completed
  task automatic consume(input int keep = 0);
    bit [15:0] target = handed;
    foreach (comp[s]) if (live[s] && 16'(comp[s] - cons) < 16'(target - cons)) target = comp[s];
    if (16'(target - cons) < 16'(keep)) return;
    target = target - 16'(keep);
    @(negedge clk);
    cons_we = 1'b1;
    cons_wdata = target;
    @(negedge clk);
    cons_we = 1'b0;
  endtask

  task automatic wait_complete();
    int guard = 0;
    do begin
      @(negedge clk);
      guard++;
      if (guard > 5000) begin
        fail("entries never completed");
        break;
      end
    end while ((due[0].size() + due[1].size() + due[2].size()) != 0);
  endtask

  task automatic hub_event(input bit [15:0] code, input bit [31:0] info);
    hub_event_t item;
    item.code = code;
    item.info = info;
    hub_expect.push_back(item);
  endtask

  // Vote-out, access parity and destination events in one cycle, in lane order
  task automatic raise_events(input bit vote, input bit parity, input int down0, input int down1,
                              input int sw_reset = -1);
    bit [23:0] vote_info;
    bit [23:0] parity_info;
    int queued = 0;
    @(negedge clk);
    vote_info = 24'($urandom) & 24'h7F;
    vote_info[2:0] = 3'b001 << $urandom_range(0, 2);
    parity_info = 24'($urandom);
    member_evt = '{valid: vote, code: EVT_VOTE_OUT, info: vote_info};
    accept_evt = '{valid: parity, code: EVT_ACC_PARITY, info: parity_info};
    upd_valid = {sw_reset >= 0, down1 >= 0, down0 >= 0};
    upd_op = '{2'd1, 2'd1, 2'd2};
    upd_node = '{8'(down0), 8'(down1), 8'(sw_reset)};
    if (vote) begin
      hub_event(CodeVoteOut, 32'(vote_info & 24'h77));
      queued++;
    end
    if (parity) begin
      hub_event(CodeAccParity, 32'(parity_info[8:0]));
      queued++;
    end
    if (sw_reset >= 0) node_down[sw_reset] = 1'b0;
    if (down0 >= 0 && !node_down[down0]) begin
      hub_event(CodeDestDown, 32'(down0));
      node_down[down0] = 1'b1;
      queued++;
    end
    if (down1 >= 0 && !node_down[down1]) begin
      hub_event(CodeDestDown, 32'(down1));
      node_down[down1] = 1'b1;
      queued++;
    end
    @(negedge clk);
    member_evt = '0;
    accept_evt = '0;
    upd_valid  = '0;
  endtask

  // Other codes on the event inputs and other destination updates make no entry
  task automatic raise_other_events();
    @(negedge clk);
    member_evt = '{valid: 1'b1, code: EVT_MISCOMPARE, info: 24'h1};
    accept_evt = '{valid: 1'b1, code: EVT_DUPLICATE, info: 24'h5};
    upd_valid = 3'b011;
    upd_op = '{2'd0, 2'd3, 2'd0};
    upd_node = '{8'h44, 8'h45, 8'h0};
    @(negedge clk);
    member_evt = '0;
    accept_evt = '0;
    upd_valid  = '0;
  endtask

  // One rendezvous word, held while a round is open as the register block does
  task automatic write_word(input int word, input bit [2:0][63:0] data, input bit [7:0] strb,
                            input int live_after = -1);
    @(negedge clk);
    while (regs.round_busy) @(negedge clk);
    proposal_we = 1'b1;
    proposal_word = 2'(word);
    proposal_strb = strb;
    proposal_wdata = data;
    // A negative mask keeps the live set; an X default reads as 0 in a two-state simulator
    if (live_after >= 0) live = NumSlices'(live_after);
    for (int s = 0; s < NumSlices; s++)
      for (int b = 0; b < 8; b++) if (strb[b]) proposals[s][word][8*b+:8] = data[s][8*b+:8];
    if (word == 3) begin
      reflection_seq++;
      for (int beat = 0; beat < 8; beat++) block_expect[beat] = '0;
      for (int s = 0; s < NumSlices; s++) begin
        if (live[s]) begin
          block_expect[2*s]   = {proposals[s][1], proposals[s][0]};
          block_expect[2*s+1] = {proposals[s][3], proposals[s][2]};
        end
      end
      block_expect[6][31:0]  = reflection_seq;
      block_expect[6][39:32] = 8'(live);
      reflections++;
    end
    @(negedge clk);
    proposal_we = 1'b0;
  endtask

  task automatic rendezvous_round(input int spread, input int live_after = -1);
    for (int word = 0; word < 4; word++) begin
      bit [2:0][63:0] data;
      foreach (data[s]) data[s] = {$urandom, $urandom};
      write_word(word, data, 8'hFF, word == 3 ? live_after : -1);
      if (word == 0) begin
        foreach (data[s]) data[s] = {$urandom, $urandom};
        write_word(0, data, 8'h3C);
      end
      repeat ($urandom_range(0, spread)) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  task automatic check_drained(input string what);
    settle();
    if (accepted.size() != 0) skip_dropped();
    expect_eq({what, ": acceptance ops left over"}, accepted.size(), 0);
    expect_eq({what, ": hub events not written"}, hub_expect.size(), 0);
    expect_eq({what, ": rendezvous-done entries not written"}, done_expect.size(), 0);
    expect_eq({what, ": producer index"}, regs.producer, ring_count);
    expect_eq({what, ": consumer index"}, regs.consumer, cons);
    idle(4);
    expect_eq({what, ": overflow reports"}, drops_reported, drops_expected);
  endtask

  task automatic test_ring_fill();
    $display("[%0d] ring of 8: fill, overflow, reserved last entry", cycle);
    ring_size = 8;
    offer_burst(20, 1'b0, 10);
    offer_burst(12, 1'b1, 0);
    check_drained("first fill");
    expect_eq("ring full after the burst", used(), 16'(ring_size));
    if (entries_overflow == 0) fail("no overflow entry written");
    $display("[%0d] %0d interrupt entries, %0d overflow entries, %0d drops", cycle, entries_kept,
             entries_overflow, drops_expected);
    wait_complete();
    consume(3);
    offer_burst(10, 1'b1, 0);
    check_drained("refill with three entries unread");
    wait_complete();
    consume();
    check_drained("consumer at the producer");
    expect_eq("ring empty", used(), 0);
  endtask

  task automatic test_events_while_full();
    $display("[%0d] hub events wait while the ring is full", cycle);
    ring_size = 4;
    offer_burst(5, 1'b1, 0);
    settle();
    raise_events(1'b1, 1'b1, 7, 9);
    raise_events(1'b0, 1'b0, 7, 7);
    raise_other_events();
    settle(200);
    expect_eq("events held while the ring is full", hub_expect.size(), 4);
    wait_complete();
    consume(1);
    settle(100);
    expect_eq("two events in the entries before the reserved one", hub_expect.size(), 2);
    wait_complete();
    consume();
    settle(100);
    wait_complete();
    consume();
    settle(100);
    wait_complete();
    consume();
    check_drained("events after the consumer moved");

    $display("[%0d] destination down once until it is reset", cycle);
    ring_size = 64;
    raise_events(1'b0, 1'b0, 7, -1);
    raise_events(1'b0, 1'b0, 9, 7, 9);
    raise_events(1'b0, 1'b0, 9, 9);
    raise_events(1'b1, 1'b0, 200, 201);
    check_drained("destination events");
    wait_complete();
    consume();
  endtask

  task automatic test_lost_events();
    $display("[%0d] hub events beyond the queue are lost and leave an overflow entry", cycle);
    ring_size = 2;
    offer_burst(3, 1'b1, 0);
    settle();
    for (int i = 0; i < EventQueueDepth + 3; i++) begin
      raise_events(1'b0, 1'b1, -1, -1);
    end
    idle(3);
    for (int i = 0; i < 3; i++) void'(hub_expect.pop_back());
    drops_expected += 3;
    lost_pending = 1;
    for (int round = 0; round < 40 && (hub_expect.size() != 0 || lost_pending != 0); round++) begin
      wait_complete();
      consume();
      settle(30);
    end
    expect_eq("overflow entry for the lost events", lost_pending, 0);
    ring_size = 32;
    check_drained("lost events");
    wait_complete();
    consume();
  endtask

  task automatic test_rendezvous();
    $display("[%0d] rendezvous in TMR with words far apart", cycle);
    ring_size = 16;
    live = 3'b111;
    rendezvous_round(3000);
    check_drained("first reflection");
    expect_eq("reflections", reflections, 1);
    wait_complete();
    consume();

    $display("[%0d] rendezvous under interrupt traffic, back to back rounds", cycle);
    fork
      offer_burst(30, 1'b0, 30);
      begin
        rendezvous_round(5);
        rendezvous_round(0);
      end
    join
    wait_complete();
    consume();
    check_drained("rounds under traffic");

    $display("[%0d] vote-out with the round's final word", cycle);
    rendezvous_round(50, 3'b011);
    raise_events(1'b1, 1'b0, -1, -1);
    check_drained("vote-out during the round");
    wait_complete();
    consume();

    $display("[%0d] rendezvous in DMR with words far apart", cycle);
    rendezvous_round(2000);
    check_drained("DMR reflection");
    wait_complete();
    consume();
  endtask

  // Acceptance is not refused while the replicator takes every op, even with entries inserted
  task automatic test_no_refusal();
    $display("[%0d] back-to-back acceptance ops with a reflection and hub events inserted", cycle);
    ring_size = 256;
    ready_percent = 100;
    refusals = 0;
    watch_refusals = 1'b1;
    fork
      offer_burst(60, 1'b0, 0);
      begin
        idle(5);
        rendezvous_round(0);
        raise_events(1'b1, 1'b1, 40, 41);
      end
    join
    watch_refusals = 1'b0;
    expect_eq("acceptance ops refused", refusals, 0);
    check_drained("no refusal");
    wait_complete();
    consume();
    ready_percent = 70;
    $display("[%0d] %0d acceptance ops went out between reflection beats so far", cycle,
             interleaved);
  endtask

  // Read values and acceptance ops leave in the order they were taken, with the output held back
  task automatic test_voter_order();
    $display("[%0d] read values mixed with back-to-back acceptance ops, output held back", cycle);
    ring_size = 64;
    ready_percent = 30;
    fork
      offer_burst(80, 1'b0, 0);
      for (int i = 0; i < 30; i++) begin
        inb_op_t op = '0;
        op.kind = INB_RDVAL;
        op.len  = 8;
        op.data = {$urandom, $urandom};
        op.err  = 1'($urandom_range(0, 7) == 0);
        offer_voter(op);
        while ($urandom_range(0, 99) < 40) @(negedge clk);
      end
    join
    check_drained("read values and acceptance");
    wait_complete();
    consume();
    ready_percent = 70;
  endtask

  // Count acceptance ops passed in a row while an event or reflection beat is outstanding
  bit watch_runs = 1'b0;

  always @(posedge clk) begin
    if (watch_runs && to_repl.valid && to_repl.ready) begin
      if (to_repl.op.kind == INB_REFLECT || to_repl.op.kind == INB_EVENT) begin
        passed_run = 0;
      end else if (hub_expect.size() != 0 || dut.round_q || dut.block_active_q) begin
        passed_run++;
        if (passed_run > passed_run_max) passed_run_max = passed_run;
      end
    end
  end

  // Inserted entries wait behind a bounded number of acceptance ops
  task automatic test_wait_bound();
    $display("[%0d] hub events and a reflection under continuous acceptance, output held back",
             cycle);
    ring_size = 256;
    ready_percent = 50;
    passed_run = 0;
    passed_run_max = 0;
    watch_runs = 1'b1;
    fork
      offer_burst(200, 1'b0, 0);
      begin
        idle(40);
        raise_events(1'b1, 1'b1, 50, 51);
        idle(40);
        rendezvous_round(0);
      end
    join
    watch_runs = 1'b0;
    // An event raised in the cycle an op is passed, or a round that needs two cycles to start its
    // block, adds up to two ops ahead of the three of the bound
    $display("[%0d] at most %0d acceptance ops passed in a row ahead of an inserted entry", cycle,
             passed_run_max);
    if (passed_run_max > 5)
      fail($sformatf("%0d ops passed ahead of an inserted entry", passed_run_max));
    if (passed_run_max < 3) fail("the input queue never went ahead of an inserted entry");
    check_drained("wait bound");
    wait_complete();
    consume();
    ready_percent = 70;
  endtask

  task automatic test_irq_traffic();
    $display("[%0d] interrupt outputs under traffic with consumer writes", cycle);
    ring_size = 1024;
    done_delay_max = 80;
    fork
      offer_burst(300, 1'b0, 40);
      for (int i = 0; i < 60; i++) begin
        idle($urandom_range(5, 60));
        consume($urandom_range(0, 2));
        if (i == 30) live = 3'b010;
      end
    join
    wait_complete();
    consume();
    check_drained("traffic");
    idle(5);
    expect_eq("irq_o after the last consumer write", irq, 3'b000);
    done_delay_max = 30;
  endtask

  // Slice 2 joins with two ring entries still to be written by its own writer
  task automatic test_join();
    int skipped = 2;
    $display("[%0d] a joining slice's interrupt output", cycle);
    ring_size = 1024;
    live = 3'b011;
    offer_burst(8, 1'b1, 10);
    settle();
    wait_complete();
    consume(3);
    idle(5);
    expect_eq("irq_o before the join", irq, 3'b011);

    @(negedge clk);
    joining = 3'b100;
    join_start = 3'b100;
    join_skip = 16'(skipped);
    for (int i = 0; i < skipped; i++) due[2].push_back(cycle + 40 + 10 * i);
    @(negedge clk);
    join_start = '0;
    idle(20);
    expect_eq("irq_o of the joining slice before its own entries", irq[2], 1'b0);
    wait_complete();
    idle(5);
    expect_eq("irq_o of the joining slice after its own entries", irq[2], 1'b1);

    // Entries while joining reach every slice, then the slice becomes live
    offer_burst(6, 1'b1, 10);
    settle();
    wait_complete();
    consume();
    idle(5);
    expect_eq("irq_o after consuming everything", irq, 3'b000);
    live = 3'b111;
    joining = '0;
    offer_burst(4, 1'b1, 10);
    settle();
    wait_complete();
    idle(5);
    expect_eq("irq_o with new entries after the join", irq, 3'b111);
    consume();
    idle(5);
    check_drained("join");
  endtask

  task automatic test_reset();
    $display("[%0d] reset in mid-traffic, then an op in the first cycle after it", cycle);
    ring_size = 8;
    fork
      offer_burst(40, 1'b0, 10);
      begin
        idle(30);
        rst_n = 1'b0;
      end
    join_any
    idle(2);
    disable fork;
    accept_valid = 1'b0;
    voter_valid = 1'b0;
    live = 3'b111;
    accepted.delete();
    hub_expect.delete();
    done_expect.delete();
    ring_count = '0;
    cons = '0;
    handed = '0;
    lost_pending = 0;
    reflect_beats = 0;
    reflection_seq = 0;
    proposals = '0;
    foreach (node_down[n]) node_down[n] = 1'b0;
    drops_reported = 0;
    drops_expected = 0;
    idle(3);
    expect_eq("irq_o in reset", irq, 3'b000);
    expect_eq("acceptance ready in reset", from_accept.ready, 1'b0);
    accept_valid = 1'b1;
    accept_op = random_op(1'b1);
    rst_n = 1'b1;
    @(posedge clk);
    if (!from_accept.ready) fail("op in the first cycle after reset not taken");
    @(negedge clk);
    accept_valid = 1'b0;
    offer_burst(10, 1'b0, 10);
    rendezvous_round(10);
    check_drained("after reset");
    wait_complete();
    consume();
    check_drained("after reset, consumed");
  endtask

  logic [31:0] flipped;
  logic [ 1:0] flipped_ptr;

  task automatic test_parity();
    $display("[%0d] control state parity", cycle);
    expect_eq("fatal before the fault", check.fatal, 1'b0);
    @(negedge clk);
    flipped = dut.block_seq_q ^ 32'h0000_0100;
    force dut.block_seq_q = flipped;
    @(negedge clk);
    release dut.block_seq_q;
    idle(3);
    expect_eq("fatal after a flipped sequence bit", check.fatal, 1'b1);

    // The input queue's pointers are checked as well
    expect_eq("input queue error before its fault", dut.input_parity_err, 1'b0);
    flipped_ptr = dut.u_input.write_ptr_q ^ 2'b01;
    force dut.u_input.write_ptr_q = flipped_ptr;
    #1;
    expect_eq("input queue error with a flipped pointer", dut.input_parity_err, 1'b1);
    @(negedge clk);
    release dut.u_input.write_ptr_q;
  endtask

  bit parity_phase = 1'b0;
  int parity_reports = 0;

  always @(posedge clk) begin
    if (rst_n && unit_evt.evt.valid && unit_evt.evt.code == EVT_PARITY_FATAL) begin
      if (!parity_phase) fail("parity fault reported");
      parity_reports++;
    end
  end

  // Fail on a flagged read value while no fault is injected
  always @(posedge clk) begin
    if (rst_n && !voter_bad_parity && !voter_drop_valid_b && voter_rail inside {2'b00, 2'b11}) begin
      fail("read value check flagged a good code");
    end
  end

  // Offer a read value with a bad parity, then with its second valid low,
  // and check that it is held with a non-code word on the check's pair in
  // every cycle and taken once the code is good
  task automatic read_value_code();
    inb_op_t op;
    for (int kind = 0; kind < 2; kind++) begin
      op = '0;
      op.kind = INB_RDVAL;
      op.len = 10'd8;
      op.data = {$urandom, $urandom, $urandom, $urandom};
      op.err = kind[0];
      @(negedge clk);
      voter_bad_parity = (kind == 0);
      voter_drop_valid_b = (kind == 1);
      voter_valid = 1'b1;
      voter_op = op;
      repeat (8) begin
        @(negedge clk);
        if (from_voter.ready) fail($sformatf("read value with bad code %0d taken", kind));
        if (!(voter_rail inside {2'b00, 2'b11})) begin
          fail($sformatf("bad code %0d not flagged on the check's pair", kind));
        end
      end
      voter_bad_parity = 1'b0;
      voter_drop_valid_b = 1'b0;
      do @(posedge clk); while (!from_voter.ready);
      @(negedge clk);
      voter_valid = 1'b0;
      voter_op = '0;
    end
  endtask

  // Faults that a bound checker must catch
  task automatic inject_fault(input string fault);
    $display("[%0d] fault injection: %s", cycle, fault);
    parity_phase = 1'b1;
    if (fault == "consumer_past") begin
      // Write a consumer index half the index space past the producer
      @(negedge clk);
      cons_we = 1'b1;
      cons_wdata = dut.prod_q + 16'h8000;
      @(negedge clk);
      cons_we = 1'b0;
      idle(2);
      expect_eq("consumer index in place", dut.cons_q, 16'(dut.prod_q + 16'h8000));
    end else if (fault == "read_value_code") begin
      read_value_code();
    end else if (fault == "queue_upset") begin
      // Flip a write pointer bit of the event queue and hide its parity error
      @(negedge clk);
      flipped_ptr = dut.u_queue.write_ptr_q ^ 2'b01;
      force dut.u_queue.write_ptr_q = flipped_ptr;
      force dut.u_queue.parity_err_o = 1'b0;
      @(negedge clk);
      release dut.u_queue.write_ptr_q;
      release dut.u_queue.parity_err_o;
    end else begin
      fail($sformatf("unknown fault %s", fault));
    end
    idle(4);
  endtask

  initial begin
    string fault;
    $display("tb_rdv_irq: rendezvous and interrupt unit test");
    foreach (node_down[n]) node_down[n] = 1'b0;
    proposals = '0;
    idle(5);
    rst_n = 1'b1;
    if ($value$plusargs("fault=%s", fault)) begin
      idle(10);
      inject_fault(fault);
      if (errors == 0) $display("TEST PASSED tb_rdv_irq");
      else $display("TEST FAILED tb_rdv_irq: %0d errors", errors);
      $finish;
    end
    test_ring_fill();
    test_events_while_full();
    test_lost_events();
    test_rendezvous();
    test_no_refusal();
    test_voter_order();
    test_wait_bound();
    test_irq_traffic();
    test_join();
    test_reset();
    parity_phase = 1'b1;
    test_parity();
    idle(4);
    expect_eq("parity fault reports", parity_reports, 1);
    $display("[%0d] irq_o checked on %0d slice cycles, high on %0d", cycle, irq_checked,
             irq_high_cycles);
    if (irq_high_cycles == 0) fail("irq_o never rose");
    if (errors == 0) $display("TEST PASSED tb_rdv_irq");
    else $display("TEST FAILED tb_rdv_irq: %0d errors", errors);
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [NumSlices + 13:0] control_bits;

  assign control_bits = {
      from_voter.valid,
      from_voter.ready,
      from_accept.valid,
      from_accept.ready,
      to_repl.valid,
      to_repl.ready,
      upd0.valid,
      upd0.ready,
      upd1.valid,
      upd1.ready,
      upd_sw.valid,
      upd_sw.ready,
      unit_evt.evt.valid,
      check.fatal,
      irq
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
