// Response drain testbench

module tb_tx_drain;
  import qtm_pkg::*;
  import qtm_tx_pkg::*;

  localparam int unsigned NumJobs = 3000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ReturnDelay = 20;

  typedef enum logic [1:0] {
    SlotIdle,
    SlotTaken,
    SlotStarted,
    SlotCancelled
  } slot_state_e;

  logic clk;
  logic rst_n;

  logic job_valid;
  logic [SlotWidth-1:0] job_slot;
  logic [LenWidth-1:0] job_len;
  logic job_take;
  logic cancel;
  logic cancel_free;
  logic ready;
  logic start;
  pkt_hdr_t hdr;
  logic advance;
  logic busy;
  logic beat_valid;
  beat_t beat;
  logic free_valid;
  logic [SlotWidth-1:0] free_slot;

  qtm_buf_if buf_port ();

  qtm_tx_drain u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_valid_i(job_valid),
      .job_slot_i(job_slot),
      .job_len_i(job_len),
      .job_take_o(job_take),
      .cancel_i(cancel),
      .cancel_free_i(cancel_free),
      .ready_o(ready),
      .start_i(start),
      .hdr_i(hdr),
      .advance_i(advance),
      .busy_o(busy),
      .beat_valid_o(beat_valid),
      .beat_o(beat),
      .drain(buf_port),
      .free_valid_o(free_valid),
      .free_slot_o(free_slot)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned cycles = 0;
  int unsigned taken = 0;
  int unsigned started = 0;
  int unsigned cancels = 0;
  int unsigned cancels_kept = 0;
  int unsigned freed = 0;
  int unsigned ended = 0;
  int unsigned moved_releases = 0;
  int ready_percent = 100;
  int advance_percent = 100;

  slot_state_e state[NumSlots];
  int unsigned words[NumSlots];
  int unsigned issued[NumSlots];
  int unsigned in_flight[NumSlots];
  logic [SlotWidth-1:0] pool[$];
  logic [SlotWidth-1:0] returning[$];
  int unsigned return_at[$];

  logic pending;
  logic offer_taken;
  logic [SlotWidth-1:0] pending_slot;
  logic [LenWidth-1:0] pending_len;

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic int unsigned words_of(input logic [LenWidth-1:0] len);
    return (int'(len) + MemStrbWidth - 1) / MemStrbWidth;
  endfunction

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycles);
      $display("TEST FAILED tb_tx_drain");
      $finish;
    end
  end

  // Buffer: random grant, data BufReadLatency cycles after the handshake, word tagged with its
  // address
  logic [BufReadLatency-1:0] pipe_valid;
  logic [  BufAddrWidth-1:0] pipe_addr  [BufReadLatency];
  logic [  MemDataWidth-1:0] rsp_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid   <= {pipe_valid[BufReadLatency-2:0], buf_port.req_valid && buf_port.req_ready};
      pipe_addr[0] <= buf_port.req_addr;
      for (int s = 1; s < BufReadLatency; s++) pipe_addr[s] <= pipe_addr[s-1];
    end
  end

  assign rsp_data = MemDataWidth'({(MemDataWidth / BufAddrWidth) {pipe_addr[BufReadLatency-1]}});
  assign buf_port.rsp_valid = pipe_valid[BufReadLatency-1];
  assign buf_port.rsp_rdata = rsp_data;
  always_comb begin
    for (int i = 0; i < MemStrbWidth; i++) buf_port.rsp_rpar[i] = ^rsp_data[8*i+:8];
  end
  assign buf_port.rsp_corrected = 1'b0;
  assign buf_port.rsp_uncorrectable = 1'b0;

  // Track each slot from its job take to its free, and check that a free comes exactly once,
  // after the packet has started or after a cancel that frees it, and after every read of it
  logic [SlotWidth-1:0] slot;

  always @(posedge clk) begin
    if (rst_n) begin
      if (buf_port.req_valid && buf_port.req_ready) begin
        slot = buf_port.req_addr[BufAddrWidth-1-:SlotWidth];
        issued[slot]++;
        in_flight[slot]++;
      end
      if (buf_port.rsp_valid) begin
        slot = pipe_addr[BufReadLatency-1][BufAddrWidth-1-:SlotWidth];
        in_flight[slot]--;
      end
      if (beat_valid && advance && beat.last) ended++;

      if (free_valid) begin
        case (state[free_slot])
          SlotStarted: begin
            if (issued[free_slot] != words[free_slot] || in_flight[free_slot] != 0) begin
              fail($sformatf(
                   "slot %0d freed with %0d of %0d words read, %0d in flight",
                   free_slot,
                   issued[free_slot],
                   words[free_slot],
                   in_flight[free_slot]
                   ));
            end
          end
          SlotCancelled: ;
          SlotTaken: fail($sformatf("slot %0d freed before its packet started", free_slot));
          default: fail($sformatf("slot %0d freed while not held", free_slot));
        endcase
        state[free_slot] = SlotIdle;
        pool.push_back(free_slot);
        freed++;
      end

      if (job_take && u_dut.free_wait_q && u_dut.free_release_q) moved_releases++;

      if (start) begin
        if (!pending) fail("start without a taken job");
        state[pending_slot] = SlotStarted;
        pending = 1'b0;
        started++;
      end
      if (cancel) begin
        if (!pending) fail("cancel without a taken job");
        if (cancel_free) begin
          state[pending_slot] = SlotCancelled;
        end else begin
          state[pending_slot] = SlotIdle;
          returning.push_back(pending_slot);
          return_at.push_back(cycles + ReturnDelay);
          cancels_kept++;
        end
        pending = 1'b0;
        cancels++;
      end
      if (job_take) begin
        if (state[job_slot] != SlotIdle) fail($sformatf("slot %0d taken while held", job_slot));
        state[job_slot] = SlotTaken;
        words[job_slot] = words_of(job_len);
        issued[job_slot] = 0;
        pending = 1'b1;
        pending_slot = job_slot;
        pending_len = job_len;
        offer_taken = 1'b1;
        taken++;
      end

      // Give back a slot kept by a cancel once its reads are surely done
      if (return_at.size() != 0 && cycles >= return_at[0]) begin
        pool.push_back(returning.pop_front());
        void'(return_at.pop_front());
      end
    end
  end

  // Drive on the falling edge, so that nothing races the DUT's registers
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic offer(input logic [LenWidth-1:0] len);
    job_valid = 1'b1;
    job_slot  = pool.pop_front();
    job_len   = len;
  endtask

  // Take back a response after its node failed, while the next one drains
  task automatic run_release_moved();
    $display("tb_tx_drain: cancel with free, then a job take while the free waits");
    next_cycle();
    offer(LenWidth'(192));
    next_cycle();
    job_valid = 1'b0;
    while (u_dut.rd_active_q) next_cycle();
    if (!ready || busy) fail("first response not ready after its reads");

    // Start it, with the last word still in flight, and take the next response
    start   = 1'b1;
    hdr.len = LenWidth'(192);
    offer(LenWidth'(32));
    next_cycle();
    start = 1'b0;
    job_valid = 1'b0;
    next_cycle();
    cancel = 1'b1;
    cancel_free = 1'b1;
    next_cycle();

    // Take a third response as the first one's last word arrives
    cancel = 1'b0;
    cancel_free = 1'b0;
    if (!buf_port.rsp_valid) fail("last word not arriving with the third job take");
    offer(LenWidth'(32));
    next_cycle();
    job_valid = 1'b0;

    // Keep the third one unstarted behind the first, then take it back with its slot
    repeat (8) next_cycle();
    if (!busy) fail("first response no longer streaming");
    cancel = 1'b1;
    cancel_free = 1'b1;
    next_cycle();
    cancel = 1'b0;
    cancel_free = 1'b0;
    repeat (20) next_cycle();
    if (pending || busy) fail("drain not idle after the directed sequence");
  endtask

  // Offer random responses, start or take back each, under buffer and link stalls
  task automatic run_random();
    int unsigned offered = 0;
    logic short_len;
    $display("tb_tx_drain: %0d random responses, buffer ready %0d%%, link %0d%%", NumJobs,
             ready_percent, advance_percent);
    while (offered < NumJobs || job_valid || pending) begin
      next_cycle();
      if (offer_taken) job_valid = 1'b0;
      offer_taken = 1'b0;
      start = 1'b0;
      cancel = 1'b0;
      cancel_free = 1'b0;
      advance = ($urandom_range(99) < advance_percent);
      if (pending && ready && advance && $urandom_range(99) < 50) begin
        start   = 1'b1;
        hdr.len = pending_len;
      end else if (pending && $urandom_range(99) < 4) begin
        cancel = 1'b1;
        cancel_free = ($urandom_range(99) < 80);
      end
      short_len = ($urandom_range(99) < 50);
      if (!job_valid && (!pending || start) && !cancel && offered < NumJobs &&
          pool.size() != 0 && ($urandom_range(
              99
          ) < 60)) begin
        offer(LenWidth'($urandom_range(1, short_len ? 64 : MaxPayloadBytes)));
        offered++;
      end
    end
    start   = 1'b0;
    advance = 1'b1;
    repeat (100) next_cycle();
  endtask

  initial begin
    job_valid = 1'b0;
    job_slot = '0;
    job_len = '0;
    cancel = 1'b0;
    cancel_free = 1'b0;
    start = 1'b0;
    hdr = '0;
    advance = 1'b1;
    pending = 1'b0;
    offer_taken = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      state[s] = SlotIdle;
      pool.push_back(SlotWidth'(s));
    end
    buf_port.req_ready = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    run_release_moved();
    ready_percent   = 70;
    advance_percent = 70;
    run_random();

    $display("tb_tx_drain: %0d taken, %0d started, %0d taken back (%0d keep their slot), %0d frees",
             taken, started, cancels, cancels_kept, freed);
    $display("tb_tx_drain: %0d packets ended, %0d job takes moved a released free", ended,
             moved_releases);
    if (ended != started) fail($sformatf("%0d packets started, %0d ended", started, ended));
    if (freed + cancels_kept != taken) begin
      fail($sformatf("%0d jobs taken, %0d slots freed and %0d kept", taken, freed, cancels_kept));
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (state[s] != SlotIdle) fail($sformatf("slot %0d still held at the end", s));
    end
    if (moved_releases == 0) fail("no job take met a released free");
    if (errors == 0) $display("TEST PASSED tb_tx_drain");
    else $display("TEST FAILED tb_tx_drain (%0d errors)", errors);
    $finish;
  end

  // Grant buffer reads at random
  always @(negedge clk) begin
    if (rst_n && ready_percent < 100) buf_port.req_ready <= ($urandom_range(99) < ready_percent);
  end

  // Fail on an unknown control output
  logic [4:0] control_bits;

  assign control_bits = {job_take, ready, busy, beat_valid, free_valid};

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown take, ready, busy, beat or free: %b", control_bits));
    end
  end
endmodule
