// RAM wrapper testbench

module tb_qtm_ram;

  localparam int unsigned NumEnvs = 8;
  localparam int unsigned WatchdogCycles = 20000;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int errors[NumEnvs];
  int reads[NumEnvs];
  int collisions[NumEnvs];
  bit done[NumEnvs];

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED tb_qtm_ram");
      $finish;
    end
  end

  // Flops, one macro pair, and a 2 x 2 grid of macros
  tb_qtm_ram_1p_env #(
      .Width(24),
      .Depth(32)
  ) u_1p_flops (
      .clk   (clk),
      .errors(errors[0]),
      .reads (reads[0]),
      .done  (done[0])
  );

  tb_qtm_ram_1p_env #(
      .Width(266),
      .Depth(64)
  ) u_1p_buffer (
      .clk   (clk),
      .errors(errors[1]),
      .reads (reads[1]),
      .done  (done[1])
  );

  tb_qtm_ram_1p_env #(
      .Width(96),
      .Depth(512)
  ) u_1p_grid (
      .clk   (clk),
      .errors(errors[2]),
      .reads (reads[2]),
      .done  (done[2])
  );

  tb_qtm_ram_1p_env #(
      .Width(300),
      .Depth(40)
  ) u_1p_odd (
      .clk   (clk),
      .errors(errors[3]),
      .reads (reads[3]),
      .done  (done[3])
  );

  assign collisions[0] = 0;
  assign collisions[1] = 0;
  assign collisions[2] = 0;
  assign collisions[3] = 0;

  // Flops and each register file shape
  tb_qtm_ram_1r1w_env #(
      .Width(20),
      .Depth(24)
  ) u_1r1w_flops (
      .clk       (clk),
      .errors    (errors[4]),
      .reads     (reads[4]),
      .collisions(collisions[4]),
      .done      (done[4])
  );

  tb_qtm_ram_1r1w_env #(
      .Width(184),
      .Depth(32)
  ) u_1r1w_table (
      .clk       (clk),
      .errors    (errors[5]),
      .reads     (reads[5]),
      .collisions(collisions[5]),
      .done      (done[5])
  );

  tb_qtm_ram_1r1w_env #(
      .Width(64),
      .Depth(128)
  ) u_1r1w_seq (
      .clk       (clk),
      .errors    (errors[6]),
      .reads     (reads[6]),
      .collisions(collisions[6]),
      .done      (done[6])
  );

  tb_qtm_ram_1r1w_env #(
      .Width(70),
      .Depth(300)
  ) u_1r1w_grid (
      .clk       (clk),
      .errors    (errors[7]),
      .reads     (reads[7]),
      .collisions(collisions[7]),
      .done      (done[7])
  );

  initial begin
    automatic int total_errors = 0;
    automatic bit enough = 1'b1;
    $display("tb_qtm_ram: random traffic on %0d wrappers", NumEnvs);
    for (int i = 0; i < NumEnvs; i++) begin
      wait (done[i]);
      $display("tb_qtm_ram: wrapper %0d done, %0d reads checked, %0d read-write collisions, %0d errors",
               i, reads[i], collisions[i], errors[i]);
      total_errors += errors[i];
      if (reads[i] < 500 || (i >= 4 && collisions[i] < 20)) enough = 1'b0;
    end
    if (total_errors == 0 && enough) begin
      $display("TEST PASSED tb_qtm_ram");
    end else begin
      $error("%0d errors, enough traffic %b", total_errors, enough);
      $display("TEST FAILED tb_qtm_ram");
    end
    $finish;
  end

endmodule
