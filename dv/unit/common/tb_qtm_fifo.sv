// Parity FIFO testbench

module tb_qtm_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 5;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned NumCycles = 20000;
  localparam int unsigned WatchdogCycles = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [Width-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [Width-1:0] out_data;
  logic [CountWidth-1:0] count;
  logic parity_err;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned pushed = 0;
  int unsigned popped = 0;
  int unsigned faults_seen = 0;
  int unsigned state_faults_seen = 0;
  int unsigned state_faults_expected = 0;
  int unsigned range_faults_seen = 0;
  int unsigned range_faults_expected = 0;
  logic [Width-1:0] model[$];
  int unsigned push_percent = 50;
  int unsigned pop_percent = 50;
  bit traffic = 1'b1;
  bit faulted = 1'b0;

  always #5 clk = ~clk;

  qtm_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_data_i   (in_data),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_data_o  (out_data),
      .count_o     (count),
      .parity_err_o(parity_err)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED tb_qtm_fifo");
      $finish;
    end
  end

  // Check outputs against the model, then update it
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready !== 1'b0) begin
        $error("in_ready high during reset");
        errors++;
      end
      model.delete();
    end else if (clear) begin
      if (in_ready !== 1'b0) begin
        $error("in_ready high during clear");
        errors++;
      end
      model.delete();
    end else if (!faulted) begin
      if (count !== CountWidth'(model.size()) || out_valid !== (model.size() != 0) ||
          in_ready !== (model.size() < Depth)) begin
        $error("cycle %0d: count %0d valid %b ready %b, model holds %0d", cycle, count, out_valid,
               in_ready, model.size());
        errors++;
      end
      if (out_valid && out_data !== model[0]) begin
        $error("cycle %0d: head %04x, expected %04x", cycle, out_data, model[0]);
        errors++;
      end
      if (parity_err !== 1'b0) begin
        $error("cycle %0d: parity error without a fault", cycle);
        errors++;
      end
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        popped++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushed++;
      end
    end
  end

  // Random traffic with backpressure
  always @(posedge clk) begin
    if (traffic) begin
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < push_percent);
        in_data  <= Width'($urandom);
      end
      out_ready <= ($urandom_range(99) < pop_percent);
    end
  end

  // Flip one stored bit of the head and expect the parity error there
  task automatic inject_fault();
    logic [Width-1:0] head;
    traffic = 1'b0;
    in_valid  <= 1'b0;
    out_ready <= 1'b0;
    @(posedge clk);
    while (!out_valid) begin
      in_valid <= 1'b1;
      in_data  <= Width'($urandom);
      @(posedge clk);
      in_valid <= 1'b0;
      @(posedge clk);
    end
    head = out_data;
    faulted = 1'b1;
    u_dut.g_flops.mem[u_dut.read_ptr_q][3] = ~u_dut.g_flops.mem[u_dut.read_ptr_q][3];
    #1;
    if (parity_err !== 1'b1 || out_data !== (head ^ Width'(8))) begin
      $error("cycle %0d: injected fault not flagged (parity_err %b)", cycle, parity_err);
      errors++;
    end else begin
      faults_seen++;
    end
    // Take the faulty entry out of the way with a clear
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    faulted = 1'b0;
    @(posedge clk);
    traffic = 1'b1;
  endtask

  // Flip one bit of a pointer, the count or the ready flag while the FIFO
  // holds data, expect the error in that cycle, then clear
  task automatic inject_state_fault(input int unsigned which, input int unsigned position);
    string name;
    traffic = 1'b0;
    in_valid  <= 1'b0;
    out_ready <= 1'b0;
    @(posedge clk);
    for (int unsigned i = 0; i < 1 + $urandom_range(Depth - 2); i++) begin
      if (count < Depth) begin
        in_valid <= 1'b1;
        in_data  <= Width'($urandom);
        @(posedge clk);
      end
    end
    in_valid <= 1'b0;
    @(posedge clk);
    // Flip away from the clock edge, and keep the bound checker from
    // reporting the count that the flip puts out of range
    @(negedge clk);
    $assertoff(0, u_dut.u_fifo_checker);
    faulted = 1'b1;
    case (which)
      0: begin
        name = "write pointer";
        u_dut.write_ptr_q[position] = ~u_dut.write_ptr_q[position];
      end
      1: begin
        name = "read pointer";
        u_dut.read_ptr_q[position] = ~u_dut.read_ptr_q[position];
      end
      2: begin
        name = "count";
        u_dut.count_q[position] = ~u_dut.count_q[position];
      end
      default: begin
        name = "ready flag";
        u_dut.ready_q = ~u_dut.ready_q;
      end
    endcase
    #1;
    if (parity_err !== 1'b1) begin
      $error("cycle %0d: flip of %s bit %0d not flagged (count %0d ready %b)", cycle, name,
             position, u_dut.count_q, u_dut.ready_q);
      errors++;
    end else begin
      state_faults_seen++;
    end
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    $asserton(0, u_dut.u_fifo_checker);
    faulted = 1'b0;
    traffic = 1'b1;
  endtask

  // Flip every bit of the pointers, the count and the ready flag in turn
  task automatic sweep_state_faults();
    int unsigned widths[4];
    widths = '{$bits(u_dut.write_ptr_q), $bits(u_dut.read_ptr_q), CountWidth, 1};
    for (int unsigned which = 0; which < 4; which++) begin
      for (int unsigned position = 0; position < widths[which]; position++) begin
        inject_state_fault(which, position);
        state_faults_expected++;
      end
    end
  endtask

  // Move a pointer past the last entry with its parity bit kept consistent, as two upsets would,
  // and expect the error and a known head word while the FIFO holds data
  task automatic inject_range_fault(input bit on_read, input int unsigned value);
    logic [$bits(u_dut.read_ptr_q)-1:0] pointer;
    traffic = 1'b0;
    in_valid  <= 1'b0;
    out_ready <= 1'b0;
    @(posedge clk);
    while (count < 2) begin
      in_valid <= 1'b1;
      in_data  <= Width'($urandom);
      @(posedge clk);
      in_valid <= 1'b0;
      @(posedge clk);
    end
    @(negedge clk);
    $assertoff(0, u_dut.u_fifo_checker);
    faulted = 1'b1;
    pointer = $bits(pointer)'(value);
    if (on_read) begin
      u_dut.read_ptr_q = pointer;
      u_dut.read_ptr_parity_q = ^pointer;
    end else begin
      u_dut.write_ptr_q = pointer;
      u_dut.write_ptr_parity_q = ^pointer;
    end
    #1;
    if (parity_err !== 1'b1 || $isunknown(out_data) || out_valid !== 1'b1) begin
      $error("cycle %0d: %s pointer at %0d gives parity_err %b, head %04x", cycle,
             on_read ? "read" : "write", value, parity_err, out_data);
      errors++;
    end else begin
      range_faults_seen++;
    end
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    $asserton(0, u_dut.u_fifo_checker);
    faulted = 1'b0;
    traffic = 1'b1;
  endtask

  // Try every pointer value past the last entry
  task automatic sweep_range_faults();
    for (int unsigned value = Depth; value < (1 << $bits(u_dut.read_ptr_q)); value++) begin
      inject_range_fault(1'b1, value);
      inject_range_fault(1'b0, value);
      range_faults_expected += 2;
    end
  endtask

  initial begin
    $display("tb_qtm_fifo: reset");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase < 8; phase++) begin
      push_percent = (phase % 3 == 0) ? 90 : ((phase % 3 == 1) ? 30 : 60);
      pop_percent  = (phase % 2 == 0) ? 30 : 90;
      $display("tb_qtm_fifo: phase %0d, push %0d%% pop %0d%%, %0d pushed %0d popped", phase,
               push_percent, pop_percent, pushed, popped);
      repeat (NumCycles / 8) @(posedge clk);
      case (phase)
        2: begin
          $display("tb_qtm_fifo: clear in mid-traffic");
          clear <= 1'b1;
          @(posedge clk);
          clear <= 1'b0;
        end
        4: begin
          $display("tb_qtm_fifo: reset in mid-traffic");
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
        end
        5, 6: begin
          $display("tb_qtm_fifo: parity fault on the head entry");
          inject_fault();
        end
        7: begin
          $display("tb_qtm_fifo: one flipped bit in each pointer, count and ready bit");
          sweep_state_faults();
          $display("tb_qtm_fifo: each pointer moved past the last entry");
          sweep_range_faults();
        end
        default: ;
      endcase
    end

    traffic = 1'b0;
    in_valid <= 1'b0;
    @(posedge clk);
    if (errors == 0 && faults_seen == 2 && state_faults_expected > 0 &&
        state_faults_seen == state_faults_expected && range_faults_expected > 0 &&
        range_faults_seen == range_faults_expected && popped > NumCycles / 4) begin
      $display(
          "tb_qtm_fifo: %0d pushed, %0d popped, %0d entry, %0d state and %0d range faults flagged",
          pushed, popped, faults_seen, state_faults_seen, range_faults_seen);
      $display("TEST PASSED tb_qtm_fifo");
    end else begin
      $error(
          "%0d errors, %0d popped, %0d entry faults, %0d of %0d state faults and %0d of %0d range faults flagged",
          errors, popped, faults_seen, state_faults_seen, state_faults_expected, range_faults_seen,
          range_faults_expected);
      $display("TEST FAILED tb_qtm_fifo");
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [4:0] control_bits;

  assign control_bits = {
      in_valid,
      in_ready,
      out_valid,
      out_ready,
      parity_err
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      $error("unknown valid, ready, flag or halt: %b", control_bits);
      errors++;
    end
  end
endmodule
