// Replay arbiter testbench

module tb_tx_replay_arb;
  import qtm_pkg::*;

  localparam int unsigned NumRequests = 2000;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned MaxWait = 2;

  logic clk;
  logic rst_n;

  qtm_replay_if tx0 ();
  qtm_replay_if tx1 ();
  qtm_replay_if cmp ();

  qtm_tx_replay_arb u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tx0(tx0),
      .tx1(tx1),
      .cmp(cmp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef struct packed {
    logic port;
    logic [TxEntryWidth-1:0] entry;
    logic [MemAddrWidth-1:0] addr;
    logic [LenWidth-1:0] len;
  } req_t;

  int unsigned errors = 0;
  int unsigned cycles = 0;
  int unsigned sent[2];
  int unsigned taken[2];
  int unsigned done_seen[2];
  int unsigned passed_by[2];
  int unsigned worst_wait = 0;
  int ready_percent = 60;
  req_t expected[2][$];
  req_t current0;
  req_t current1;
  logic [1:0] valid_q;
  logic [1:0] took;

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic req_t make_req(int side);
    req_t req;
    req.port  = (side == 1);
    req.entry = TxEntryWidth'($urandom());
    req.addr  = {$urandom(), $urandom()};
    req.len   = LenWidth'($urandom_range(1, MaxPayloadBytes));
    return req;
  endfunction

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycles);
      $display("TEST FAILED tb_tx_replay_arb");
      $finish;
    end
  end

  // Offer requests on both sides, each held until it is taken
  assign tx0.req_valid = valid_q[0];
  assign tx0.req_port  = current0.port;
  assign tx0.req_entry = current0.entry;
  assign tx0.req_addr  = current0.addr;
  assign tx0.req_len   = current0.len;
  assign tx1.req_valid = valid_q[1];
  assign tx1.req_port  = current1.port;
  assign tx1.req_entry = current1.entry;
  assign tx1.req_addr  = current1.addr;
  assign tx1.req_len   = current1.len;

  // Check each handshake towards the comparator against the side it came from
  req_t seen;
  always @(posedge clk) begin
    if (rst_n && cmp.req_valid && cmp.req_ready) begin
      seen = '{port: cmp.req_port, entry: cmp.req_entry, addr: cmp.req_addr, len: cmp.req_len};
      if (expected[seen.port].size() == 0) begin
        fail($sformatf("request from port %0d that was not offered", seen.port));
      end else if (expected[seen.port][0] != seen) begin
        fail($sformatf(
             "port %0d request %0d differs from the one offered: %p, offered %p",
             seen.port,
             taken[seen.port],
             seen,
             expected[seen.port][0]
             ));
      end else begin
        void'(expected[seen.port].pop_front());
      end
      taken[seen.port]++;
      took[seen.port] = 1'b1;
      if (valid_q[!seen.port]) begin
        passed_by[!seen.port]++;
        if (passed_by[!seen.port] > worst_wait) worst_wait = passed_by[!seen.port];
        if (passed_by[!seen.port] > MaxWait) begin
          fail($sformatf("port %0d passed over %0d times", !seen.port, passed_by[!seen.port]));
        end
      end
      passed_by[seen.port] = 0;
    end
  end

  // Send verdicts to both sides and check that each sees every one
  always @(posedge clk) begin
    if (rst_n && tx0.done_valid) done_seen[0]++;
    if (rst_n && tx1.done_valid) done_seen[1]++;
    if (rst_n && (tx0.done_valid != cmp.done_valid || tx1.done_valid != cmp.done_valid ||
                  tx0.done_entry != cmp.done_entry || tx1.done_entry != cmp.done_entry ||
                  tx0.done_port != cmp.done_port || tx1.done_port != cmp.done_port ||
                  tx0.done_err != cmp.done_err || tx1.done_err != cmp.done_err ||
                  tx0.done_slot != cmp.done_slot || tx1.done_slot != cmp.done_slot)) begin
      fail("verdict not passed to both sides");
    end
  end

  // Offer a new request on a side whose last one was taken at the rising edge, or earlier
  task automatic drive_side(input int side);
    logic was_taken;
    req_t req;
    was_taken  = took[side];
    took[side] = 1'b0;
    if ((!valid_q[side] || was_taken) && sent[side] < NumRequests && $urandom_range(99) < 70) begin
      req = make_req(side);
      if (side == 0) current0 = req;
      else current1 = req;
      expected[side].push_back(req);
      valid_q[side] = 1'b1;
      sent[side]++;
    end else if (was_taken) begin
      valid_q[side] = 1'b0;
    end
  endtask

  // Drive on the falling edge, so that nothing races the DUT's registers
  always @(negedge clk) begin
    if (!rst_n) begin
      valid_q = '0;
      took = '0;
      cmp.req_ready  <= 1'b0;
      cmp.done_valid <= 1'b0;
    end else begin
      drive_side(0);
      drive_side(1);
      cmp.req_ready  <= ($urandom_range(99) < ready_percent);
      cmp.done_valid <= ($urandom_range(99) < 30);
      cmp.done_port  <= 1'($urandom());
      cmp.done_entry <= TxEntryWidth'($urandom());
      cmp.done_err   <= 1'($urandom());
      cmp.done_slot  <= SlotWidth'($urandom());
    end
  end

  initial begin
    int unsigned start;
    $display("tb_tx_replay_arb: %0d requests from each transmitter, comparator ready %0d%%",
             NumRequests, ready_percent);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    start = cycles;
    wait (taken[0] == NumRequests && taken[1] == NumRequests);
    repeat (4) @(posedge clk);
    $display("tb_tx_replay_arb: all requests taken in %0d cycles, longest wait %0d turns",
             cycles - start, worst_wait);
    if (expected[0].size() != 0 || expected[1].size() != 0) fail("requests left unmatched");
    if (done_seen[0] == 0 || done_seen[0] != done_seen[1]) begin
      fail($sformatf("verdicts seen %0d and %0d", done_seen[0], done_seen[1]));
    end
    if (errors == 0) $display("TEST PASSED tb_tx_replay_arb");
    else $display("TEST FAILED tb_tx_replay_arb (%0d errors)", errors);
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [8:0] control_bits;

  assign control_bits = {
      tx0.req_valid,
      tx0.req_ready,
      tx0.done_valid,
      tx1.req_valid,
      tx1.req_ready,
      tx1.done_valid,
      cmp.req_valid,
      cmp.req_ready,
      cmp.done_valid
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
