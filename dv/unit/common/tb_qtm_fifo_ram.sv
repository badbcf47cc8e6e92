// Parity FIFO in a register-file macro testbench

module tb_qtm_fifo_ram;

  localparam int unsigned Width = 21;
  localparam int unsigned Depth = 32;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 3000;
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
  int unsigned bypassed = 0;
  int unsigned full_seen = 0;
  int unsigned faults_seen = 0;
  logic [Width-1:0] model[$];
  int unsigned push_percent = 50;
  int unsigned pop_percent = 50;
  bit traffic = 1'b1;
  bit faulted = 1'b0;

  always #5 clk = ~clk;

  qtm_fifo #(
      .Width (Width),
      .Depth (Depth),
      .Macros(1'b1)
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
      $display("TEST FAILED tb_qtm_fifo_ram");
      $finish;
    end
  end

  // Check outputs against the model, then update it
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      if (in_ready !== 1'b0) begin
        $error("cycle %0d: in_ready high during reset or clear", cycle);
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
        $error("cycle %0d: head %06x, expected %06x", cycle, out_data, model[0]);
        errors++;
      end
      if (parity_err !== 1'b0) begin
        $error("cycle %0d: parity error without a fault", cycle);
        errors++;
      end
      if (u_dut.g_macro.bypass_sel_q) begin
        bypassed++;
      end
      if (model.size() == Depth) begin
        full_seen++;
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

  // Flip one bit of the head where it is held, in the macro or in the bypass register, and
  // expect the parity error
  task automatic inject_fault(input bit in_bypass);
    traffic = 1'b0;
    in_valid  <= 1'b0;
    out_ready <= 1'b0;
    @(posedge clk);
    // Start from one word, pushed into the empty FIFO
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    in_valid <= 1'b1;
    in_data  <= Width'($urandom);
    @(posedge clk);
    in_valid <= 1'b0;
    if (!in_bypass) begin
      repeat (2) @(posedge clk);
    end
    @(negedge clk);
    faulted = 1'b1;
    if (in_bypass) begin
      if (!u_dut.g_macro.bypass_sel_q) begin
        $error("cycle %0d: the first word after a clear is not in the bypass register", cycle);
        errors++;
      end
      u_dut.g_macro.bypass_q[3] = ~u_dut.g_macro.bypass_q[3];
      #1;
    end else begin
      u_dut.g_macro.u_ram.g_macros.g_row[0].g_col[0].u_tile.g_32x46.u_macro.mem[
          u_dut.read_ptr_q][3] =
          ~u_dut.g_macro.u_ram.g_macros.g_row[0].g_col[0].u_tile.g_32x46.u_macro.mem[
          u_dut.read_ptr_q][3];
      @(posedge clk);
      #1;
    end
    if (parity_err !== 1'b1) begin
      $error("cycle %0d: flipped head bit in the %s not flagged", cycle,
             in_bypass ? "bypass register" : "macro");
      errors++;
    end else begin
      faults_seen++;
    end
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    faulted = 1'b0;
    @(posedge clk);
    traffic = 1'b1;
  endtask

  initial begin
    $display("tb_qtm_fifo_ram: reset");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase < 8; phase++) begin
      push_percent = (phase % 3 == 0) ? 90 : ((phase % 3 == 1) ? 30 : 60);
      pop_percent  = (phase % 2 == 0) ? 30 : 90;
      $display("tb_qtm_fifo_ram: phase %0d, push %0d%% pop %0d%%, %0d pushed %0d popped", phase,
               push_percent, pop_percent, pushed, popped);
      repeat (PhaseCycles) @(posedge clk);
      case (phase)
        2: begin
          $display("tb_qtm_fifo_ram: clear in mid-traffic");
          clear <= 1'b1;
          @(posedge clk);
          clear <= 1'b0;
        end
        4: begin
          $display("tb_qtm_fifo_ram: reset in mid-traffic");
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
        end
        5: begin
          $display("tb_qtm_fifo_ram: parity fault on the head in the macro");
          inject_fault(1'b0);
        end
        6: begin
          $display("tb_qtm_fifo_ram: parity fault on the head in the bypass register");
          inject_fault(1'b1);
        end
        default: ;
      endcase
    end

    traffic = 1'b0;
    in_valid <= 1'b0;
    @(posedge clk);
    if (errors == 0 && faults_seen == 2 && popped > PhaseCycles && bypassed > 100 &&
        full_seen > 100) begin
      $display(
          "tb_qtm_fifo_ram: %0d pushed, %0d popped, %0d heads from the bypass, %0d full cycles",
          pushed, popped, bypassed, full_seen);
      $display("TEST PASSED tb_qtm_fifo_ram");
    end else begin
      $error("%0d errors, %0d popped, %0d bypassed, %0d full cycles, %0d of 2 faults flagged",
             errors, popped, bypassed, full_seen, faults_seen);
      $display("TEST FAILED tb_qtm_fifo_ram");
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
