// Round-robin arbiter testbench

module tb_qtm_rr_arb;

  localparam int unsigned Num = 5;
  localparam int unsigned NumCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Num-1:0] req = '0;
  logic advance = 1'b0;
  logic [Num-1:0] gnt;

  int unsigned errors = 0;
  int unsigned grants[Num];
  int last = Num - 1;

  always #5 clk = ~clk;

  qtm_rr_arb #(
      .Num(Num)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .advance_i(advance),
      .gnt_o    (gnt)
  );

  // Search from the requester after the last one granted
  function automatic logic [Num-1:0] model_grant(input logic [Num-1:0] request, input int from);
    for (int i = 1; i <= Num; i++) begin
      int index = (from + i) % Num;
      if (request[index]) return Num'(1) << index;
    end
    return '0;
  endfunction

  initial begin
    logic [Num-1:0] want;
    $display("tb_qtm_rr_arb: reset");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    foreach (grants[i]) grants[i] = 0;

    $display("tb_qtm_rr_arb: %0d cycles of random requests", NumCycles);
    for (int n = 0; n < NumCycles; n++) begin
      req <= (n < NumCycles / 4) ? '1 : Num'($urandom);
      advance <= ($urandom_range(4) != 0);
      if (n == NumCycles / 2) begin
        $display("tb_qtm_rr_arb: reset in mid-traffic");
        rst_n <= 1'b0;
      end
      if (n == NumCycles / 2 + 2) rst_n <= 1'b1;
      #1;
      if (!rst_n) begin
        last = Num - 1;
      end else begin
        want = model_grant(req, last);
        if (gnt !== want || !$onehot0(gnt)) begin
          $error("cycle %0d: req %b grant %b, expected %b", n, req, gnt, want);
          errors++;
        end
        for (int i = 0; i < Num; i++) if (gnt[i]) grants[i]++;
        if (advance && gnt != '0) begin
          for (int i = 0; i < Num; i++) if (gnt[i]) last = i;
        end
      end
      @(posedge clk);
    end

    for (int i = 0; i < Num; i++) begin
      $display("tb_qtm_rr_arb: requester %0d granted %0d times", i, grants[i]);
      if (grants[i] < NumCycles / (2 * Num)) begin
        $error("requester %0d starved", i);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_qtm_rr_arb");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED tb_qtm_rr_arb");
    end
    $finish;
  end

endmodule
