// Read comparator testbench

module tb_read_cmp;
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Latency = BufReadLatency;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic halt = 1'b0;
  cfg_t cfg;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  string test_name;

  always #1 clk = !clk;

  qtm_rd_open_if open ();
  qtm_fetch_if fetch[NumSlices] ();
  qtm_memr_if memr[NumSlices] ();
  qtm_buf_if buf_cmp[NumSlices] ();
  qtm_buf_if buf_tx[NumPorts] ();
  qtm_buf_if buf_rx ();
  qtm_buf_if buf_repl ();
  qtm_slot_if slot_cmp ();
  qtm_slot_if slot_rx ();
  qtm_slot_if slot_acc ();
  qtm_slot_if slot_repl ();
  qtm_slot_if slot_tx0 ();
  qtm_slot_if slot_tx1 ();
  qtm_slot_if slot_buf_cmp ();
  qtm_inb_op_if refetch ();
  qtm_tx_req_if rsp ();
  qtm_replay_if replay ();
  qtm_member_if member ();
  qtm_voteout_if voteout ();
  qtm_evt_if evt ();
  qtm_evt_if buf_evt ();
  qtm_check_if #(.Rails(ReadCmpRails)) check ();
  qtm_check_if buf_check ();
  logic lend;
  logic [SlotWidth-1:0] lend_slot;
  logic lend_back;

  // The comparator takes no response completions
  assign rsp.done_valid = 1'b0;

  // The testbench hands replay slots out itself, so it also returns a borrowed slot
  logic tb_lend_back = 1'b0;

  qtm_read_cmp dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cfg_i    (cfg),
      .halt_i   (halt),
      .open     (open),
      .fetch0   (fetch[0]),
      .fetch1   (fetch[1]),
      .fetch2   (fetch[2]),
      .memr0    (memr[0]),
      .memr1    (memr[1]),
      .memr2    (memr[2]),
      .buf0     (buf_cmp[0]),
      .buf1     (buf_cmp[1]),
      .buf2     (buf_cmp[2]),
      .slot       (slot_cmp),
      .lend_o     (lend),
      .lend_slot_o(lend_slot),
      .lend_back_i(lend_back || tb_lend_back),
      .refetch    (refetch),
      .rsp      (rsp),
      .replay   (replay),
      .member   (member),
      .voteout  (voteout),
      .evt      (evt),
      .check    (check)
  );

  qtm_buf u_buf (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .halt_i   (halt),
      .port_cmp0(buf_cmp[0]),
      .port_cmp1(buf_cmp[1]),
      .port_cmp2(buf_cmp[2]),
      .port_tx0 (buf_tx[0]),
      .port_tx1 (buf_tx[1]),
      .port_rx  (buf_rx),
      .port_repl(buf_repl),
      .slot_rx  (slot_rx),
      .slot_acc (slot_acc),
      .slot_repl(slot_repl),
      .slot_tx0 (slot_tx0),
      .slot_tx1 (slot_tx1),
      .slot_cmp (slot_buf_cmp),
      .lend_i   (lend),
      .lend_slot_i(lend_slot),
      .lend_back_o(lend_back),
      .slot_short_o(),
      .evt      (buf_evt),
      .check    (buf_check)
  );

  // Idle write clients, or readers that take banks from one comparator port
  int contend_slice;
  logic [NumSlices-1:0] cmp_valid;
  logic [NumSlices-1:0] cmp_ready;
  logic [NumSlices-1:0][BufAddrWidth-1:0] cmp_addr;
  logic rx_valid;
  logic [BufAddrWidth-1:0] rx_addr;
  logic repl_valid;
  logic [BufAddrWidth-1:0] repl_addr;
  int unsigned contend_waits;
  int contend_word;
  bit contend_always;

  for (genvar s = 0; s < NumSlices; s++) begin : g_cmp_req
    assign cmp_valid[s] = buf_cmp[s].req_valid;
    assign cmp_ready[s] = buf_cmp[s].req_ready;
    assign cmp_addr[s]  = buf_cmp[s].req_addr;
  end

  // Keep rx on the bank of the port's sixth word, and send repl there as the port reaches it.
  // The bank's round-robin grant then goes to repl first. Each request is held until granted.
  always @(posedge clk) begin
    if (!rst_n || contend_slice < 0) begin
      rx_valid   <= 1'b0;
      rx_addr    <= '0;
      repl_valid <= 1'b0;
      repl_addr  <= '0;
    end else begin
      if (!rx_valid || buf_rx.req_ready) begin
        rx_valid <= 1'b1;
        rx_addr  <= {cmp_addr[contend_slice][BufAddrWidth-1:WordIndexWidth],
                     WordIndexWidth'(contend_word)};
      end
      if (!repl_valid || buf_repl.req_ready) begin
        repl_valid <= contend_always || (cmp_valid[contend_slice] &&
            (cmp_addr[contend_slice][WordIndexWidth-1:0] == WordIndexWidth'(contend_word - 1)));
        repl_addr <= {cmp_addr[contend_slice][BufAddrWidth-1:WordIndexWidth],
                      WordIndexWidth'(contend_word)};
      end
      if (cmp_valid[contend_slice] && !cmp_ready[contend_slice]) contend_waits <= contend_waits + 1;
    end
  end

  // Fill writes share the rx port with the contending reads
  bit fill_valid;
  logic [BufAddrWidth-1:0] fill_addr;

  assign buf_rx.req_valid = rx_valid || fill_valid;
  assign buf_rx.req_write = fill_valid;
  assign buf_rx.req_addr = fill_valid ? fill_addr : rx_addr;
  assign buf_rx.req_wdata = '0;
  assign buf_rx.req_wpar = '0;
  assign buf_repl.req_valid = repl_valid;
  assign buf_repl.req_write = 1'b0;
  assign buf_repl.req_addr = repl_addr;
  assign buf_repl.req_wdata = '0;
  assign buf_repl.req_wpar = '0;
  assign slot_rx.alloc_ready = 1'b0;
  assign slot_rx.free_valid = 1'b0;
  assign slot_rx.free_slot = '0;
  assign slot_acc.alloc_ready = 1'b0;
  assign slot_acc.free_valid = 1'b0;
  assign slot_acc.free_slot = '0;
  assign slot_repl.alloc_ready = 1'b0;
  // Replay slots come from the testbench's own allocator model below
  assign slot_buf_cmp.alloc_ready = 1'b0;
  assign slot_buf_cmp.free_valid = 1'b0;
  assign slot_buf_cmp.free_slot = '0;
  assign slot_repl.free_valid = 1'b0;
  assign slot_repl.free_slot = '0;
  assign slot_tx0.alloc_ready = 1'b0;
  assign slot_tx0.free_valid = 1'b0;
  assign slot_tx0.free_slot = '0;
  assign slot_tx1.alloc_ready = 1'b0;
  assign slot_tx1.free_valid = 1'b0;
  assign slot_tx1.free_slot = '0;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    $display("TEST FAILED tb_read_cmp");
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Membership model: a vote-out request takes effect one cycle later
  // ---------------------------------------------------------------------------

  logic [NumSlices-1:0] live_q;
  logic [NumSlices-1:0] probation_q;
  logic [NumSlices-1:0] kill;
  logic [NumSlices-1:0] wait_kill;
  logic [NumSlices-1:0] voted_mask;
  int unsigned voteout_count;
  bit halt_seen;

  assign member.live = live_q;
  assign member.probation = probation_q;
  assign member.joining = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      voted_mask <= '0;
      voteout_count <= 0;
      halt_seen <= 1'b0;
    end else begin
      live_q <= live_q & ~voteout.req & ~kill & ~error_kill & ~wait_kill;
      kill   <= '0;
      if (voteout.req != '0) begin
        voted_mask <= voted_mask | voteout.req;
        voteout_count <= voteout_count + 1;
        for (int s = 0; s < NumSlices; s++) begin
          if (voteout.req[s] && voteout.reason[s] != VO_MISCOMPARE)
            fail("vote-out reason is not miscompare");
        end
      end
      if (voteout.halt) halt_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slice memory: a common pattern with per-slice flipped bytes
  // ---------------------------------------------------------------------------

  int unsigned pattern_seed;
  byte unsigned flips[NumSlices][longint];

  function automatic byte unsigned common_byte(longint unsigned addr);
    longint unsigned h;
    h = (addr + 64'(pattern_seed)) * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58476D1CE4E5B9;
    return h[39:32];
  endfunction

  function automatic byte unsigned mem_byte(int s, longint unsigned addr);
    byte unsigned value;
    value = common_byte(addr);
    if (flips[s].exists(addr)) value = value ^ flips[s][addr];
    return value;
  endfunction

  // Flip one byte of a slice; distinct values keep two dissenters apart
  task automatic corrupt(int s, longint unsigned addr);
    flips[s][addr] = byte'(8'h11 << s) | 8'h01;
  endtask

  // ---------------------------------------------------------------------------
  // Slice port models: per-slice latency, R gaps and stalls, read timer
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int beats;
    int unsigned ready_at;
  } ar_rec_t;

  typedef struct {
    int slot;
    int generation;
    int beats;
  } fetch_rec_t;

  int unsigned timer_limit;
  int unsigned latency[NumSlices];
  int unsigned gap_pct[NumSlices];
  int unsigned ar_pct[NumSlices];
  int unsigned stall_at[NumSlices];
  int unsigned stall_cycles[NumSlices];
  int unsigned stall_until[NumSlices];
  int unsigned beats_taken[NumSlices];
  int unsigned timer[NumSlices];
  int unsigned max_timer[NumSlices];
  int unsigned held_cycles[NumSlices];
  ar_rec_t ar_q[NumSlices][$];
  int beat_index[NumSlices];
  fetch_rec_t fetch_log[NumSlices][$];
  int fetch_beat[NumSlices];
  int generation[NumSlots];
  int ref_of[NumSlots][int];

  logic [NumSlices-1:0] ar_valid;
  logic [NumSlices-1:0] ar_ready;
  logic [NumSlices-1:0][MemAddrWidth-1:0] ar_addr;
  logic [NumSlices-1:0][7:0] ar_len;
  logic [NumSlices-1:0] r_valid;
  logic [NumSlices-1:0] r_ready;
  logic [NumSlices-1:0] r_last;
  logic [NumSlices-1:0] r_err;
  logic [NumSlices-1:0] error_kill;
  int unsigned error_at[NumSlices];
  int unsigned error_beats;
  logic [NumSlices-1:0][MemDataWidth-1:0] r_data;
  logic [NumSlices-1:0] fetch_valid;
  logic [NumSlices-1:0] fetch_ready;
  logic [NumSlices-1:0][SlotWidth-1:0] fetch_slot;
  logic [NumSlices-1:0][MemAddrWidth-1:0] fetch_addr;
  logic [NumSlices-1:0][LenWidth-1:0] fetch_len;
  logic [NumSlices-1:0] fetch_busy;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign ar_valid[s] = memr[s].ar_valid;
    assign memr[s].ar_ready = ar_ready[s];
    assign ar_addr[s] = memr[s].ar_addr;
    assign ar_len[s] = memr[s].ar_len;
    assign memr[s].r_valid = r_valid[s];
    assign r_ready[s] = memr[s].r_ready;
    assign memr[s].r_data = r_data[s];
    assign memr[s].r_err = r_err[s];
    assign memr[s].r_last = r_last[s];
    assign fetch[s].valid = fetch_valid[s];
    assign fetch_ready[s] = fetch[s].ready;
    assign fetch[s].slot = fetch_slot[s];
    assign fetch[s].addr = fetch_addr[s];
    assign fetch[s].len = fetch_len[s];
    assign fetch_busy[s] = fetch[s].busy;
  end

  function automatic logic [MemDataWidth-1:0] beat_data(int s, longint unsigned addr);
    logic [MemDataWidth-1:0] data;
    for (int i = 0; i < MemStrbWidth; i++) data[8*i+:8] = mem_byte(s, addr + longint'(i));
    return data;
  endfunction

  int unsigned r_count[NumSlices];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSlices; s++) begin
        ar_q[s].delete();
        fetch_log[s].delete();
        beat_index[s] = 0;
        fetch_beat[s] = 0;
        timer[s] = 0;
        beats_taken[s] = 0;
        r_count[s] = 0;
        stall_until[s] = 0;
      end
      ar_ready <= '0;
      r_valid <= '0;
      r_err <= '0;
      error_kill <= '0;
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        bit taken;
        taken = r_valid[s] && r_ready[s];

        // Record fetches in the order the slice returns them
        if (fetch_valid[s] && fetch_ready[s] && live_q[s]) begin
          fetch_rec_t rec;
          rec.slot = int'(fetch_slot[s]);
          rec.generation = generation[fetch_slot[s]];
          rec.beats = (int'(fetch_addr[s][4:0]) + int'(fetch_len[s]) + 31) / 32;
          fetch_log[s].push_back(rec);
        end

        // Accept reads; a slice that is not live drains without data
        if (ar_valid[s] && ar_ready[s] && live_q[s]) begin
          ar_rec_t rec;
          rec.addr = longint'(ar_addr[s]);
          rec.beats = int'(ar_len[s]) + 1;
          rec.ready_at = cycle + latency[s];
          ar_q[s].push_back(rec);
        end
        ar_ready[s] <= live_q[s] ? ($urandom_range(0, 99) < ar_pct[s]) : 1'b1;

        // Take the beat and find its slot
        if (taken) begin
          r_count[s]++;
          if (fetch_log[s].size() == 0) begin
            fail($sformatf("slice %0d beat taken with no fetch", s));
          end else begin
            fetch_rec_t rec;
            rec = fetch_log[s][0];
            if (fetch_beat[s] == 0 && !ref_of[rec.slot].exists(rec.generation))
              ref_of[rec.slot][rec.generation] = s;
            fetch_beat[s]++;
            if (fetch_beat[s] == rec.beats) begin
              void'(fetch_log[s].pop_front());
              fetch_beat[s] = 0;
            end
          end
          beat_index[s]++;
          if (beat_index[s] == ar_q[s][0].beats) begin
            void'(ar_q[s].pop_front());
            beat_index[s] = 0;
          end
          beats_taken[s]++;
          if (stall_at[s] != 0 && beats_taken[s] == stall_at[s]) begin
            stall_until[s] = cycle + stall_cycles[s];
            $display("cycle %0d: slice %0d stalls for %0d cycles after %0d beats", cycle, s,
                     stall_cycles[s], beats_taken[s]);
          end
        end
        if (r_valid[s] && !r_ready[s]) held_cycles[s]++;

        // The slice port votes its own slice out on an error beat
        error_kill[s] <= taken && r_err[s];
        if (taken && r_err[s]) error_beats++;

        // Present the next beat
        if (!live_q[s]) begin
          ar_q[s].delete();
          fetch_log[s].delete();
          beat_index[s] = 0;
          fetch_beat[s] = 0;
          r_valid[s] <= 1'b0;
        end else if (!r_valid[s] || taken) begin
          if (ar_q[s].size() != 0 && ar_q[s][0].ready_at <= cycle && cycle >= stall_until[s] &&
              $urandom_range(
                  0, 99
              ) >= gap_pct[s]) begin
            r_valid[s] <= 1'b1;
            r_data[s]  <= beat_data(s, ar_q[s][0].addr + longint'(32 * beat_index[s]));
            r_last[s]  <= (beat_index[s] == ar_q[s][0].beats - 1);
            r_err[s]   <= (error_at[s] != 0) && (beats_taken[s] + 1 == error_at[s]);
          end else begin
            r_valid[s] <= 1'b0;
          end
        end

        // The slice port's read timer pauses while the hub holds R
        if (taken || ar_q[s].size() == 0 || !live_q[s]) begin
          timer[s] = 0;
        end else if (!(r_valid[s] && !r_ready[s])) begin
          timer[s]++;
          if (timer[s] > max_timer[s]) max_timer[s] = timer[s];
          if (timer[s] == timer_limit) fail($sformatf("read timer of slice %0d expired", s));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Inbound order: opens and repeated fetches, handed to each live slice
  // ---------------------------------------------------------------------------

  typedef struct {
    int slot;
    longint unsigned addr;
    int len;
  } inbound_t;

  inbound_t inbound[$];
  int fetch_ptr[NumSlices];
  int unsigned refetch_count[NumSlots];
  int unsigned refetch_pct;
  int unsigned fetch_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid   <= '0;
      refetch.ready <= 1'b0;
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        if (fetch_valid[s] && fetch_ready[s]) begin
          fetch_ptr[s]++;
          fetch_valid[s] <= 1'b0;
        end
      end
      if (refetch.valid && refetch.ready) begin
        inbound_t entry;
        if (refetch.op.kind != INB_READ || !refetch.op.has_slot)
          fail("repeated fetch is not a read");
        entry.slot = int'(refetch.op.slot);
        entry.addr = longint'(refetch.op.addr);
        entry.len  = int'(refetch.op.len);
        refetch_count[entry.slot]++;
        generation[entry.slot]++;
        inbound.push_back(entry);
      end
      refetch.ready <= ($urandom_range(0, 99) < refetch_pct);
      for (int s = 0; s < NumSlices; s++) begin
        // Skip entries while the slice is not live; a writer of a voted-out slice stops
        if (!live_q[s]) begin
          fetch_valid[s] <= 1'b0;
          fetch_ptr[s] = inbound.size();
        end else if ((!fetch_valid[s] || fetch_ready[s]) &&
                     fetch_ptr[s] < inbound.size() &&
                     $urandom_range(
                0, 99
            ) < fetch_pct) begin
          inbound_t entry;
          entry = inbound[fetch_ptr[s]];
          fetch_valid[s] <= 1'b1;
          fetch_slot[s]  <= SlotWidth'(entry.slot);
          fetch_addr[s]  <= MemAddrWidth'(entry.addr);
          fetch_len[s]   <= LenWidth'(entry.len);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slots, opens and the expected release order
  // ---------------------------------------------------------------------------

  typedef struct {
    int slot;
    int node;
    int seq;
    int tag;
    int len;
    longint unsigned addr;
    int port;
  } read_t;

  bit slot_busy[NumSlots];
  read_t expect_order[NumPorts][$];
  read_t open_read[NumSlots];
  int expect_src[NumSlots];
  int unsigned released;
  int unsigned drained;
  int unsigned opened;

  function automatic int free_slot();
    int start;
    start = $urandom_range(0, NumSlots - 1);
    for (int i = 0; i < NumSlots; i++) begin
      if (!slot_busy[(start+i)%NumSlots]) return (start + i) % NumSlots;
    end
    return -1;
  endfunction

  task automatic open_slot(int slot, int len, longint unsigned addr, int port);
    read_t rec;
    inbound_t entry;
    rec.slot = slot;
    rec.node = $urandom_range(0, 255);
    rec.seq = $urandom_range(0, 65535);
    rec.tag = $urandom_range(0, 63);
    rec.len = len;
    rec.addr = addr;
    rec.port = port;
    slot_busy[slot] = 1'b1;
    open_read[slot] = rec;
    expect_src[slot] = -1;
    expect_order[port].push_back(rec);
    @(negedge clk);
    open.valid = 1'b1;
    open.slot  = SlotWidth'(slot);
    open.node  = NodeWidth'(rec.node);
    open.seq   = SeqWidth'(rec.seq);
    open.tag   = TagWidth'(rec.tag);
    open.len   = LenWidth'(len);
    open.addr  = MemAddrWidth'(addr);
    open.port  = 1'(port);
    entry.slot = slot;
    entry.addr = addr;
    entry.len  = len;
    generation[slot]++;
    inbound.push_back(entry);
    opened++;
    @(negedge clk);
    open.valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Transmitter model: release order, then drain and check the payload
  // ---------------------------------------------------------------------------

  typedef struct {
    int slot;
    int len;
    int src;
    longint unsigned addr;
    bit replay;
  } drain_t;

  drain_t drain_q[NumPorts][$];
  int unsigned rsp_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp.ready <= 1'b0;
      released  <= 0;
    end else begin
      if (rsp.valid && rsp.ready) begin
        int p;
        read_t want;
        drain_t job;
        p = int'(rsp.port);
        if (expect_order[p].size() == 0) begin
          fail($sformatf("unexpected release of slot %0d on port %0d", rsp.req.slot, p));
        end else begin
          want = expect_order[p].pop_front();
          if (int'(rsp.req.slot) != want.slot)
            fail($sformatf(
                 "port %0d released slot %0d ahead of slot %0d", p, rsp.req.slot, want.slot));
          if (rsp.req.ptype != PKT_READ_RSP || !rsp.req.has_slot || rsp.pio)
            fail("release is not a READ_RSP with a slot");
          if (int'(rsp.req.dst) != want.node || int'(rsp.req.len) != want.len ||
              int'(rsp.req.addr[15:0]) != want.seq || int'(rsp.req.addr[21:16]) != want.tag ||
              rsp.req.addr[31:22] != '0 || longint'(rsp.req.data[39:0]) != want.addr ||
              rsp.req.data[63:40] != '0)
            fail($sformatf("release fields of slot %0d differ", want.slot));
          job.slot = want.slot;
          job.len = want.len;
          job.addr = want.addr;
          job.replay = 1'b0;
          job.src = expect_src[want.slot];
          drain_q[p].push_back(job);
          released <= released + 1;
        end
      end
      rsp.ready <= ($urandom_range(0, 99) < rsp_pct);
    end
  end

  // Expected payload byte of a drained slot
  function automatic byte unsigned expected_byte(drain_t job, int k);
    int src;
    src = job.src;
    if (src < 0) begin
      if (!ref_of[job.slot].exists(generation[job.slot])) return common_byte(job.addr + k);
      src = ref_of[job.slot][generation[job.slot]];
    end
    return mem_byte(src, job.addr + longint'(k));
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : g_drain
    drain_t pending_q[$];
    int pending_word[$];

    // Issue one word request a cycle
    initial begin
      buf_tx[p].req_valid = 1'b0;
      buf_tx[p].req_write = 1'b0;
      buf_tx[p].req_wdata = '0;
      buf_tx[p].req_wpar  = '0;
      buf_tx[p].req_addr  = '0;
      forever begin
        @(negedge clk);
        if (rst_n && drain_q[p].size() != 0) begin
          drain_t job;
          int words;
          job   = drain_q[p].pop_front();
          words = (job.len + 31) / 32;
          for (int j = 0; j < words; j++) begin
            buf_tx[p].req_valid = 1'b1;
            buf_tx[p].req_addr  = {SlotWidth'(job.slot), WordIndexWidth'(j)};
            @(posedge clk);
            while (!buf_tx[p].req_ready) @(posedge clk);
            pending_q.push_back(job);
            pending_word.push_back(j);
            @(negedge clk);
            buf_tx[p].req_valid = 1'b0;
          end
        end
      end
    end

    // Check each word and free the slot at its last
    always @(posedge clk) begin
      if (rst_n && buf_tx[p].rsp_valid) begin
        drain_t job;
        int j;
        job = pending_q.pop_front();
        j   = pending_word.pop_front();
        if (buf_tx[p].rsp_rpar != byte_parity256(buf_tx[p].rsp_rdata))
          fail("byte parity of a drained word is wrong");
        for (int i = 0; i < 32; i++) begin
          int k;
          k = 32 * j + i;
          if (k < job.len && buf_tx[p].rsp_rdata[8*i+:8] != expected_byte(job, k)) begin
            fail($sformatf(
                 "slot %0d payload byte %0d is %h, expected %h",
                 job.slot,
                 k,
                 buf_tx[p].rsp_rdata[8*i+:8],
                 expected_byte(
                     job, k
                 )
                 ));
            break;
          end
        end
        if (j == (job.len + 31) / 32 - 1) begin
          slot_busy[job.slot] = 1'b0;
          drained++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Replays: slot offers on the comparator's slot port and answers
  // ---------------------------------------------------------------------------

  typedef struct {
    int port;
    int entry;
    int slot;
    bit err;
  } replay_done_t;

  replay_done_t replay_answers[$];
  int unsigned  slot_frees;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_cmp.alloc_valid <= 1'b0;
      slot_frees <= 0;
    end else begin
      if (slot_cmp.alloc_valid && slot_cmp.alloc_ready) begin
        if (slot_busy[slot_cmp.alloc_slot]) fail("replay took a busy slot");
        slot_busy[slot_cmp.alloc_slot]  = 1'b1;
        expect_src[slot_cmp.alloc_slot] = -1;
        generation[slot_cmp.alloc_slot]++;
        slot_cmp.alloc_valid <= 1'b0;
      end else if (!slot_cmp.alloc_valid) begin
        // Offer a slot only while the comparator asks for one, as the buffer's allocator does
        int found;
        found = free_slot();
        if (found >= 0 && slot_cmp.alloc_ready) begin
          slot_cmp.alloc_valid <= 1'b1;
          slot_cmp.alloc_slot  <= SlotWidth'(found);
        end
      end else if (!slot_cmp.alloc_ready) begin
        slot_cmp.alloc_valid <= 1'b0;
      end
      if (slot_cmp.free_valid) begin
        if (!slot_busy[slot_cmp.free_slot]) fail("comparator freed a free slot");
        slot_busy[slot_cmp.free_slot] = 1'b0;
        slot_frees <= slot_frees + 1;
      end
      if (replay.done_valid) begin
        replay_done_t answer;
        answer.port  = int'(replay.done_port);
        answer.entry = int'(replay.done_entry);
        answer.slot  = int'(replay.done_slot);
        answer.err   = replay.done_err;
        replay_answers.push_back(answer);
      end
    end
  end

  // Hold a slot on offer while its replay is being taken
  task automatic send_replay(int port, int entry, longint unsigned addr, int len);
    @(negedge clk);
    replay.req_valid = 1'b1;
    replay.req_port  = 1'(port);
    replay.req_entry = TxEntryWidth'(entry);
    replay.req_addr  = MemAddrWidth'(addr);
    replay.req_len   = LenWidth'(len);
    @(posedge clk);
    while (!replay.req_ready) @(posedge clk);
    @(negedge clk);
    replay.req_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Monitors: rails, fatal
  // ---------------------------------------------------------------------------

  bit rails_expected_bad;
  int unsigned rails_bad_cycles;
  int unsigned rails_first_bad;
  bit fatal_expected;
  bit fatal_seen;
  bit desc_event_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < ReadCmpRails; r++) begin
        if (check.rails[r] == 2'b00 || check.rails[r] == 2'b11) begin
          if (!rails_expected_bad) fail($sformatf("two-rail pair %0d is %b", r, check.rails[r]));
          if (rails_bad_cycles == 0) rails_first_bad = cycle;
          rails_bad_cycles++;
        end
      end
      if (check.fatal && !fatal_expected) fail("comparator raised fatal");
      if (check.fatal) fatal_seen = 1'b1;
      if (evt.evt.valid && (evt.evt.code == EVT_PARITY_FATAL) && evt.evt.info[4])
        desc_event_seen = 1'b1;
      if (buf_check.fatal) fail("buffer raised fatal");
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------

  function automatic longint unsigned rand_addr();
    return {8'($urandom_range(0, 255)), 32'($urandom())};
  endfunction

  task automatic restart(logic [NumSlices-1:0] live, logic [NumSlices-1:0] probation,
                         int unsigned reset_cycles = 4);
    rst_n = 1'b0;
    open.valid = 1'b0;
    replay.req_valid = 1'b0;
    live_q = live;
    probation_q = probation;
    contend_slice = -1;
    fill_valid = 1'b0;
    fill_addr = '0;
    contend_waits = 0;
    contend_word = 5;
    contend_always = 1'b0;
    kill_on_wait = 1'b0;
    leave_hits = 0;
    promote_waits = 0;
    kill = '0;
    inbound.delete();
    for (int s = 0; s < NumSlices; s++) begin
      fetch_ptr[s] = 0;
      latency[s] = 30;
      gap_pct[s] = 0;
      ar_pct[s] = 100;
      stall_at[s] = 0;
      stall_cycles[s] = 0;
      error_at[s] = 0;
      max_timer[s] = 0;
      held_cycles[s] = 0;
      flips[s].delete();
    end
    for (int x = 0; x < NumSlots; x++) begin
      slot_busy[x] = 1'b0;
      refetch_count[x] = 0;
      ref_of[x].delete();
      expect_src[x] = -1;
      generation[x] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      expect_order[p].delete();
      drain_q[p].delete();
    end
    replay_answers.delete();
    timer_limit = 1000;
    refetch_pct = 80;
    fetch_pct = 80;
    rsp_pct = 80;
    opened = 0;
    drained = 0;
    rails_expected_bad = 1'b0;
    rails_bad_cycles = 0;
    fatal_expected = 1'b0;
    fatal_seen = 1'b0;
    desc_event_seen = 1'b0;
    pattern_seed = $urandom();
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait until every opened read is drained, or a halt
  task automatic settle(int unsigned limit);
    int unsigned start;
    start = cycle;
    while (drained < opened && !halt_seen && cycle - start < limit) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // Run one read and compare the outcome with the specification's table
  task automatic one_read(string row, logic [NumSlices-1:0] live, logic [NumSlices-1:0] probation,
                          logic [NumSlices-1:0] dissent, int first, logic [NumSlices-1:0] want_vote,
                          bit want_halt, int want_refetch, bit want_release, int src);
    int slot;
    int len;
    longint unsigned addr;
    restart(live, probation);
    len  = $urandom_range(64, 512);
    addr = rand_addr();
    slot = free_slot();
    // A byte in the first word sets every dissenter apart
    for (int s = 0; s < NumSlices; s++) begin
      if (dissent[s]) corrupt(s, addr + longint'(s));
      latency[s] = (s == first) ? 20 : 60 + 10 * s;
    end
    open_slot(slot, len, addr, $urandom_range(0, 1));
    expect_src[slot] = src;
    settle(20000);
    if (ref_of[slot].exists(1) && ref_of[slot][1] != first)
      fail($sformatf("%s: slice %0d returned first, not %0d", row, ref_of[slot][1], first));
    if (voted_mask != want_vote)
      fail($sformatf("%s: voted out %b, expected %b", row, voted_mask, want_vote));
    if (halt_seen != want_halt)
      fail($sformatf("%s: halt %0d, expected %0d", row, halt_seen, want_halt));
    if (refetch_count[slot] != want_refetch)
      fail($sformatf(
           "%s: %0d repeated fetches, expected %0d", row, refetch_count[slot], want_refetch));
    if ((drained == 1) != want_release)
      fail($sformatf("%s: released %0d, expected %0d", row, drained, want_release));
    $display("cycle %0d: %s done: voted %b halt %0d refetches %0d released %0d", cycle, row,
             voted_mask, halt_seen, refetch_count[slot], drained);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_verdict();
    // TMR
    one_read("tmr all match", 3'b111, 3'b000, 3'b000, 0, 3'b000, 0, 0, 1, -1);
    one_read("tmr reference dissents", 3'b111, 3'b000, 3'b010, 1, 3'b010, 0, 1, 1, 0);
    one_read("tmr other dissents", 3'b111, 3'b000, 3'b100, 0, 3'b100, 0, 0, 1, 0);
    one_read("tmr all differ", 3'b111, 3'b000, 3'b111, 2, 3'b100, 1, 1, 0, -1);
    // DMR
    one_read("dmr match", 3'b011, 3'b000, 3'b000, 1, 3'b000, 0, 0, 1, -1);
    one_read("dmr probation on reference", 3'b101, 3'b001, 3'b001, 0, 3'b001, 0, 1, 1, 2);
    one_read("dmr probation on other", 3'b110, 3'b100, 3'b100, 1, 3'b100, 0, 0, 1, 1);
    one_read("dmr no probation", 3'b011, 3'b000, 3'b010, 0, 3'b000, 1, 0, 0, -1);
    one_read("dmr both probation", 3'b011, 3'b011, 3'b001, 0, 3'b000, 1, 0, 0, -1);
    // Simplex
    one_read("simplex", 3'b010, 3'b000, 3'b010, 1, 3'b000, 0, 0, 1, 1);
  endtask

  // Slice 2 dissents in its first word and other clients hold off its later words, so the miss
  // comes back while a buffer request waits for its grant
  task automatic contended_read(string row, logic [NumSlices-1:0] live,
                                logic [NumSlices-1:0] probation, int first, int src);
    int slot;
    longint unsigned addr;
    restart(live, probation);
    contend_slice = 2;
    addr = rand_addr();
    slot = free_slot();
    corrupt(2, addr + 2);
    for (int s = 0; s < NumSlices; s++) latency[s] = (s == first) ? 20 : (s == 2) ? 100 : 30;
    open_slot(slot, 512, addr, $urandom_range(0, 1));
    expect_src[slot] = src;
    settle(20000);
    if (contend_waits == 0) fail($sformatf("%s: no request of slice 2 waited for a bank", row));
    if (voted_mask != 3'b100) fail($sformatf("%s: voted out %b, expected 100", row, voted_mask));
    if (halt_seen) fail($sformatf("%s: halt", row));
    if (refetch_count[slot] != 0)
      fail($sformatf("%s: %0d repeated fetches, expected 0", row, refetch_count[slot]));
    if (drained != 1) fail($sformatf("%s: released %0d, expected 1", row, drained));
    $display("cycle %0d: %s done: slice 2 waited %0d cycles for banks, voted %b released %0d",
             cycle, row, contend_waits, voted_mask, drained);
  endtask

  // Take a slice out in the cycle its buffer request is refused: by a vote-out from another
  // unit, or by an R error beat taken while the request waits
  bit kill_on_wait;
  int kill_slice;
  int unsigned leave_hits;
  int unsigned promote_waits;

  always_comb begin
    wait_kill = '0;
    if (kill_on_wait && cmp_valid[kill_slice] && !cmp_ready[kill_slice] && live_q[kill_slice])
      wait_kill[kill_slice] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && wait_kill != '0) begin
      kill_on_wait <= 1'b0;
      leave_hits <= leave_hits + 1;
    end
    for (int s = 0; s < NumSlices; s++) begin
      if (rst_n && dut.promote[s] && !cmp_ready[s]) promote_waits <= promote_waits + 1;
    end
  end

  // One slice leaves while its compare or reference write waits for a bank
  task automatic leave_waiting(string row, int leaver, int first, bit by_error, ref int hits);
    int slot;
    int start;
    longint unsigned addr;
    restart(3'b111, 3'b000);
    contend_slice = leaver;
    kill_slice = leaver;
    addr = rand_addr() & ~64'h1f;
    slot = free_slot();
    for (int s = 0; s < NumSlices; s++) latency[s] = (s == first) ? 20 : 60;
    if (!by_error) kill_on_wait = 1'b1;
    open_slot(slot, 512, addr, $urandom_range(0, 1));
    expect_src[slot] = -1;
    if (by_error) begin
      // Raise the fetch's R error flag in a cycle in which the slice's request is refused. The
      // beats of a slot have all arrived by then, so the flag is forced instead of sent.
      start = cycle;
      @(negedge clk);
      while (!(cmp_valid[leaver] && !cmp_ready[leaver]) && cycle < start + 2000) @(negedge clk);
      if (cmp_valid[leaver] && !cmp_ready[leaver]) begin
        case (leaver)
          0: force dut.r_error[0] = 1'b1;
          1: force dut.r_error[1] = 1'b1;
          default: force dut.r_error[2] = 1'b1;
        endcase
        leave_hits++;
        @(posedge clk);
        #1;
        case (leaver)
          0: release dut.r_error[0];
          1: release dut.r_error[1];
          default: release dut.r_error[2];
        endcase
      end
    end
    settle(20000);
    kill_on_wait = 1'b0;
    hits += int'(leave_hits != 0);
    if (leave_hits != 0 && (by_error ? dut.live[leaver] : live_q[leaver]))
      fail($sformatf("%s: slice %0d still counted", row, leaver));
    if (voted_mask != '0 || halt_seen)
      fail($sformatf("%s: comparator voted out %b, halt %0d", row, voted_mask, halt_seen));
    if (refetch_count[slot] != 0)
      fail($sformatf("%s: %0d repeated fetches, expected 0", row, refetch_count[slot]));
    if (drained != 1) fail($sformatf("%s: released %0d, expected 1", row, drained));
    $display("cycle %0d: %s done: slice %0d left during %0d waits, released %0d", cycle, row,
             leaver, contend_waits, drained);
  endtask

  // Each case runs until its slice has left three times with a request waiting
  task automatic test_leave();
    string rows[4] = '{"compare waits, vote-out", "reference write waits, vote-out",
                       "compare waits, R error", "reference write waits, R error"};
    fill_buffer();
    for (int r = 0; r < 4; r++) begin
      int hits = 0;
      for (int i = 0; i < 12 && hits < 3; i++) begin
        leave_waiting(rows[r], (r % 2 == 0) ? 2 : 0, 0, r >= 2, hits);
      end
      $display("cycle %0d: %s: %0d departures with a request waiting", cycle, rows[r], hits);
      if (hits < 3) fail($sformatf("%s: only %0d departures met a waiting request", rows[r], hits));
    end
  endtask

  // The reference leaves while the others wait at its stored word, and the takeover write meets
  // a bank that another client holds
  task automatic test_promote_contend();
    fill_buffer();
    for (int i = 0; i < 6; i++) begin
      int slot;
      longint unsigned addr;
      restart(3'b111, 3'b000);
      addr = rand_addr() & ~64'hfff;
      for (int s = 0; s < NumSlices; s++) latency[s] = (s == 0) ? 20 : 40;
      stall_at[0] = 6;
      stall_cycles[0] = 600;
      contend_slice = 1;
      contend_word = 6;
      contend_always = 1'b1;
      slot = free_slot();
      open_slot(slot, 512, addr, 0);
      expect_src[slot] = 1;
      // Kill a cycle later each round, so that the takeover meets both phases of the bank's
      // grants to the two contending ports
      repeat (300 + i) @(posedge clk);
      kill[0] = 1'b1;
      settle(20000);
      if (voted_mask != '0 || halt_seen)
        fail($sformatf("promotion under contention: voted %b, halt %0d", voted_mask, halt_seen));
      if (refetch_count[slot] != 0)
        fail($sformatf("promotion under contention: %0d repeated fetches", refetch_count[slot]));
      if (drained != 1) fail("promotion under contention: slot not released");
      $display("cycle %0d: promotion under contention done: takeover waited %0d cycles", cycle,
               promote_waits);
    end
    if (promote_waits == 0) fail("promotion under contention: no takeover waited for a bank");
  endtask

  // Write every buffer word once before the contending clients read words that no slice has
  // written. An unwritten word is X in the simulator, which hides its ECC error, but random or
  // zero in Verilator, where it raises the buffer's fatal flag.
  task automatic fill_buffer();
    restart(3'b111, 3'b000);
    for (int a = 0; a < 2 ** BufAddrWidth; a++) begin
      @(negedge clk);
      fill_valid = 1'b1;
      fill_addr  = BufAddrWidth'(a);
      @(posedge clk);
      while (!buf_rx.req_ready) @(posedge clk);
    end
    @(negedge clk);
    fill_valid = 1'b0;
    repeat (10) @(posedge clk);
  endtask

  task automatic test_contend();
    fill_buffer();
    for (int i = 0; i < 6; i++) begin
      contended_read("tmr other dissents, banks contended", 3'b111, 3'b000, 0, 0);
      contended_read("dmr probation on other, banks contended", 3'b110, 3'b100, 1, 1);
    end
  endtask

  // The reference stalls mid-slot and is voted out by another unit
  task automatic ref_leaves(string row, logic [NumSlices-1:0] live, logic [NumSlices-1:0] probation,
                            logic [NumSlices-1:0] dissent, int first, int want_refetch, int src,
                            int victim = -1);
    int slot;
    longint unsigned addr;
    restart(live, probation);
    addr = rand_addr() & ~64'hfff;
    for (int s = 0; s < NumSlices; s++) begin
      if (dissent[s]) corrupt(s, addr + 5);
      latency[s] = (s == first) ? 20 : 40;
    end
    stall_at[first] = 6;
    stall_cycles[first] = 600;
    slot = free_slot();
    open_slot(slot, 512, addr, 0);
    expect_src[slot] = src;
    repeat (300) @(posedge clk);
    kill[(victim<0)?first : victim] = 1'b1;
    settle(20000);
    if (voted_mask != '0) fail($sformatf("%s: comparator voted out %b", row, voted_mask));
    if (halt_seen) fail($sformatf("%s: halt", row));
    if (refetch_count[slot] != want_refetch)
      fail($sformatf(
           "%s: %0d repeated fetches, expected %0d", row, refetch_count[slot], want_refetch));
    if (drained != 1) fail($sformatf("%s: slot not released", row));
    $display("cycle %0d: %s done: refetches %0d released %0d", cycle, row, refetch_count[slot],
             drained);
  endtask

  task automatic test_promote();
    int slot;
    longint unsigned addr;
    ref_leaves("tmr reference leaves", 3'b111, 3'b000, 3'b000, 0, 0, 1);
    ref_leaves("tmr other leaves", 3'b111, 3'b000, 3'b000, 0, 0, 0, 2);
    ref_leaves("dmr other leaves after a mismatch", 3'b011, 3'b000, 3'b010, 0, 0, 0, 1);
    ref_leaves("dmr reference leaves, survivor matched", 3'b011, 3'b000, 3'b000, 1, 0, 0);
    ref_leaves("dmr reference leaves, survivor mismatched", 3'b101, 3'b000, 3'b001, 2, 1, 0);
    // After the promotion, a mismatch settled by probation in DMR
    ref_leaves("tmr reference leaves again", 3'b111, 3'b100, 3'b000, 0, 0, 1);
    addr = 40'h12345000;
    corrupt(2, addr + 33);
    latency[1] = 20;
    latency[2] = 50;
    slot = free_slot();
    open_slot(slot, 128, addr, 1);
    expect_src[slot] = 1;
    settle(20000);
    if (voted_mask != 3'b100) fail($sformatf("probation after promotion: voted %b", voted_mask));
    if (drained != 2) fail("probation after promotion: slot not released");
    $display("cycle %0d: mismatch with probation after promotion done", cycle);
  endtask

  // Random shapes in TMR: unaligned addresses, 4 KB crossings, lengths 1 to 512
  task automatic test_shapes(int reads);
    int unsigned crossings;
    restart(3'b111, 3'b000);
    crossings = 0;
    for (int s = 0; s < NumSlices; s++) begin
      latency[s] = $urandom_range(10, 120);
      gap_pct[s] = $urandom_range(0, 40);
      ar_pct[s]  = $urandom_range(40, 100);
    end
    rsp_pct = 50;
    for (int i = 0; i < reads; i++) begin
      int slot;
      int len;
      longint unsigned addr;
      while (free_slot() < 0 || opened - drained >= 12) @(posedge clk);
      slot = free_slot();
      case (i % 4)
        0: len = (i < 8) ? 1 + i / 4 : $urandom_range(1, 512);
        1: len = $urandom_range(1, 40);
        2: len = 512;
        default: len = $urandom_range(480, 512);
      endcase
      if (i % 3 == 0) addr = (rand_addr() | 64'hfff) - longint'($urandom_range(0, 300));
      else addr = rand_addr();
      if ((addr % 4096) + longint'(len) > 4096) crossings++;
      open_slot(slot, len, addr, $urandom_range(0, 1));
      repeat ($urandom_range(0, 20)) @(posedge clk);
    end
    settle(200000);
    if (drained != opened) fail($sformatf("shapes: %0d of %0d drained", drained, opened));
    if (voted_mask != '0 || halt_seen) fail("shapes: vote-out or halt with agreeing slices");
    if (lend) fail("shapes: a slot still lent with no replay open");
    if (crossings == 0) fail("shapes: no read crossed a 4 KB boundary");
    $display("cycle %0d: shapes done: %0d reads, %0d across a 4 KB boundary", cycle, drained,
             crossings);
  endtask

  // Replays: majority, the one simplex copy, or an error response
  task automatic one_replay(string row, logic [NumSlices-1:0] live, logic [NumSlices-1:0] dissent,
                            bit want_err, int want_refetch);
    longint unsigned addr;
    int len;
    int majority;
    restart(live, 3'b000);
    addr = rand_addr();
    len = $urandom_range(1, 512);
    majority = -1;
    for (int s = NumSlices - 1; s >= 0; s--) begin
      if (live[s] && (!dissent[s] || $onehot(live))) majority = s;
    end
    for (int s = 0; s < NumSlices; s++) begin
      if (dissent[s]) corrupt(s, addr + longint'(len - 1));
      latency[s] = 20 + 15 * s;
    end
    send_replay(1, 17, addr, len);
    while (replay_answers.size() == 0 && cycle < Watchdog) @(posedge clk);
    repeat (10) @(posedge clk);
    if (replay_answers.size() != 1) begin
      fail($sformatf("%s: %0d replay answers", row, replay_answers.size()));
    end else begin
      replay_done_t answer;
      answer = replay_answers.pop_front();
      if (answer.port != 1 || answer.entry != 17)
        fail($sformatf("%s: answer names the wrong entry", row));
      if (answer.err != want_err)
        fail($sformatf("%s: error %0d, expected %0d", row, answer.err, want_err));
      if (refetch_count[answer.slot] != want_refetch)
        fail($sformatf(
             "%s: %0d fetches, expected %0d", row, refetch_count[answer.slot], want_refetch));
      if (!answer.err) begin
        drain_t job;
        job.slot = answer.slot;
        job.len = len;
        job.addr = addr;
        job.src = majority;
        job.replay = 1'b1;
        opened++;
        drain_q[0].push_back(job);
        settle(5000);
      end else if (slot_busy[answer.slot]) begin
        fail($sformatf("%s: slot of an error answer not freed", row));
      end
    end
    if (voted_mask != '0 || halt_seen) fail($sformatf("%s: replay voted out or halted", row));
    $display("cycle %0d: %s done", cycle, row);
  endtask

  // Every slot holds a decided response that is not released, and a replay arrives. It borrows
  // one of those slots, and the response is fetched again into it once the replay has drained.
  task automatic test_lend();
    int victims[2];
    int start;
    replay_done_t answer;
    drain_t job;
    longint unsigned addr;
    restart(3'b111, 3'b000);
    rsp_pct = 0;
    for (int i = 0; i < NumSlots; i++) open_slot(i, 64, rand_addr() & ~64'h1f, i % 2);
    start = cycle;
    while ((dut.holding != '0) && cycle < start + 20000) @(posedge clk);
    if (dut.holding != '0) fail("lend: responses not all decided");

    // Two replays in turn. The second arrives while the first victim's repeated fetch is held
    // at the output, so its own fetch waits with its descriptor already read.
    for (int r = 0; r < 2; r++) begin
      addr = rand_addr();
      if (r == 1) refetch_pct = 0;
      fork
        send_replay(1, 9 + r, addr, 100);
        if (r == 1) begin
          repeat (120) @(posedge clk);
          refetch_pct = 100;
        end
      join
      if (!lend) fail("lend: the replay did not borrow a slot");
      victims[r] = int'(lend_slot);
      while (replay_answers.size() == 0 && cycle < start + 40000) @(posedge clk);
      if (replay_answers.size() != 1) begin
        fail("lend: no answer to the replay");
        break;
      end
      answer = replay_answers.pop_front();
      if (answer.slot != victims[r] || answer.err || answer.port != 1 || answer.entry != 9 + r)
        fail($sformatf("lend: answer slot %0d err %0d port %0d entry %0d, borrowed slot %0d",
                       answer.slot, answer.err, answer.port, answer.entry, victims[r]));
      job.slot = victims[r];
      job.len = 100;
      job.addr = addr;
      job.src = 0;
      job.replay = 1'b1;
      opened++;
      drain_q[1].push_back(job);
      while (drained == r && cycle < start + 40000) @(posedge clk);
      // Return the slot as the buffer's allocator does when the transmitter frees it
      slot_busy[victims[r]] = 1'b1;
      @(negedge clk);
      tb_lend_back = 1'b1;
      @(negedge clk);
      tb_lend_back = 1'b0;
    end
    rsp_pct = 100;
    refetch_pct = 80;
    settle(40000);
    if (drained != opened) fail($sformatf("lend: %0d of %0d drained", drained, opened));
    for (int r = 0; r < 2; r++) begin
      if (refetch_count[victims[r]] < 2)
        fail($sformatf("lend: slot %0d fetched %0d times by repeated fetches, expected 2 or more",
                       victims[r], refetch_count[victims[r]]));
    end
    if (lend) fail("lend: a slot is still lent");
    if (voted_mask != '0 || halt_seen) fail("lend: vote-out or halt");
    $display("cycle %0d: lend done: slots %0d and %0d lent to replays and fetched again", cycle,
             victims[0], victims[1]);
  endtask

  task automatic test_replay();
    one_replay("replay all match", 3'b111, 3'b000, 0, 1);
    one_replay("replay one dissenter", 3'b111, 3'b100, 0, 1);
    one_replay("replay reference dissents", 3'b111, 3'b001, 0, 2);
    one_replay("replay all differ", 3'b111, 3'b111, 1, 2);
    one_replay("replay dmr mismatch", 3'b110, 3'b010, 1, 1);
    one_replay("replay simplex", 3'b001, 3'b001, 0, 1);
  endtask

  // The reference stalls twice in one read, each time shorter than the read timeout, while the
  // others wait on a held R channel for longer than the timeout in all
  task automatic test_stall();
    longint unsigned addr;
    restart(3'b111, 3'b000);
    timer_limit = 600;
    addr = (rand_addr() & ~64'hfff) | 64'h400;
    latency[0] = 20;
    latency[1] = 40;
    latency[2] = 45;
    stall_cycles[0] = 550;
    stall_at[0] = 4;
    for (int i = 0; i < 2; i++) open_slot(free_slot(), 512, addr + longint'(512 * i), i % 2);
    while (beats_taken[0] < 4) @(posedge clk);
    stall_at[0] = 8;
    settle(20000);
    if (drained != 2 || voted_mask != '0 || halt_seen) fail("stall: reads not released cleanly");
    if (held_cycles[1] < timer_limit || held_cycles[2] < timer_limit)
      fail($sformatf(
           "stall: waiting slices were held only %0d and %0d cycles", held_cycles[1], held_cycles[2]
           ));
    $display("cycle %0d: stall done: slices 1 and 2 held %0d and %0d cycles, longest timer %0d",
             cycle, held_cycles[1], held_cycles[2],
             max_timer[1] > max_timer[2] ? max_timer[1] : max_timer[2]);
  endtask

  // A dissenter voted out while many other slots are open
  task automatic test_mixed(int reads);
    restart(3'b111, 3'b000);
    for (int s = 0; s < NumSlices; s++) begin
      latency[s] = $urandom_range(20, 100);
      gap_pct[s] = $urandom_range(0, 30);
    end
    rsp_pct = 60;
    for (int i = 0; i < reads; i++) begin
      int slot;
      int len;
      longint unsigned addr;
      while (free_slot() < 0 || opened - drained >= 20) @(posedge clk);
      slot = free_slot();
      len  = $urandom_range(1, 512);
      addr = rand_addr();
      if (i == reads / 2) corrupt(2, addr + longint'(len - 1));
      open_slot(slot, len, addr, $urandom_range(0, 1));
      expect_src[slot] = 0;
    end
    settle(200000);
    if (drained != opened) fail($sformatf("mixed: %0d of %0d drained", drained, opened));
    if (voted_mask != 3'b100 || halt_seen)
      fail($sformatf("mixed: voted out %b, halt %0d", voted_mask, halt_seen));
    if (lend) fail("mixed: a slot still lent");
    $display("cycle %0d: mixed done: %0d reads, slice 2 voted out in mid-traffic", cycle, drained);
  endtask

  // An R error beat on a slice: its data is ignored and its slice port votes it out
  task automatic test_error();
    int slot;
    restart(3'b111, 3'b000);
    latency[0] = 20;
    latency[1] = 30;
    latency[2] = 40;
    error_at[0] = 3;
    error_beats = 0;
    slot = free_slot();
    open_slot(slot, 512, rand_addr() & ~64'h1f, 0);
    expect_src[slot] = 1;
    settle(20000);
    if (drained != 1 || voted_mask != '0 || halt_seen) fail("error: reference error not handled");
    if (live_q != 3'b110) fail($sformatf("error: live %b after the error beat", live_q));
    if (error_beats != 1) fail($sformatf("error: %0d error beats taken", error_beats));
    restart(3'b011, 3'b000);
    latency[0] = 20;
    latency[1] = 30;
    error_at[1] = 2;
    slot = free_slot();
    open_slot(slot, 100, rand_addr(), 1);
    expect_src[slot] = 0;
    settle(20000);
    if (drained != 1 || voted_mask != '0 || halt_seen) fail("error: dmr error not handled");
    $display("cycle %0d: error beats done", cycle);
  endtask

  // Flip one stored bit of a descriptor copy and wait for the parity fault
  task automatic desc_fault(string row, int copy);
    int slot;
    int unsigned start;
    longint unsigned addr;
    restart(3'b111, 3'b000);
    fatal_expected = 1'b1;
    rsp_pct = 0;
    refetch_pct = 0;
    addr = rand_addr();
    for (int s = 0; s < NumSlices; s++) latency[s] = 100 + 20 * s;
    // A dissenting reference makes the read fetch again, which reads the refetch copy
    if (copy == 1) corrupt(0, addr);
    if (copy == 2) begin
      // A replay is fetched through the inbound order before its verdict
      refetch_pct = 100;
      send_replay(0, 5, addr, 64);
    end else begin
      slot = free_slot();
      open_slot(slot, 64, addr, 0);
    end
    repeat (10) @(posedge clk);
    @(negedge clk);
    case (copy)
      0: begin
        dut.u_desc.u_release_ram.g_macros.g_row[0].g_col[0].u_tile.g_32x46.u_macro.mem[slot][3] ^= 1'b1;
      end
      1: begin
        dut.u_desc.u_refetch_ram.g_macros.g_row[0].g_col[0].u_tile.g_32x46.u_macro.mem[slot][3] ^= 1'b1;
      end
      default: dut.u_desc.done_parity_q = ~dut.u_desc.done_parity_q;
    endcase
    start = cycle;
    while (!fatal_seen && cycle - start < 5000) @(posedge clk);
    repeat (2) @(posedge clk);
    if (!fatal_seen) fail($sformatf("%s: no fatal error in %0d cycles", row, cycle - start));
    else if (!desc_event_seen) fail($sformatf("%s: fatal without the descriptor event", row));
    else $display("cycle %0d: %s: fatal after %0d cycles", cycle, row, cycle - start);
  endtask

  task automatic test_desc_parity();
    desc_fault("release copy", 0);
    desc_fault("refetch copy", 1);
    desc_fault("replay answer", 2);
    restart(3'b111, 3'b000);
  endtask

  // Force one copy of the duplicated logic and watch the rails
  task automatic test_rails();
    int slot;
    int unsigned forced_at;
    restart(3'b111, 3'b000);
    latency[0] = 20;
    slot = free_slot();
    open_slot(slot, 256, 40'h1000, 0);
    while (!dut.compare_read[1]) @(posedge clk);
    rails_expected_bad = 1'b1;
    @(negedge clk);
    force dut.u_compare_b.match_o = 3'b000;
    forced_at = cycle;
    repeat (3) @(posedge clk);

    // Release and judge at falling edges. The rails turn bad two cycles after the force, at the
    // edge where the monitor counts them, and the order of the two at one edge is not defined.
    @(negedge clk);
    release dut.u_compare_b.match_o;
    repeat (2) @(negedge clk);
    if (rails_bad_cycles == 0) fail("rails: forced compare copy not seen");
    else if (rails_first_bad - forced_at > 2)
      fail($sformatf("rails: compare disagreement seen %0d cycles late", rails_first_bad - forced_at
           ));
    $display("cycle %0d: compare copy forced at %0d, rails bad from %0d", cycle, forced_at,
             rails_first_bad);
    settle(20000);

    // Disagree on a verdict; the copies agree while no slot is decided
    restart(3'b111, 3'b000);
    slot = free_slot();
    force dut.u_verdict_b.decision_o.send = 1'b0;
    rails_expected_bad = 1'b1;
    open_slot(slot, 64, 40'h2000, 1);
    while (!dut.go) @(posedge clk);
    forced_at = cycle;
    repeat (3) @(posedge clk);
    release dut.u_verdict_b.decision_o.send;
    if (rails_bad_cycles == 0) fail("rails: forced verdict copy not seen");
    else if (rails_first_bad - forced_at > 2)
      fail($sformatf("rails: verdict disagreement seen %0d cycles late", rails_first_bad - forced_at
           ));
    $display("cycle %0d: verdict at %0d with one copy forced, rails bad from %0d", cycle,
             forced_at, rails_first_bad);
    settle(20000);
  endtask

  // Three slices stream 512-byte reads at a 200-cycle latency
  // With tail set, every read is 100 bytes at byte 8 of a word, so its tail fits in its last beat
  // and the slice's R channel, with a short latency, is what limits the rate
  task automatic test_stream(int reads, bit tail = 1'b0);
    int unsigned start_cycle;
    int unsigned start_beats[NumSlices];
    int unsigned window;
    real rate;
    restart(3'b111, 3'b000);
    for (int s = 0; s < NumSlices; s++) latency[s] = tail ? 20 : 200;
    rsp_pct = 100;
    refetch_pct = 100;
    fetch_pct = 100;
    for (int i = 0; i < reads; i++) begin
      int slot;
      while (free_slot() < 0) @(posedge clk);
      slot = free_slot();
      if (i == 64) begin
        start_cycle = cycle;
        for (int s = 0; s < NumSlices; s++) start_beats[s] = r_count[s];
      end
      if (tail) open_slot(slot, 100, (rand_addr() & ~64'hfff) + longint'(128 * $urandom_range(0, 31)) + 8, i % 2);
      else open_slot(slot, 512, (rand_addr() & ~64'hfff) + longint'(512 * $urandom_range(0, 7)), i % 2);
    end
    window = cycle - start_cycle;
    for (int s = 0; s < NumSlices; s++) begin
      rate = real'(r_count[s] - start_beats[s]) / real'(window);
      $display("stream: slice %0d accepted %0d R beats in %0d cycles, %0.3f beats per cycle", s,
               r_count[s] - start_beats[s], window, rate);
      if (rate < 0.94) fail($sformatf("stream: slice %0d R rate %0.3f below 0.94", s, rate));
    end
    settle(50000);
    if (drained != opened) fail($sformatf("stream: %0d of %0d drained", drained, opened));
    if (lend) fail("stream: a slot still lent with no replay open");
  endtask

  // First AR taken on slice 1 once watching starts
  bit first_ar_watch = 1'b0;
  bit first_ar_seen;
  longint unsigned first_ar_addr;

  always @(posedge clk) begin
    if (rst_n && first_ar_watch && !first_ar_seen && ar_valid[1] && ar_ready[1]) begin
      first_ar_seen = 1'b1;
      first_ar_addr = longint'(ar_addr[1]);
    end
  end

  // Open reads with slice 1 refusing AR, and wait until its AR has been held for 8 cycles
  task automatic hold_slice_ar(string row);
    int unsigned held;
    int unsigned start;
    restart(3'b111, 3'b000);
    ar_pct[1] = 0;
    for (int s = 0; s < NumSlices; s++) latency[s] = 20 + 10 * s;
    for (int i = 0; i < 3; i++) open_slot(free_slot(), $urandom_range(64, 512), rand_addr(), i % 2);
    held  = 0;
    start = cycle;
    while (held < 8 && cycle - start < 2000) begin
      @(posedge clk);
      held = (ar_valid[1] && !ar_ready[1]) ? held + 1 : 0;
    end
    if (held < 8) fail($sformatf("%s: slice 1 never held its AR", row));
  endtask

  // Fresh reads after the reset, with the first AR of slice 1 at the first read's address
  task automatic fresh_reads(string row);
    longint unsigned first_addr;
    first_ar_seen  = 1'b0;
    first_ar_watch = 1'b1;
    for (int i = 0; i < 6; i++) begin
      int len;
      longint unsigned addr;
      len  = $urandom_range(1, 512);
      addr = rand_addr();
      if (i == 0) first_addr = addr;
      open_slot(free_slot(), len, addr, $urandom_range(0, 1));
    end
    settle(20000);
    first_ar_watch = 1'b0;
    if (drained != opened) fail($sformatf("%s: %0d of %0d drained", row, drained, opened));
    if (voted_mask != '0 || halt_seen)
      fail($sformatf("%s: voted out %b, halt %0d", row, voted_mask, halt_seen));
    if (!first_ar_seen) fail($sformatf("%s: slice 1 took no AR after the reset", row));
    else if (first_ar_addr != (first_addr & ~64'h1f))
      fail($sformatf("%s: first AR of slice 1 at %h, expected %h", row, first_ar_addr,
                     first_addr & ~64'h1f));
    $display("cycle %0d: %s done: %0d fresh reads drained", cycle, row, drained);
  endtask

  // Reset while slice 1 holds an AR. With pin_gate set, AR is also forced low while the reset
  // is low, as the hub's slice ports show it, so the AR check must be off in reset.
  task automatic reset_held_ar(string row, int unsigned reset_cycles, bit pin_gate);
    hold_slice_ar(row);
    @(negedge clk);
    if (pin_gate) force memr[1].ar_valid = 1'b0;
    $display("cycle %0d: %s: reset for %0d cycles with slice 1 holding AR", cycle, row,
             reset_cycles);
    restart(3'b111, 3'b000, reset_cycles);
    if (pin_gate) release memr[1].ar_valid;
    fresh_reads(row);
  endtask

  task automatic test_reset_held_ar();
    reset_held_ar("one-cycle reset", 1, 1'b0);
    reset_held_ar("four-cycle reset", 4, 1'b0);
    reset_held_ar("one-cycle reset, AR low in reset", 1, 1'b1);
    reset_held_ar("four-cycle reset, AR low in reset", 4, 1'b1);
  endtask

  // Halt while slice 1 holds an AR, then reset, which ends the halt
  task automatic halt_held_ar(string row, int unsigned reset_cycles);
    int unsigned taken;
    hold_slice_ar(row);
    @(negedge clk);
    halt = 1'b1;
    $display("cycle %0d: %s: halt with slice 1 holding AR", cycle, row);

    // Check that no AR is taken from the second cycle of the halt
    repeat (2) @(posedge clk);
    ar_pct[1] = 100;
    taken = 0;
    repeat (40) begin
      @(posedge clk);
      for (int s = 0; s < NumSlices; s++) if (ar_valid[s] && ar_ready[s]) taken++;
    end
    if (taken != 0) fail($sformatf("%s: %0d ARs taken while halted", row, taken));
    @(negedge clk);
    halt = 1'b0;
    restart(3'b111, 3'b000, reset_cycles);
    fresh_reads(row);
  endtask

  task automatic test_halt_held_ar();
    halt_held_ar("halt, one-cycle reset", 1);
    halt_held_ar("halt, four-cycle reset", 4);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    cfg = '0;
    contend_slice = -1;
    fill_valid = 1'b0;
    contend_waits = 0;
    contend_word = 5;
    contend_always = 1'b0;
    kill_on_wait = 1'b0;
    leave_hits = 0;
    promote_waits = 0;
    cfg.enable = 1'b1;
    cfg.allow_simplex = 1'b1;
    open.valid = 1'b0;
    replay.req_valid = 1'b0;
    live_q = '0;
    probation_q = '0;
    kill = '0;
    for (int x = 0; x < NumSlots; x++) generation[x] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    $display("tb_read_cmp: test %s", test_name);
    if (test_name == "all" || test_name == "verdict") test_verdict();
    if (test_name == "all" || test_name == "promote") test_promote();
    if (test_name == "all" || test_name == "shapes") test_shapes(150);
    if (test_name == "all" || test_name == "replay") test_replay();
    if (test_name == "all" || test_name == "stall") test_stall();
    if (test_name == "all" || test_name == "rails") test_rails();
    if (test_name == "all" || test_name == "error") test_error();
    if (test_name == "all" || test_name == "mixed") test_mixed(120);
    if (test_name == "all" || test_name == "stream") test_stream(400);
    if (test_name == "all" || test_name == "stream_tail") test_stream(400, 1'b1);
    if (test_name == "all" || test_name == "desc_parity") test_desc_parity();
    if (test_name == "all" || test_name == "contend") test_contend();
    if (test_name == "all" || test_name == "leave") test_leave();
    if (test_name == "all" || test_name == "lend") test_lend();
    if (test_name == "all" || test_name == "promote_contend") test_promote_contend();
    if (test_name == "all" || test_name == "reset_held_ar") test_reset_held_ar();
    if (test_name == "all" || test_name == "halt_held_ar") test_halt_held_ar();
    if (!(test_name inside {"all", "verdict", "promote", "shapes", "replay", "stall", "rails",
                            "error", "mixed", "stream", "stream_tail", "desc_parity", "contend", "leave", "lend",
                            "promote_contend", "reset_held_ar", "halt_held_ar"}))
      fail($sformatf("no test named %s", test_name));
    if (errors == 0) $display("TEST PASSED tb_read_cmp");
    else $display("TEST FAILED tb_read_cmp: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $error("watchdog: %0d cycles, %0d opened, %0d drained", cycle, opened, drained);
      $display("TEST FAILED tb_read_cmp");
      $finish;
    end
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [73:0] control_bits;

  assign control_bits = {
      open.valid,
      fetch[0].valid,
      fetch[0].ready,
      fetch[1].valid,
      fetch[1].ready,
      fetch[2].valid,
      fetch[2].ready,
      memr[0].ar_valid,
      memr[0].ar_ready,
      memr[0].r_valid,
      memr[0].r_ready,
      memr[1].ar_valid,
      memr[1].ar_ready,
      memr[1].r_valid,
      memr[1].r_ready,
      memr[2].ar_valid,
      memr[2].ar_ready,
      memr[2].r_valid,
      memr[2].r_ready,
      buf_cmp[0].req_valid,
      buf_cmp[0].req_ready,
      buf_cmp[0].rsp_valid,
      buf_cmp[1].req_valid,
      buf_cmp[1].req_ready,
      buf_cmp[1].rsp_valid,
      buf_cmp[2].req_valid,
      buf_cmp[2].req_ready,
      buf_cmp[2].rsp_valid,
      buf_tx[0].req_valid,
      buf_tx[0].req_ready,
      buf_tx[0].rsp_valid,
      buf_tx[1].req_valid,
      buf_tx[1].req_ready,
      buf_tx[1].rsp_valid,
      buf_rx.req_valid,
      buf_rx.req_ready,
      buf_rx.rsp_valid,
      buf_repl.req_valid,
      buf_repl.req_ready,
      buf_repl.rsp_valid,
      slot_cmp.alloc_valid,
      slot_cmp.alloc_ready,
      slot_cmp.free_valid,
      slot_rx.alloc_valid,
      slot_rx.alloc_ready,
      slot_rx.free_valid,
      slot_acc.alloc_valid,
      slot_acc.alloc_ready,
      slot_acc.free_valid,
      slot_repl.alloc_valid,
      slot_repl.alloc_ready,
      slot_repl.free_valid,
      slot_tx0.alloc_valid,
      slot_tx0.alloc_ready,
      slot_tx0.free_valid,
      slot_tx1.alloc_valid,
      slot_tx1.alloc_ready,
      slot_tx1.free_valid,
      slot_buf_cmp.alloc_valid,
      slot_buf_cmp.alloc_ready,
      slot_buf_cmp.free_valid,
      refetch.valid,
      refetch.ready,
      rsp.valid,
      rsp.ready,
      rsp.done_valid,
      replay.req_valid,
      replay.req_ready,
      replay.done_valid,
      voteout.halt,
      evt.evt.valid,
      buf_evt.evt.valid,
      check.fatal,
      buf_check.fatal
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
