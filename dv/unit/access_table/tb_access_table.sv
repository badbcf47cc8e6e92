// Access table testbench

module tb_access_table;
  import qtm_pkg::*;

  localparam int unsigned ResultDelay = 3;
  localparam int unsigned WatchdogCycles = 100000;

  typedef struct {
    int fire;
    int window;
    logic allowed;
    logic parity_err;
    logic [MemAddrWidth-1:0] addr;
  } expected_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  qtm_acc_prog_if prog ();
  qtm_acc_lookup_if lookup ();
  qtm_evt_if evt ();
  qtm_check_if check ();

  qtm_access_table u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .prog  (prog),
      .lookup(lookup),
      .evt   (evt),
      .check (check)
  );

  function automatic void fail(string text);
    $error("%0d: %s", cycle, text);
    errors++;
  endfunction

  // Reference copy of the table
  acc_window_t model[NumWindows];
  logic model_bad[NumWindows];
  expected_t expected[$];
  int lookups;
  int allowed_count;
  int parity_count;
  int parity_events;
  logic inject_armed;
  logic want;

  function automatic expected_t predict(int window, int offset, int len, int src, logic need_write,
                                        logic check_range);
    expected_t   result;
    acc_window_t entry;
    entry = model[window];
    result.fire = cycle;
    result.window = window;
    result.parity_err = model_bad[window];
    result.allowed = !model_bad[window] && entry.valid && (need_write ? entry.wr : entry.rd) &&
        (((src[7:0] ^ entry.src_node) & entry.src_mask) == 8'h00) &&
        (!check_range || (offset + len <= int'(entry.size)));
    result.addr = entry.base + MemAddrWidth'(offset);
    return result;
  endfunction

  // Lookup stimulus, changed after each edge
  logic drive;
  int   focus;
  int   edge_cases;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Results three cycles after their lookups
      if (expected.size() != 0 && expected[0].fire + ResultDelay == cycle) begin
        expected_t item;
        item = expected.pop_front();
        if (lookup.rsp_valid !== 1'b1) begin
          fail($sformatf("no result for window %0d", item.window));
        end else if (lookup.rsp_allowed !== item.allowed ||
                     lookup.rsp_parity_err !== item.parity_err ||
                     lookup.rsp_window !== item.window[8:0] ||
                     (item.allowed && lookup.rsp_addr !== item.addr)) begin
          fail($sformatf(
               "window %0d: allowed %b parity %b addr %h, expected %b %b %h",
               item.window,
               lookup.rsp_allowed,
               lookup.rsp_parity_err,
               lookup.rsp_addr,
               item.allowed,
               item.parity_err,
               item.addr
               ));
        end
        allowed_count += int'(item.allowed);
        parity_count += int'(item.parity_err);
      end else if (lookup.rsp_valid !== 1'b0) begin
        fail("result without a lookup");
      end

      // Lookups taken at this edge read the table before a commit seen at the same edge
      if (lookup.req_valid && lookup.ready) begin
        expected.push_back(predict(
                           int'(lookup.window),
                           int'(lookup.offset),
                           int'(lookup.len),
                           int'(lookup.src),
                           lookup.need_write,
                           lookup.check_range
                           ));
        lookups++;
      end
      if (prog.commit) begin
        model[prog.index] = prog.staged;
        model_bad[prog.index] = prog.inject_parity || inject_armed;
        inject_armed = 1'b0;
      end else if (prog.inject_parity) begin
        inject_armed = 1'b1;
      end
      if (prog.rd_valid && $test$plusargs("trace"))
        $display("%0d: rd_valid par %b", cycle, prog.rd_parity_err);
      if (evt.evt.valid) begin
        if (evt.evt.code !== EVT_ACC_PARITY) fail("unexpected event code");
        parity_events++;
      end
      if (check.fatal !== 1'b0) fail("table raised a fatal check");
    end

    // Next lookup
    if (drive) begin
      int window;
      int offset;
      int length;
      acc_window_t entry;
      window = (focus >= 0) ? focus : $urandom_range(NumWindows - 1);
      entry  = model[window];
      length = $urandom_range(512);
      offset = $urandom_range((1 << OffsetWidth) - 1);

      // Put the end one byte inside, exactly at, or one byte past the size
      if (edge_cases != 0) begin
        offset = int'(entry.size) - length + $urandom_range(2) - 1;
        if (offset < 0 || offset >= (1 << OffsetWidth)) offset = 0;
      end
      want <= 1'b1;
      lookup.window <= window[8:0];
      lookup.offset <= offset[22:0];
      lookup.len <= length[9:0];
      lookup.src <= (($urandom_range(
          3
      ) != 0) ? entry.src_node ^ (8'($urandom) & ~entry.src_mask) : 8'($urandom));
      lookup.need_write <= 1'($urandom);
      lookup.check_range <= ($urandom_range(9) != 0);
    end else begin
      want <= 1'b0;
    end
  end

  // Like acceptance, request only while the table is ready
  assign lookup.req_valid = want && lookup.ready;

  // Register block side
  task automatic commit(input int index, input acc_window_t entry, input logic inject = 1'b0);
    while (prog.busy) @(posedge clk);
    prog.commit <= 1'b1;
    prog.index <= index[8:0];
    prog.staged <= entry;
    prog.inject_parity <= inject;
    @(posedge clk);
    prog.commit <= 1'b0;
    prog.inject_parity <= 1'b0;
    @(posedge clk);
  endtask

  task automatic read_back(input int index);
    int waited;
    while (prog.busy) @(posedge clk);
    prog.rd_req <= 1'b1;
    prog.index  <= index[8:0];
    @(posedge clk);
    prog.rd_req <= 1'b0;
    waited = 0;
    while (!prog.rd_valid && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    if (!prog.rd_valid) begin
      fail($sformatf("no read-back of window %0d", index));
    end else begin
      if (prog.rd_parity_err !== model_bad[index]) begin
        fail($sformatf("window %0d: read-back parity %b", index, prog.rd_parity_err));
      end
      if (!model_bad[index] && prog.rd_data !== model[index]) begin
        fail($sformatf("window %0d: read-back data", index));
      end
    end
    @(posedge clk);
  endtask

  function automatic acc_window_t random_entry();
    acc_window_t entry;
    entry.valid = ($urandom_range(7) != 0);
    entry.rd = 1'($urandom);
    entry.wr = 1'($urandom);
    entry.src_node = 8'($urandom);
    entry.src_mask = ($urandom_range(3) == 0) ? 8'h00 : 8'($urandom);
    entry.base = {8'($urandom), $urandom};
    entry.size = 24'($urandom_range(1 << OffsetWidth));
    return entry;
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: %0d cycles", WatchdogCycles);
    $display("TEST FAILED tb_access_table");
    $finish;
  end

  initial begin
    int sweep_cycles;
    errors = 0;
    cycle = 0;
    lookups = 0;
    drive = 1'b0;
    focus = -1;
    edge_cases = 0;
    inject_armed = 1'b0;
    prog.commit = 1'b0;
    prog.index = '0;
    prog.staged = '0;
    prog.rd_req = 1'b0;
    prog.inject_parity = 1'b0;
    want = 1'b0;
    for (int i = 0; i < NumWindows; i++) begin
      model[i] = '0;
      model_bad[i] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // The sweep holds lookups off, then every window is invalid
    $display("tb_access_table: sweep after reset");
    sweep_cycles = 0;
    @(posedge clk);
    while (!lookup.ready) begin
      @(posedge clk);
      sweep_cycles++;
    end
    $display("tb_access_table: sweep took %0d cycles", sweep_cycles);
    if (sweep_cycles < 250 || sweep_cycles > 260) fail("sweep length");
    drive = 1'b1;
    repeat (600) @(posedge clk);
    if (allowed_count != 0) fail("a window is valid after reset");

    // Program every window, then look up at full rate
    $display("tb_access_table: programming and full-rate lookups");
    for (int i = 0; i < NumWindows; i++) commit(i, random_entry());
    repeat (2000) @(posedge clk);

    // Read back a sample
    $display("tb_access_table: read-back");
    for (int i = 0; i < 40; i++) read_back($urandom_range(NumWindows - 1));

    // Range edges and carries into the upper base bits
    $display("tb_access_table: range edges");
    begin
      acc_window_t entry;
      entry = '0;
      entry.valid = 1'b1;
      entry.rd = 1'b1;
      entry.wr = 1'b1;
      entry.base = 40'hAB_007F_FFF0;
      entry.size = 24'h80_0000;
      commit(3, entry);
      entry.size = 24'd1024;
      commit(260, entry);
    end
    edge_cases = 1;
    focus = 3;
    repeat (1500) @(posedge clk);
    focus = 260;
    repeat (1500) @(posedge clk);
    edge_cases = 0;
    focus = -1;

    // Parity injection with the commit, and armed ahead of it
    $display("tb_access_table: parity injection");
    commit(17, random_entry(), 1'b1);
    prog.inject_parity <= 1'b1;
    @(posedge clk);
    prog.inject_parity <= 1'b0;
    @(posedge clk);
    commit(400, random_entry());
    focus = 17;
    repeat (50) @(posedge clk);
    focus = 400;
    repeat (50) @(posedge clk);
    focus = -1;
    read_back(17);
    read_back(400);
    repeat (3) @(posedge clk);
    if (parity_events < 2) fail("read-back parity errors were not logged");
    commit(17, random_entry());
    commit(400, random_entry());
    read_back(17);
    read_back(400);

    // Commits racing lookups of the same window
    $display("tb_access_table: commits racing lookups");
    focus = 99;
    for (int i = 0; i < 60; i++) begin
      commit(99, random_entry(), ($urandom_range(7) == 0));
      repeat ($urandom_range(3)) @(posedge clk);
    end
    focus = -1;
    repeat (200) @(posedge clk);
    drive = 1'b0;
    repeat (10) @(posedge clk);

    $display("tb_access_table: %0d lookups, %0d allowed, %0d parity errors", lookups,
             allowed_count, parity_count);
    if (parity_count == 0 || allowed_count < 100) fail("too few interesting lookups");
    if (errors == 0) begin
      $display("TEST PASSED tb_access_table");
    end else begin
      $display("TEST FAILED tb_access_table: %0d errors", errors);
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [5:0] control_bits;

  assign control_bits = {
      prog.rd_valid,
      lookup.req_valid,
      lookup.ready,
      lookup.rsp_valid,
      evt.evt.valid,
      check.fatal
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
