// Two-rail checker testbench

module tb_qtm_tworail;

  localparam int unsigned NumEnvs = 6;

  logic clk = 1'b0;
  int errors[NumEnvs];
  int faults[NumEnvs];
  bit done[NumEnvs];

  always #5 clk = ~clk;

  tb_qtm_tworail_env #(
      .Num(1)
  ) u_tree1 (
      .clk   (clk),
      .errors(errors[0]),
      .faults(faults[0]),
      .done  (done[0])
  );

  tb_qtm_tworail_env #(
      .Num(2)
  ) u_tree2 (
      .clk   (clk),
      .errors(errors[1]),
      .faults(faults[1]),
      .done  (done[1])
  );

  tb_qtm_tworail_env #(
      .Num(3)
  ) u_tree3 (
      .clk   (clk),
      .errors(errors[2]),
      .faults(faults[2]),
      .done  (done[2])
  );

  tb_qtm_tworail_env #(
      .Num(5)
  ) u_tree5 (
      .clk   (clk),
      .errors(errors[3]),
      .faults(faults[3]),
      .done  (done[3])
  );

  tb_qtm_tworail_env #(
      .Num(8)
  ) u_tree8 (
      .clk   (clk),
      .errors(errors[4]),
      .faults(faults[4]),
      .done  (done[4])
  );

  tb_qtm_tworail_env #(
      .Num(13)
  ) u_tree13 (
      .clk   (clk),
      .errors(errors[5]),
      .faults(faults[5]),
      .done  (done[5])
  );

  initial begin
    automatic int total_errors = 0;
    $display("tb_qtm_tworail: trees of 1, 2, 3, 5, 8 and 13 pairs");
    for (int i = 0; i < NumEnvs; i++) begin
      wait (done[i]);
      $display("tb_qtm_tworail: tree %0d done, %0d single-rail faults applied, %0d errors", i,
               faults[i], errors[i]);
      total_errors += errors[i];
    end
    if (total_errors == 0) begin
      $display("TEST PASSED tb_qtm_tworail");
    end else begin
      $error("%0d errors", total_errors);
      $display("TEST FAILED tb_qtm_tworail");
    end
    $finish;
  end

  initial begin
    #1000000;
    $error("watchdog expired");
    $display("TEST FAILED tb_qtm_tworail");
    $finish;
  end

endmodule
