// Replicator testbench

module tb_qtm_replicator;
  import qtm_pkg::*;

  localparam int unsigned Watchdog = 600000;
  localparam int unsigned Latency = BufReadLatency;
  localparam int QueueDepthTb = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic halt = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = !clk;

  qtm_inb_op_if refetch_op ();
  qtm_inb_op_if acc_op ();
  qtm_buf_if buf_port ();
  qtm_slot_if slot ();
  qtm_memw_if memw[NumSlices] ();
  qtm_rdval_if rdval[NumSlices] ();
  qtm_fetch_if fetch[NumSlices] ();
  qtm_ring_if ring ();
  qtm_member_if member ();
  qtm_voteout_if voteout ();
  qtm_evt_if evt ();
  qtm_check_if check ();

  qtm_replicator dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cfg_i     (cfg),
      .halt_i    (halt),
      .refetch_op(refetch_op),
      .acc_op    (acc_op),
      .buf_port  (buf_port),
      .slot      (slot),
      .memw0     (memw[0]),
      .memw1     (memw[1]),
      .memw2     (memw[2]),
      .rdval0    (rdval[0]),
      .rdval1    (rdval[1]),
      .rdval2    (rdval[2]),
      .fetch0    (fetch[0]),
      .fetch1    (fetch[1]),
      .fetch2    (fetch[2]),
      .ring      (ring),
      .member    (member),
      .voteout   (voteout),
      .evt       (evt),
      .check     (check)
  );

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    $display("TEST FAILED tb_qtm_replicator");
  endtask

  // ---------------------------------------------------------------------------
  // Expected op stream
  // ---------------------------------------------------------------------------

  typedef struct {
    inb_op_t op;
    byte unsigned payload[];
    int bursts;
    bit dest[NumSlices];
  } op_rec_t;

  op_rec_t ops[int];  // by acceptance sequence number
  int unsigned next_seq = 0;
  int unsigned retired = 0;

  // Beats of an op at its slice address
  function automatic int beats_of(inb_op_t op);
    return (int'(op.addr[4:0]) + int'(op.len) + 31) / 32;
  endfunction

  function automatic int first_burst(inb_op_t op);
    int room;
    room = 128 - int'(op.addr[11:5]);
    return (beats_of(op) > room) ? room : beats_of(op);
  endfunction

  // ---------------------------------------------------------------------------
  // Shared buffer model
  // ---------------------------------------------------------------------------

  logic [255:0] buffer_words[NumSlots][WordsPerSlot];
  logic [BufAddrWidth-1:0] rsp_pipe[Latency];
  bit rsp_pipe_valid[Latency];
  int unsigned buf_reads = 0;
  int unsigned buf_busy_pct = 0;
  logic req_waiting = 1'b0;
  logic [BufAddrWidth-1:0] req_waiting_addr;
  int unsigned split_waits = 0;

  // Flip the parity of byte 0 in the next buffer response when armed
  bit corrupt_armed = 1'b0;
  bit corrupt_next;
  assign corrupt_next = corrupt_armed && rsp_pipe_valid[Latency-1];

  always @(posedge clk) begin
    if (corrupt_next) corrupt_armed <= 1'b0;
  end

  // Count waits while another writer wants a different word
  function automatic bit other_word_wanted();
    for (int s = 0; s < NumSlices; s++) begin
      if (dut.fetch_req[s] && dut.fetch_addr[s] != req_waiting_addr) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    // Check that a request waiting for its grant is held
    if (rst_n && req_waiting) begin
      if (!buf_port.req_valid || buf_port.req_write || buf_port.req_addr !== req_waiting_addr)
        fail($sformatf("buffer request for word %h changed before its grant", req_waiting_addr));
      if (other_word_wanted()) split_waits++;
    end
    req_waiting <= rst_n && buf_port.req_valid && !buf_port.req_ready;
    req_waiting_addr <= buf_port.req_addr;

    buf_port.req_ready <= ($urandom_range(0, 99) >= buf_busy_pct);
    for (int i = Latency - 1; i > 0; i--) begin
      rsp_pipe[i] <= rsp_pipe[i-1];
      rsp_pipe_valid[i] <= rsp_pipe_valid[i-1];
    end
    rsp_pipe_valid[0] <= rst_n && buf_port.req_valid && buf_port.req_ready;
    rsp_pipe[0] <= buf_port.req_addr;
    if (rst_n && buf_port.req_valid && buf_port.req_ready) begin
      buf_reads++;
      if (buf_port.req_write) fail("replicator wrote the buffer");
    end
  end

  // The response lands exactly the buffer latency after the request
  always_comb begin
    buf_port.rsp_valid = rsp_pipe_valid[Latency-1];
    buf_port.rsp_rdata = buffer_words[rsp_pipe[Latency-1][8:4]][rsp_pipe[Latency-1][3:0]];
    buf_port.rsp_rpar = byte_parity256(buf_port.rsp_rdata) ^ (corrupt_next ? 32'h1 : 32'h0);
    buf_port.rsp_corrected = 1'b0;
    buf_port.rsp_uncorrectable = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Slot allocator model
  // ---------------------------------------------------------------------------

  bit fatal_expected = 1'b0;
  int unsigned fatal_seen = 0;
  int unsigned parity_events = 0;

  int slot_owner[NumSlots];  // sequence number holding the slot, -1 when free
  int unsigned slots_freed = 0;

  initial begin
    foreach (slot_owner[i]) slot_owner[i] = -1;
  end

  function automatic int find_free_slot();
    int start;
    start = $urandom_range(0, NumSlots - 1);
    for (int i = 0; i < NumSlots; i++) begin
      if (slot_owner[(start+i)%NumSlots] < 0) return (start + i) % NumSlots;
    end
    return -1;
  endfunction

  // Offer a free slot and hold it until a write claims it, as the allocator does. The
  // replicator only frees slots, so it must never take an offer.
  int unsigned slot_offers = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot.alloc_valid <= 1'b0;
      slot.alloc_slot  <= '0;
    end else begin
      if (slot.alloc_valid && slot.alloc_ready)
        fail($sformatf("replicator took offered slot %0d", slot.alloc_slot));
      if (slot.alloc_valid) slot_offers++;
      if (!slot.alloc_valid || slot_owner[slot.alloc_slot] >= 0) begin
        int found;
        found = find_free_slot();
        slot.alloc_valid <= (found >= 0);
        if (found >= 0) slot.alloc_slot <= SlotWidth'(found);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Producers
  // ---------------------------------------------------------------------------

  inb_op_t acc_queue[$];
  inb_op_t refetch_queue[$];
  byte unsigned acc_payload[$][];
  int acc_gap = 2;
  int unsigned refetches_taken = 0;

  // Free queue entries as the producers see them
  function automatic int queue_free();
    return QueueDepthTb - int'(6'(dut.tail_q - dut.head_q)) - int'(dut.stage_valid_q);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_op.valid <= 1'b0;
      refetch_op.valid <= 1'b0;
    end else begin
      // Repeated fetches come first
      if (refetch_op.valid && refetch_op.ready) begin
        if (acc_op.valid && acc_op.ready)
          fail("a repeated fetch shared its cycle with another producer");
        accept_op(refetch_op.op, '{});
        void'(refetch_queue.pop_front());
        refetches_taken++;
      end
      if (!(refetch_op.valid && !refetch_op.ready)) begin
        refetch_op.valid <= refetch_queue.size() > 0 && $urandom_range(0, 1) == 0;
        if (refetch_queue.size() > 0) refetch_op.op <= refetch_queue[0];
      end
      // Record the order, with read values merged into the ordered stream
      if (acc_op.valid && acc_op.ready) begin
        accept_op(acc_op.op, acc_payload[0]);
        void'(acc_queue.pop_front());
        void'(acc_payload.pop_front());
      end
      if (!(acc_op.valid && !acc_op.ready)) begin
        acc_op.valid <= acc_queue.size() > 0 && $urandom_range(0, acc_gap) == 0;
        if (acc_queue.size() > 0) acc_op.op <= acc_queue[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice models
  // ---------------------------------------------------------------------------

  typedef struct {
    int seq;
    logic [39:0] addr;
    int beats;
    int first_beat;  // beat index of the op where this burst starts
    bit last;
  } burst_exp_t;

  burst_exp_t slice_exp[NumSlices][$];  // bursts not yet seen on AW
  burst_exp_t slice_w[NumSlices][$];  // bursts whose data is pending
  int unsigned w_bursts[NumSlices];  // bursts whose data is complete
  int slice_wbeat[NumSlices];
  int b_pending[NumSlices][$];  // due cycles of B
  burst_exp_t b_order[NumSlices][$];
  int rdval_exp[NumSlices][$];  // sequence numbers of read values
  int unsigned aw_seen[NumSlices];
  int unsigned b_seen[NumSlices];
  int unsigned beats_seen[NumSlices];
  int unsigned ops_done[NumSlices];
  int unsigned rdvals_seen[NumSlices];
  int completed_upto[NumSlices];  // every op below this has completed at the slice
  bit op_complete[NumSlices][int];
  int unsigned ready_pct[NumSlices];
  bit aw_after_w[NumSlices];  // take an address only after seeing W valid, as AXI allows
  int unsigned b_latency[NumSlices];
  bit live[NumSlices];
  bit stall_b[NumSlices];
  int read_exp[NumSlices][$];  // reads not yet handed over, in order
  int read_latency[NumSlices];  // cycles from a handover to its last R beat
  int busy_until[NumSlices];
  int unsigned fetch_ready_pct = 70;
  int unsigned reads_handed[NumSlices];
  int unsigned ring_expected[NumSlices];
  int unsigned ring_seen[NumSlices];
  int read_handed[int];  // slices that still owe the handover of a read

  // A joining slice is served from its writer's start, but takes no reads or read values
  bit joining[NumSlices];
  bit joined[NumSlices];

  logic [NumSlices-1:0] slice_aw_valid;
  assign slice_aw_valid = {memw[2].aw_valid, memw[1].aw_valid, memw[0].aw_valid};

  function automatic bit served(int s);
    return live[s] || joined[s];
  endfunction

  // A repeated fetch is never held back by a join start while the queue has room
  int unsigned refetch_join_takes = 0;

  always @(posedge clk) begin
    if (rst_n && dut.join_wait && refetch_op.valid) begin
      if (refetch_op.ready) refetch_join_takes++;
      else if (dut.room) fail("a repeated fetch waited at a join start");
    end
  end

  assign member.live = {live[2], live[1], live[0]};
  assign member.joining = {joining[2], joining[1], joining[0]};
  assign member.probation = '0;

  // Append an accepted op to every live slice's expectation
  task automatic accept_op(inb_op_t op, byte unsigned payload[]);
    op_rec_t rec;
    int seq;
    seq = next_seq++;
    rec.op = op;
    rec.payload = payload;
    rec.bursts = 0;
    for (int s = 0; s < NumSlices; s++) rec.dest[s] = served(s);
    if (op.kind != INB_RDVAL && op.has_slot) slot_owner[op.slot] = seq;
    if (op.kind == INB_READ) begin
      read_handed[seq] = 0;
      for (int s = 0; s < NumSlices; s++) begin
        if (live[s]) begin
          read_exp[s].push_back(seq);
          read_handed[seq]++;
        end else if (joined[s]) begin
          op_complete[s][seq] = 1;
        end
      end
      if (read_handed[seq] == 0) slot_owner[op.slot] = -1;
    end else if (op.kind == INB_RDVAL) begin
      // A hub that is not enabled hands no read values, the slice ports answer themselves
      for (int s = 0; s < NumSlices; s++) begin
        if (live[s] && cfg.enable) rdval_exp[s].push_back(seq);
        else if (served(s)) op_complete[s][seq] = 1;
      end
    end else begin
      int total;
      int first;
      total = beats_of(op);
      first = first_burst(op);
      rec.bursts = (first < total) ? 2 : 1;
      for (int s = 0; s < NumSlices; s++) if (served(s)) add_bursts(s, seq, op);
    end
    ops[seq] = rec;
  endtask

  // Expect the bursts of one write-type op on a slice
  function automatic void add_bursts(int s, int seq, inb_op_t op);
    int total = beats_of(op);
    int first = first_burst(op);
    slice_exp[s].push_back('{seq, {op.addr[39:5], 5'd0}, first, 0, first == total});
    slice_w[s].push_back('{seq, {op.addr[39:5], 5'd0}, first, 0, first == total});
    if (first < total) begin
      slice_exp[s].push_back('{seq, {op.addr[39:12] + 28'd1, 12'd0}, total - first, first, 1});
      slice_w[s].push_back('{seq, {op.addr[39:12] + 28'd1, 12'd0}, total - first, first, 1});
    end
  endfunction

  // Count bursts and completions seen by a slice for every op before seq
  function automatic bit all_before_complete(int s, int seq);
    for (int i = 0; i < seq; i++) begin
      if (ops.exists(i) && ops[i].dest[s] && served(s) && !op_complete[s].exists(i)) return 0;
    end
    return 1;
  endfunction

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    always @(posedge clk) begin
      if (!rst_n) begin
        memw[s].aw_ready <= 1'b0;
        memw[s].w_ready <= 1'b0;
        memw[s].b_valid <= 1'b0;
        memw[s].b_err <= 1'b0;
        rdval[s].ready <= 1'b0;
        fetch[s].ready <= 1'b0;
        fetch[s].busy <= 1'b0;
      end else begin
        memw[s].aw_ready <= ($urandom_range(0, 99) < ready_pct[s]) &&
            (!aw_after_w[s] || memw[s].w_valid);
        memw[s].w_ready  <= ($urandom_range(0, 99) < ready_pct[s]);
        rdval[s].ready   <= ($urandom_range(0, 1) == 0);

        if (!served(s) && (memw[s].aw_valid || memw[s].w_valid || rdval[s].valid))
          fail($sformatf("slice %0d driven after it left", s));

        // Address: the next burst in op order, after every fence it needs
        if (served(s) && memw[s].aw_valid && memw[s].aw_ready) begin
          burst_exp_t e;
          aw_seen[s]++;
          if (slice_exp[s].size() == 0) fail($sformatf("slice %0d: unexpected burst", s));
          else begin
            e = slice_exp[s].pop_front();
            if (memw[s].aw_addr !== e.addr || int'(memw[s].aw_len) != e.beats - 1)
              fail($sformatf(
                   "slice %0d op %0d: burst %h+%0d, expected %h+%0d",
                   s,
                   e.seq,
                   memw[s].aw_addr,
                   memw[s].aw_len + 1,
                   e.addr,
                   e.beats
                   ));
            if ((ops[e.seq].op.kind == INB_IRQ || ops[e.seq].op.kind == INB_EVENT) &&
                e.first_beat == 0 && !all_before_complete(
                    s, e.seq
                ))
              fail($sformatf(
                   "slice %0d: entry %0d written before earlier writes completed", s, e.seq));
            if (read_exp[s].size() != 0 && read_exp[s][0] < e.seq)
              fail($sformatf("slice %0d: op %0d passed read %0d", s, e.seq, read_exp[s][0]));
            if (fetch[s].busy)
              fail($sformatf("slice %0d: op %0d started while a read was busy", s, e.seq));
            for (int i = 0; i < rdval_exp[s].size(); i++) begin
              if (rdval_exp[s][i] < e.seq)
                fail($sformatf("slice %0d: op %0d passed read value %0d", s, e.seq, rdval_exp[s][i]
                     ));
            end
          end
        end

        // Data: strobes and bytes from the reference alignment
        if (served(s) && memw[s].w_valid && memw[s].w_ready) begin
          beats_seen[s]++;
          if (slice_w[s].size() == 0) fail($sformatf("slice %0d: data with no op", s));
          else begin
            burst_exp_t e;
            op_rec_t rec;
            int k;
            int r;
            e   = slice_w[s][0];
            rec = ops[e.seq];
            k   = e.first_beat + slice_wbeat[s];
            r   = int'(rec.op.addr[4:0]);
            for (int b = 0; b < 32; b++) begin
              int p;
              bit on;
              byte unsigned value;
              p  = 32 * k + b - r;
              on = (p >= 0) && (p < int'(rec.op.len));
              if (memw[s].w_strb[b] !== on) begin
                fail($sformatf("slice %0d op %0d beat %0d: strobe of byte %0d", s, e.seq, k, b));
                break;
              end
              if (on) begin
                value = rec.op.has_slot ? rec.payload[p] : rec.op.data[8*p+:8];
                if (memw[s].w_data[8*b+:8] !== value) begin
                  fail($sformatf(
                       "slice %0d op %0d beat %0d: byte %0d is %h, expected %h",
                       s,
                       e.seq,
                       k,
                       b,
                       memw[s].w_data[8*b+:8],
                       value
                       ));
                  break;
                end
              end
            end
            if (memw[s].w_last !== (slice_wbeat[s] == e.beats - 1))
              fail($sformatf("slice %0d: last flag", s));
            if (slice_wbeat[s] == e.beats - 1) begin
              slice_wbeat[s] = 0;
              b_order[s].push_back(slice_w[s].pop_front());
              b_pending[s].push_back(cycle + b_latency[s]);
              w_bursts[s]++;
            end else begin
              slice_wbeat[s]++;
            end
          end
        end

        // Write response after the slice's own latency
        if (memw[s].b_valid && memw[s].b_ready) begin
          burst_exp_t e;
          memw[s].b_valid <= 1'b0;
          b_seen[s]++;
          if (b_order[s].size() > 0) e = b_order[s].pop_front();
          if (served(s) && e.last) begin
            op_complete[s][e.seq] = 1;
            ops_done[s]++;
            if (ops[e.seq].op.kind inside {INB_IRQ, INB_EVENT}) ring_expected[s]++;
          end
        end else if (!memw[s].b_valid && b_pending[s].size() > 0 && b_pending[s][0] <= cycle &&
                     !stall_b[s] && aw_seen[s] > b_seen[s]) begin
          void'(b_pending[s].pop_front());
          memw[s].b_valid <= 1'b1;
        end

        // Reads: in order, after every earlier op completed, then busy until the last R beat
        fetch[s].ready <= ($urandom_range(0, 99) < fetch_ready_pct);
        fetch[s].busy  <= (cycle + 1 < busy_until[s]);
        if (served(s) && fetch[s].valid && fetch[s].ready) begin
          int seq;
          reads_handed[s]++;
          if (memw[s].aw_valid || memw[s].w_valid)
            fail($sformatf("slice %0d: write presented in the cycle of a read handover", s));
          if (read_exp[s].size() == 0) fail($sformatf("slice %0d: unexpected read", s));
          else begin
            seq = read_exp[s].pop_front();
            if (fetch[s].slot !== ops[seq].op.slot || fetch[s].addr !== ops[seq].op.addr ||
                fetch[s].len !== ops[seq].op.len)
              fail($sformatf("slice %0d: read %0d fields", s, seq));
            if (!all_before_complete(s, seq))
              fail($sformatf("slice %0d: read %0d overtook a write", s, seq));
            op_complete[s][seq] = 1;
            busy_until[s] = cycle + 1 + read_latency[s];
            fetch[s].busy <= 1'b1;
            read_handed[seq]--;
            // The comparator frees the slot once every slice has the read
            if (read_handed[seq] == 0) slot_owner[ops[seq].op.slot] = -1;
          end
        end
        if (ring.done[s]) begin
          ring_seen[s]++;
          if (!served(s)) fail($sformatf("ring entry done on slice %0d after it left", s));
          if (ring_seen[s] > ring_expected[s])
            fail($sformatf("slice %0d: ring entry done before its B", s));
        end

        // Read values: in order, after every earlier op completed
        if (served(s) && rdval[s].valid && rdval[s].ready) begin
          int seq;
          rdvals_seen[s]++;
          if (rdval_exp[s].size() == 0) fail($sformatf("slice %0d: unexpected read value", s));
          else begin
            seq = rdval_exp[s].pop_front();
            if (rdval[s].data !== ops[seq].op.data[63:0] || rdval[s].err !== ops[seq].op.err)
              fail($sformatf("slice %0d: read value %0d", s, seq));
            if (!all_before_complete(s, seq))
              fail($sformatf("slice %0d: read value %0d overtook a write", s, seq));
            op_complete[s][seq] = 1;
          end
        end
      end
    end
  end

  // Slot release only after every live destination completed the op
  always @(posedge clk) begin
    if (rst_n && slot.free_valid && $isunknown(slot.free_slot)) begin
      fail("freed slot number is unknown");
    end else if (rst_n && slot.free_valid) begin
      int seq;
      seq = slot_owner[slot.free_slot];
      slots_freed++;
      if (seq < 0) fail($sformatf("slot %0d freed twice", slot.free_slot));
      else begin
        for (int s = 0; s < NumSlices; s++) begin
          if (ops[seq].dest[s] && served(s) && !op_complete[s].exists(seq))
            fail($sformatf("slot of op %0d freed before slice %0d completed it", seq, s));
        end
        slot_owner[slot.free_slot] = -1;
      end
    end
    if (rst_n && check.fatal && !fatal_expected) fail("fatal check raised");
    if (rst_n && check.fatal) fatal_seen++;
    if (rst_n && evt.evt.valid && evt.evt.code == EVT_PARITY_FATAL) parity_events++;
    if (rst_n && voteout.req != 0) fail("replicator asked for a vote-out");
  end

  // ---------------------------------------------------------------------------
  // Op generation
  // ---------------------------------------------------------------------------

  int unsigned page_cross = 0;
  int unsigned rdvals_sent = 0;

  // Queue one remote read on acceptance or as a repeated fetch, with a slot of its own
  task automatic send_read(int len, logic [39:0] addr, bit repeated = 1'b0);
    inb_op_t op;
    int found;
    op = '0;
    op.kind = INB_READ;
    op.addr = addr;
    op.len = LenWidth'(len);
    op.has_slot = 1'b1;
    found = find_free_slot();
    while (found < 0) begin
      @(posedge clk);
      found = find_free_slot();
    end
    op.slot = SlotWidth'(found);
    slot_owner[found] = int'(next_seq + acc_queue.size()) + 200000;
    if (repeated) refetch_queue.push_back(op);
    else begin
      acc_queue.push_back(op);
      acc_payload.push_back('{});
    end
  endtask

  // Queue one write-type op, waiting for a free slot when it needs one
  // Keep every payload of 16 bytes or less in the queue entry
  bit short_in_queue = 1'b0;

  task automatic send_write(inb_kind_e kind, int len, logic [39:0] addr);
    inb_op_t op;
    byte unsigned payload[];
    op = '0;
    op.kind = kind;
    op.addr = addr;
    op.len = LenWidth'(len);
    payload = new[len];
    foreach (payload[i]) payload[i] = 8'($urandom);
    if (len > 16 || ($urandom_range(0, 3) == 0 && !short_in_queue)) begin
      int found;
      found = find_free_slot();
      while (found < 0) begin
        @(posedge clk);
        found = find_free_slot();
      end
      op.has_slot = 1'b1;
      op.slot = SlotWidth'(found);
      slot_owner[found] = int'(next_seq + acc_queue.size()) + 100000;
      for (int w = 0; w < WordsPerSlot; w++) begin
        for (int b = 0; b < 32; b++) begin
          buffer_words[found][w][8*b+:8] = (32 * w + b < len) ? payload[32*w+b] : 8'($urandom);
        end
      end
    end else begin
      for (int b = 0; b < 16; b++) op.data[8*b+:8] = (b < len) ? payload[b] : 8'($urandom);
    end
    if ((int'(addr[11:0]) + len) > 4096) page_cross++;
    acc_queue.push_back(op);
    acc_payload.push_back(payload);
  endtask

  task automatic send_rdval();
    inb_op_t op;
    op = '0;
    op.kind = INB_RDVAL;
    op.data = {64'd0, $urandom, $urandom};
    op.err = ($urandom_range(0, 7) == 0);
    acc_queue.push_back(op);
    acc_payload.push_back('{});
    rdvals_sent++;
  endtask

  function automatic logic [39:0] near_page(int len);
    logic [39:0] base;
    base = {$urandom, $urandom} & 40'hff_ffff_f000;
    return base - 40'($urandom_range(0, len + 40)) + 40'd4096;
  endfunction

  int read_pct = 0;

  task automatic random_ops(int count, int rdval_pct);
    for (int i = 0; i < count; i++) begin
      int pick;
      int len;
      pick = $urandom_range(0, 99);
      len  = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 16) : $urandom_range(1, 512);
      if (pick < rdval_pct) send_rdval();
      else if (pick < rdval_pct + read_pct) send_read(len, {$urandom, $urandom}, (pick % 4) == 0);
      else if (pick < rdval_pct + read_pct + 5)
        send_write(INB_IRQ, 16, {$urandom, $urandom} & ~40'hf);
      else if (pick < rdval_pct + read_pct + 8)
        send_write(INB_EVENT, 16, {$urandom, $urandom} & ~40'hf);
      else if (pick < rdval_pct + read_pct + 10)
        send_write(INB_REFLECT, 128, {$urandom, $urandom} & ~40'h7f);
      else if (pick < rdval_pct + read_pct + 50) send_write(INB_WRITE, len, near_page(len));
      else send_write(INB_WRITE, len, {$urandom, $urandom});
      while (acc_queue.size() + refetch_queue.size() > 6) @(posedge clk);
    end
  endtask

  task automatic wait_idle(int limit);
    int guard;
    guard = 0;
    while ((acc_queue.size() != 0 || refetch_queue.size() != 0 ||
            dut.head_q != dut.tail_q ||
            dut.stage_valid_q) && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= limit) fail("replicator did not drain");
  endtask

  task automatic check_slices_done();
    for (int s = 0; s < NumSlices; s++) begin
      if (served(s) && ring_seen[s] != ring_expected[s])
        fail($sformatf(
             "slice %0d: %0d ring entries done, %0d expected", s, ring_seen[s], ring_expected[s]));
      if (served(
              s
          ) && (slice_exp[s].size() != 0 || slice_w[s].size() != 0 || b_order[s].size() != 0 ||
                rdval_exp[s].size() != 0 || read_exp[s].size() != 0))
        fail($sformatf(
             "slice %0d left with work: %0d %0d %0d %0d",
             s,
             slice_exp[s].size(),
             slice_w[s].size(),
             b_order[s].size(),
             rdval_exp[s].size()
             ));
    end
  endtask

  // Show the op sequence checker one wrong write address on slice 1. Only the checker's own
  // input is forced, so the slices and the testbench's scoreboard see correct traffic.
  // The whole address port is forced from this module variable, because a Verilator build
  // forces an input port only as a whole and not from a task's variable.
  logic [MemAddrWidth-1:0] seen_address;

  task automatic inject_address_seen();
    bit forced;
    $display("tb_qtm_replicator: fault injection, the op sequence checker sees a wrong address");
    forced = 1'b0;
    acc_gap = 0;
    for (int n = 0; n < 6; n++) send_write(INB_WRITE, 64, 40'h12_3456_7000 + 40'(n * 64));
    while (!forced && cycle < 20000) begin
      @(negedge clk);
      if (memw[1].aw_valid && memw[1].aw_ready && dut.u_proof_checker.address_count_q[1] >= 2) begin
        seen_address = memw[1].aw_addr ^ 40'h1000;
        force dut.u_proof_checker.aw_addr = {memw[2].aw_addr, seen_address, memw[0].aw_addr};
        @(negedge clk);
        release dut.u_proof_checker.aw_addr;
        forced = 1'b1;
      end
    end
    if (!forced) fail("slice 1 took no third write address");
    wait_idle(20000);
    check_slices_done();
    if (errors == 0) $display("TEST PASSED tb_qtm_replicator");
    else $display("TEST FAILED tb_qtm_replicator: %0d errors", errors);
  endtask

  // Upset the plan state of slice 0 so that the beats stay right and only one check can see it:
  // the parity bit of the plan at the head, the payload parity of a held short write, the
  // position and parity of the plan at the head together (a stale entry with good parity), or
  // the data walker's pointer for a few cycles while the writer is idle
  typedef enum {
    UPSET_PLAN,
    UPSET_PAYLOAD,
    UPSET_STALE,
    UPSET_WALKER
  } upset_e;

  localparam int ParityBit = $bits(qtm_repl_pkg::beat_plan_t);
  localparam int PositionBit = ParityBit - 1;

  task automatic inject_upset(upset_e kind);
    int guard;
    int head;
    $display("tb_qtm_replicator: fault injection, %s upset in slice 0's writer", kind.name());
    fatal_expected = 1'b1;
    fatal_seen = 0;
    parity_events = 0;
    if (kind == UPSET_WALKER) begin
      repeat (10) @(posedge clk);
      @(negedge clk);
      dut.g_writer[0].u_writer.w_ptr_q[0] ^= 1'b1;
      repeat (4) @(negedge clk);
      dut.g_writer[0].u_writer.w_ptr_q[0] ^= 1'b1;
      random_ops(20, 10);
    end else begin
      ready_pct[0] = 0;
      short_in_queue = 1'b1;
      for (int n = 0; n < 3; n++) begin
        if (kind == UPSET_PAYLOAD) send_write(INB_WRITE, 16, 40'h12_3456_8018 + 40'(n * 64));
        else send_write(INB_WRITE, 64, 40'h12_3456_8000 + 40'(n * 64));
      end
      guard = 0;
      while (!(dut.g_writer[0].u_writer.plan_valid && dut.g_writer[0].u_writer.w_valid_q) &&
             guard < 2000) begin
        @(negedge clk);
        guard++;
      end
      if (guard >= 2000) fail("slice 0's plan queue never held a write");
      head = int'(dut.g_writer[0].u_writer.u_plans.read_ptr_q);
      case (kind)
        UPSET_PAYLOAD: begin
          if (!dut.g_writer[0].u_writer.plan.has_data) fail("the held write has no short payload");
          head = int'(dut.g_writer[0].u_writer.plan.data_index);
          dut.data_parity_mem[head] ^= 1'b1;
        end
        UPSET_STALE: begin
          dut.g_writer[0].u_writer.u_plans.g_flops.mem[head][PositionBit] ^= 1'b1;
          dut.g_writer[0].u_writer.u_plans.g_flops.mem[head][ParityBit] ^= 1'b1;
        end
        default: dut.g_writer[0].u_writer.u_plans.g_flops.mem[head][ParityBit] ^= 1'b1;
      endcase
      repeat (20) @(posedge clk);
      ready_pct[0] = 100;
    end
    wait_idle(20000);
    repeat (5) @(posedge clk);
    $display("tb_qtm_replicator: fatal for %0d cycles, %0d parity events", fatal_seen,
             parity_events);
    if (fatal_seen == 0 || parity_events == 0) fail("upset not flagged");
    check_slices_done();
    if (errors == 0) $display("TEST PASSED tb_qtm_replicator");
    else $display("TEST FAILED tb_qtm_replicator: %0d errors", errors);
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    for (int s = 0; s < NumSlices; s++) begin
      live[s] = 1'b1;
      ready_pct[s] = 100;
      aw_after_w[s] = 1'b0;
      b_latency[s] = 10;
      slice_wbeat[s] = 0;
      stall_b[s] = 0;
      read_latency[s] = 30;
      busy_until[s] = 0;
    end
    refetch_op.op = '0;
    acc_op.op = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Fault injection runs alone
    if ($test$plusargs("fault=address_seen")) begin
      inject_address_seen();
      $finish;
    end
    if ($test$plusargs("fault=plan_upset")) begin
      inject_upset(UPSET_PLAN);
      $finish;
    end
    if ($test$plusargs("fault=payload_upset")) begin
      inject_upset(UPSET_PAYLOAD);
      $finish;
    end
    if ($test$plusargs("fault=plan_stale")) begin
      inject_upset(UPSET_STALE);
      $finish;
    end
    if ($test$plusargs("fault=walker_upset")) begin
      inject_upset(UPSET_WALKER);
      $finish;
    end

    // Every length at every alignment across a 4 KB boundary
    $display("tb_qtm_replicator: lengths 1..512 at every alignment across 4 KB");
    acc_gap = 0;
    for (int len = 1; len <= 512; len = (len == 482) ? 512 : len + ((len < 40) ? 1 : 37)) begin
      for (int offset = 0; offset < 32; offset += (len < 40) ? 7 : 1) begin
        send_write(INB_WRITE, len, 40'h12_3456_7000 - 40'(len / 2) + 40'(offset));
        while (acc_queue.size() > 4) @(posedge clk);
      end
    end
    wait_idle(200000);
    check_slices_done();
    $display("tb_qtm_replicator: %0d ops, %0d across a page, %0d buffer reads", next_seq,
             page_cross, buf_reads);

    // Throughput with every slice ready
    // A slice may hold AW ready until it sees W valid, so no write's data waits for its address
    $display("tb_qtm_replicator: addresses taken only once data is offered");
    begin
      int unsigned ops_before;
      int unsigned split_before;
      ops_before = next_seq;
      split_before = page_cross;
      for (int s = 0; s < NumSlices; s++) aw_after_w[s] = 1'b1;
      for (int n = 0; n < 16; n++) begin
        send_write(INB_WRITE, (n % 2 == 0) ? 64 : 8, 40'h20_0000_0FF0 + 40'(n) * 40'h1_0000);
        send_write(INB_WRITE, 40 + n * 29, 40'h20_0000_3000 + 40'(n) * 40'h1_0000 + 40'(n));
      end
      wait_idle(100000);
      check_slices_done();
      for (int s = 0; s < NumSlices; s++) aw_after_w[s] = 1'b0;
      $display("tb_qtm_replicator: %0d writes, %0d of them split at 4 KB", next_seq - ops_before,
               page_cross - split_before);
      if (page_cross == split_before) fail("no write was split");
    end

    $display("tb_qtm_replicator: throughput of 512-byte writes");
    begin
      int unsigned start_cycle;
      int unsigned start_beats;
      start_cycle = cycle;
      start_beats = beats_seen[0];
      for (int i = 0; i < 40; i++) begin
        send_write(INB_WRITE, 512, 40'(i) * 40'h1000);
        while (acc_queue.size() > 8) @(posedge clk);
      end
      wait_idle(100000);
      $display("tb_qtm_replicator: %0d beats in %0d cycles on slice 0",
               beats_seen[0] - start_beats, cycle - start_cycle);
      if ((beats_seen[0] - start_beats) * 10 < (cycle - start_cycle) * 8)
        fail("writers moved less than 0.8 beats a cycle");
    end

    // Random ops with different backpressure per slice
    $display("tb_qtm_replicator: random ops, read values and entries, mixed backpressure");
    acc_gap = 2;
    ready_pct[0] = 90;
    ready_pct[1] = 60;
    ready_pct[2] = 30;
    b_latency[0] = 5;
    b_latency[1] = 40;
    b_latency[2] = 120;
    buf_busy_pct = 20;
    random_ops(400, 15);
    wait_idle(400000);
    check_slices_done();
    $display("tb_qtm_replicator: %0d ops, read values %0d/%0d/%0d", next_seq, rdvals_seen[0],
             rdvals_seen[1], rdvals_seen[2]);

    // Withhold buffer grants while the writers are far apart
    $display("tb_qtm_replicator: buffer grants withheld while writers want different words");
    begin
      int unsigned waits_before;
      waits_before = split_waits;
      ready_pct[0] = 100;
      ready_pct[1] = 45;
      ready_pct[2] = 15;
      buf_busy_pct = 60;
      random_ops(120, 5);
      wait_idle(400000);
      check_slices_done();
      $display("tb_qtm_replicator: %0d waiting cycles with another word wanted",
               split_waits - waits_before);
      if (split_waits - waits_before < 50) fail("writers seldom wanted different words in a wait");
      ready_pct[0] = 90;
      ready_pct[1] = 60;
      ready_pct[2] = 30;
      buf_busy_pct = 20;
    end

    // Reads and writes to one slice in both orders, with slow B and long reads
    $display("tb_qtm_replicator: reads and writes to one address in both orders");
    ready_pct[0] = 100;
    ready_pct[1] = 70;
    ready_pct[2] = 40;
    b_latency[0] = 60;
    b_latency[1] = 20;
    b_latency[2] = 90;
    read_latency[0] = 80;
    read_latency[1] = 150;
    read_latency[2] = 10;
    buf_busy_pct = 0;
    for (int i = 0; i < 6; i++) begin
      send_write(INB_WRITE, 200, 40'h40_0000_0100);
      send_read(200, 40'h40_0000_0100);
      send_read(64, 40'h40_0000_0100);
      send_write(INB_WRITE, 8, 40'h40_0000_0100);
      send_write(INB_IRQ, 16, 40'h40_0000_0800);
    end
    wait_idle(100000);
    check_slices_done();
    $display("tb_qtm_replicator: reads handed %0d/%0d/%0d, ring entries %0d/%0d/%0d",
             reads_handed[0], reads_handed[1], reads_handed[2], ring_seen[0], ring_seen[1],
             ring_seen[2]);
    if (reads_handed[0] < 12 || ring_seen[0] < 6) fail("directed reads or ring entries missing");

    // Random ops with reads and repeated fetches mixed in
    $display("tb_qtm_replicator: random ops with reads and repeated fetches");
    read_pct = 25;
    fetch_ready_pct = 50;
    read_latency[0] = 40;
    read_latency[1] = 200;
    read_latency[2] = 5;
    b_latency[0] = 5;
    b_latency[1] = 40;
    b_latency[2] = 120;
    buf_busy_pct = 20;
    random_ops(300, 10);
    wait_idle(400000);
    check_slices_done();
    read_pct = 0;
    $display("tb_qtm_replicator: %0d ops, %0d repeated fetches, reads handed %0d/%0d/%0d",
             next_seq, refetches_taken, reads_handed[0], reads_handed[1], reads_handed[2]);

    // No entry is kept back: writes fill the queue, and it drains with repeated fetches waiting
    $display("tb_qtm_replicator: full queue with repeated fetches waiting");
    begin
      int unsigned held;
      for (int s = 0; s < NumSlices; s++) ready_pct[s] = 0;
      for (int i = 0; i < 12; i++) send_write(INB_WRITE, 64, 40'(i) * 40'h100);
      for (int i = 0; i < 24; i++) send_write(INB_WRITE, 8, 40'(i) * 40'h100 + 40'h8_0000);
      repeat (200) @(posedge clk);
      held = 32 - queue_free();
      $display("tb_qtm_replicator: %0d entries held, %0d writes waiting", held, acc_queue.size());
      if (acc_queue.size() == 0) fail("acceptance was never held back");
      for (int i = 0; i < 3; i++) send_read(32, 40'(i) * 40'h200 + 40'h9_0000, 1'b1);
      repeat (50) @(posedge clk);
      for (int s = 0; s < NumSlices; s++) ready_pct[s] = 100;
      wait_idle(100000);
      check_slices_done();
    end

    // 512-byte reads alone: the queue must not limit them
    $display("tb_qtm_replicator: 512-byte reads alone");
    begin
      int unsigned start_cycle;
      fetch_ready_pct = 100;
      for (int s = 0; s < NumSlices; s++) read_latency[s] = 200;
      acc_gap = 0;
      start_cycle = cycle;
      for (int i = 0; i < 64; i++) send_read(512, 40'(i) * 40'h200);
      wait_idle(100000);
      check_slices_done();
      $display("tb_qtm_replicator: 64 reads handed to every slice in %0d cycles",
               cycle - start_cycle);
      if (cycle - start_cycle > 64 * 4) fail("reads handed over slower than one per 4 cycles");
      acc_gap = 2;
      for (int s = 0; s < NumSlices; s++) read_latency[s] = 30;
    end

    // A byte parity error between the buffer and the slice write data is fatal
    $display("tb_qtm_replicator: byte parity error on a buffer word");
    begin
      fatal_expected = 1'b1;
      fatal_seen = 0;
      parity_events = 0;
      corrupt_armed = 1'b1;
      send_write(INB_WRITE, 512, 40'h55_0000_0000);
      wait_idle(100000);
      repeat (5) @(posedge clk);
      $display("tb_qtm_replicator: fatal for %0d cycles, %0d parity events", fatal_seen,
               parity_events);
      if (fatal_seen == 0 || parity_events == 0) fail("byte parity error not flagged");
      fatal_expected = 1'b0;
      check_slices_done();
    end

    // A slow slice holds slots but never stalls the others
    $display("tb_qtm_replicator: slow slice");
    begin
      int unsigned lead;
      stall_b[2]   = 1;
      ready_pct[0] = 100;
      ready_pct[1] = 100;
      b_latency[0] = 5;
      b_latency[1] = 5;
      for (int i = 0; i < 12; i++) send_write(INB_WRITE, 64, 40'(i) * 40'h40);
      repeat (600) @(posedge clk);
      lead = ops_done[0];
      $display("tb_qtm_replicator: slice 0 completed %0d ops, slice 2 %0d", lead, ops_done[2]);
      if (ops_done[0] < ops_done[2] + 12) fail("the slow slice held back the others");
      stall_b[2] = 0;
      wait_idle(100000);
      check_slices_done();
    end

    // Vote-out in the middle of writes
    $display("tb_qtm_replicator: vote-out of slice 1 in mid-write");
    ready_pct[1] = 20;
    b_latency[1] = 200;
    fork
      random_ops(150, 10);
      begin
        repeat (800) @(posedge clk);
        @(negedge clk);
        $display("tb_qtm_replicator: slice 1 leaves with %0d bursts owing data and %0d owing B",
                 slice_w[1].size(), b_order[1].size());
        if (slice_w[1].size() + b_order[1].size() == 0) fail("vote-out did not land mid-write");
        live[1] = 1'b0;
        slice_exp[1].delete();
        slice_w[1].delete();
        b_order[1].delete();
        b_pending[1].delete();
        rdval_exp[1].delete();
        for (int i = 0; i < read_exp[1].size(); i++) begin
          int seq;
          // Assign apart from the declaration, which a static block initializes only once
          seq = read_exp[1][i];
          read_handed[seq]--;
          if (read_handed[seq] == 0) slot_owner[ops[seq].op.slot] = -1;
        end
        read_exp[1].delete();
      end
    join
    wait_idle(400000);
    check_slices_done();

    // Read values while the hub is not enabled are dropped
    $display("tb_qtm_replicator: read values with the hub not enabled");
    begin
      int unsigned values_before;
      values_before = rdvals_seen[0] + rdvals_seen[2];
      cfg.enable = 1'b0;
      for (int i = 0; i < 5; i++) send_rdval();
      wait_idle(10000);
      if (rdvals_seen[0] + rdvals_seen[2] != values_before)
        fail("read value handed while not enabled");
      cfg.enable = 1'b1;
    end

    // Halt freezes every writer; traffic resumes cleanly in this unit test
    $display("tb_qtm_replicator: halt in mid-traffic");
    begin
      int unsigned reads_at_halt;
      int unsigned aw_at_halt;
      fork
        random_ops(60, 10);
        begin
          repeat (300) @(posedge clk);
          @(negedge clk);
          halt = 1'b1;
          repeat (4) @(posedge clk);
          reads_at_halt = buf_reads;
          aw_at_halt = aw_seen[0] + aw_seen[2];
          repeat (300) @(posedge clk);
          if (buf_reads != reads_at_halt) fail("buffer read while halted");
          if (aw_seen[0] + aw_seen[2] > aw_at_halt + 2) fail("bursts started while halted");
          @(negedge clk);
          halt = 1'b0;
        end
      join
      wait_idle(200000);
      check_slices_done();
    end

    // Slice 1 joins behind queued writes, then commits with read values still queued for it
    $display("tb_qtm_replicator: slice 1 joins under traffic");
    begin
      int out_seq;
      int first_seq;
      int start_cycle;
      int unsigned aw_before;
      out_seq = next_seq;
      ring_seen[1] = 0;
      ring_expected[1] = 0;
      slice_wbeat[1] = 0;
      ready_pct[1] = 100;
      b_latency[1] = 10;

      // Freeze the live slices' address channels, so that the begun ops stay put, and queue
      // ops behind them. Slice 0 also holds its responses, which holds back join-started.
      stall_b[0] = 1;
      random_ops(6, 0);
      while (acc_queue.size() + refetch_queue.size() != 0) @(posedge clk);
      repeat (20) @(posedge clk);
      ready_pct[0] = 0;
      ready_pct[2] = 0;
      repeat (10) @(posedge clk);
      random_ops(5, 0);
      while (acc_queue.size() + refetch_queue.size() != 0) @(posedge clk);
      repeat (5) @(posedge clk);

      // The joining writer must start at the first op that neither live slice has begun
      first_seq = out_seq;
      for (int s = 0; s < NumSlices; s += 2) begin
        int reach;
        if (slice_exp[s].size() == 0) reach = next_seq;
        else if (slice_aw_valid[s]) reach = slice_exp[s][0].seq + 1;
        else reach = slice_exp[s][0].seq;
        if (reach > first_seq) first_seq = reach;
      end
      // Start the join in a cycle in which a repeated fetch is offered
      for (int i = 0; i < 3; i++) send_read(32, 40'h7_0000 + 40'(i) * 40'h200, 1'b1);
      @(negedge clk);
      while (!refetch_op.valid) @(negedge clk);
      joining[1]  = 1'b1;
      start_cycle = cycle;
      while (!dut.join_start_o[1] && cycle < start_cycle + 1000) @(posedge clk);
      if (!dut.join_start_o[1]) fail("the joining writer never started");
      start_cycle = cycle;
      $display("tb_qtm_replicator: joining writer started at op %0d with ops up to %0d queued",
               first_seq, next_seq - 1);
      if (first_seq == next_seq) fail("no queued op was left for the joining slice");
      @(negedge clk);
      joined[1] = 1'b1;
      if (refetch_join_takes == 0) fail("no repeated fetch was taken while the join started");

      // Ops from before the start are not the joining slice's, including those it left unfinished
      for (int i = out_seq; i < first_seq; i++)
      if (ops.exists(i) && ops[i].dest[1])
        fail($sformatf("op %0d went to slice 1 while it was out", i));
      for (int i = 0; i < first_seq; i++) if (ops.exists(i)) ops[i].dest[1] = 1'b0;
      for (int i = first_seq; i < next_seq; i++) begin
        if (ops[i].op.kind == INB_READ) continue;
        ops[i].dest[1] = 1'b1;
        add_bursts(1, i, ops[i].op);
      end
      aw_before = aw_seen[1];
      ready_pct[0] = 100;
      ready_pct[2] = 100;

      // Join-started waits for slice 0's held responses
      read_pct = 5;
      random_ops(6, 10);
      repeat (200) @(posedge clk);
      if (dut.join_started_o[1]) fail("join started while slice 0 owed responses of earlier ops");
      if (aw_seen[1] == aw_before) fail("the joining slice received nothing while slice 0 stalled");
      stall_b[0] = 0;
      while (!dut.join_started_o[1] && cycle < start_cycle + 100000) @(posedge clk);
      if (!dut.join_started_o[1]) fail("join never started");
      if (!all_before_complete(0, first_seq) || !all_before_complete(2, first_seq))
        fail("join started before every earlier op had its B from the live slices");

      // Read values and reads queued behind a slow joining slice, then the commit
      $display("tb_qtm_replicator: join started, %0d ops queued behind the joining slice",
               next_seq - first_seq);
      stall_b[1] = 1;
      random_ops(12, 40);
      while (acc_queue.size() + refetch_queue.size() != 0) @(posedge clk);
      repeat (5) @(posedge clk);

      // The live slices finish every op while the stalled joining slice holds back retirement
      begin
        int guard;
        guard = 0;
        while (!(all_before_complete(0, next_seq) && all_before_complete(2, next_seq)) &&
               guard < 20000) begin
          @(posedge clk);
          guard++;
        end
        if (guard >= 20000) fail("live slices waited for the stalled joining slice");
        if (dut.head_q == dut.tail_q) fail("ops retired before the joining slice had their B");
        $display("tb_qtm_replicator: live slices done %0d cycles into the joining slice's stall",
                 guard);
      end
      @(negedge clk);
      joining[1] = 1'b0;
      joined[1] = 1'b0;
      live[1] = 1'b1;
      stall_b[1] = 0;
      $display("tb_qtm_replicator: slice 1 live at op %0d", next_seq);
      random_ops(40, 10);
      wait_idle(400000);
      check_slices_done();
      read_pct = 0;
    end

    // Everything retired and every slot back
    repeat (20) @(posedge clk);
    foreach (slot_owner[i]) begin
      if (slot_owner[i] >= 0) fail($sformatf("slot %0d never freed", i));
    end

    if (errors == 0) begin
      $display(
          "tb_qtm_replicator: %0d ops, %0d slots freed, %0d buffer reads, %0d cycles of slot offers",
          next_seq, slots_freed, buf_reads, slot_offers);
      $display("TEST PASSED tb_qtm_replicator");
    end else begin
      $display("TEST FAILED tb_qtm_replicator: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("watchdog: %0d cycles, head %0d tail %0d", cycle, dut.head_q, dut.tail_q);
      $error("watchdog");
      $display("TEST FAILED tb_qtm_replicator");
      $finish;
    end
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [42:0] control_bits;

  assign control_bits = {
      refetch_op.valid,
      refetch_op.ready,
      acc_op.valid,
      acc_op.ready,
      buf_port.req_valid,
      buf_port.req_ready,
      buf_port.rsp_valid,
      slot.alloc_valid,
      slot.alloc_ready,
      slot.free_valid,
      memw[0].aw_valid,
      memw[0].aw_ready,
      memw[0].w_valid,
      memw[0].w_ready,
      memw[0].b_valid,
      memw[0].b_ready,
      memw[1].aw_valid,
      memw[1].aw_ready,
      memw[1].w_valid,
      memw[1].w_ready,
      memw[1].b_valid,
      memw[1].b_ready,
      memw[2].aw_valid,
      memw[2].aw_ready,
      memw[2].w_valid,
      memw[2].w_ready,
      memw[2].b_valid,
      memw[2].b_ready,
      rdval[0].valid,
      rdval[0].ready,
      rdval[1].valid,
      rdval[1].ready,
      rdval[2].valid,
      rdval[2].ready,
      fetch[0].valid,
      fetch[0].ready,
      fetch[1].valid,
      fetch[1].ready,
      fetch[2].valid,
      fetch[2].ready,
      voteout.halt,
      evt.evt.valid,
      check.fatal
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
