// Register slice testbench

module tb_qtm_reg_slice;

  localparam int unsigned Width = 32;
  localparam int unsigned NumCycles = 20000;
  localparam int unsigned WatchdogCycles = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [Width-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [Width-1:0] out_data;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned streaming_beats = 0;
  int unsigned push_percent = 100;
  int unsigned pop_percent = 100;
  logic [Width-1:0] model[$];

  always #5 clk = ~clk;

  qtm_reg_slice #(
      .Width(Width)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED tb_qtm_reg_slice");
      $finish;
    end
  end

  // Check order and data, and drive random handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready !== 1'b0) begin
        $error("in_ready high during reset");
        errors++;
      end
      model.delete();
    end else begin
      if (out_valid && out_ready) begin
        if (model.size() == 0 || out_data !== model[0]) begin
          $error("cycle %0d: got %08x, expected %08x", cycle, out_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        passed++;
        if (push_percent == 100 && pop_percent == 100) streaming_beats++;
      end
      if (in_valid && in_ready) model.push_back(in_data);
      if (model.size() > 2) begin
        $error("cycle %0d: %0d beats held", cycle, model.size());
        errors++;
      end
    end
    if (!in_valid || in_ready) begin
      in_valid <= ($urandom_range(99) < push_percent);
      in_data  <= $urandom;
    end
    out_ready <= ($urandom_range(99) < pop_percent);
  end

  initial begin
    int unsigned start;
    $display("tb_qtm_reg_slice: reset");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    $display("tb_qtm_reg_slice: full rate");
    start = passed;
    repeat (1000) @(posedge clk);
    if (passed - start < 995) begin
      $error("only %0d beats in 1000 cycles at full rate", passed - start);
      errors++;
    end

    for (int phase = 0; phase < 6; phase++) begin
      push_percent = (phase % 2 == 0) ? 50 : 90;
      pop_percent  = (phase % 3 == 0) ? 40 : 80;
      $display("tb_qtm_reg_slice: phase %0d, push %0d%% pop %0d%%, %0d beats so far", phase,
               push_percent, pop_percent, passed);
      repeat (NumCycles / 6) @(posedge clk);
      if (phase == 3) begin
        $display("tb_qtm_reg_slice: reset in mid-traffic");
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    if (errors == 0 && passed > NumCycles / 3) begin
      $display("tb_qtm_reg_slice: %0d beats checked", passed);
      $display("TEST PASSED tb_qtm_reg_slice");
    end else begin
      $error("%0d errors, %0d beats", errors, passed);
      $display("TEST FAILED tb_qtm_reg_slice");
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [3:0] control_bits;

  assign control_bits = {
      in_valid,
      in_ready,
      out_valid,
      out_ready
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      $error("unknown valid, ready, flag or halt: %b", control_bits);
      errors++;
    end
  end
endmodule
