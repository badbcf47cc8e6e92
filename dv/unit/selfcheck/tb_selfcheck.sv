// Self-check testbench

module tb_selfcheck;
  import qtm_pkg::*;

  localparam int NumFatal = 3;
  localparam int NumRails = 5;
  localparam logic [NumFatal-1:0] ReportedFatal = 3'b010;
  localparam longint Watchdog = 10_000;

  logic clk;
  logic rst_n;
  logic [NumFatal-1:0] fatal;
  logic [NumRails-1:0][1:0] rails;
  logic halt_req;
  logic freeze;
  logic halted;
  logic halted_b;
  bit register_forced = 1'b0;
  longint cycle;
  int errors;
  evt_t evt_log[$];

  qtm_evt_if evt ();

  qtm_selfcheck #(
      .NumFatal(NumFatal),
      .NumRails(NumRails),
      .ReportedFatal(ReportedFatal)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .fatal_i   (fatal),
      .rails_i   (rails),
      .halt_req_i(halt_req),
      .freeze_o  (freeze),
      .halt_o    (halted),
      .halt_b_o  (halted_b),
      .evt       (evt)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $error("cycle watchdog expired");
      $display("TEST FAILED tb_selfcheck");
      $finish;
    end
    if (rst_n && evt.evt.valid) begin
      evt_log.push_back(evt.evt);
    end
    if (!register_forced && halted_b !== halted) begin
      fail("the second halt line differs from the halt");
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic good_inputs();
    fatal = '0;
    halt_req = 1'b0;
    for (int r = 0; r < NumRails; r++) begin
      rails[r] = (r % 2 == 0) ? 2'b01 : 2'b10;
    end
  endtask

  task automatic restart(input string name);
    $display("[%0d] case %s", cycle, name);
    rst_n = 1'b0;
    good_inputs();
    @(negedge clk);
    if (freeze || halted) begin
      fail("freeze or halt high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    evt_log.delete();
    repeat (5) @(negedge clk);
    if (freeze || halted) begin
      fail("freeze or halt without an error");
    end
  endtask

  // Raise one error for one cycle and time the freeze
  task automatic pulse_and_check(input evt_code_e code, input int reports = 1);
    int delay;
    @(negedge clk);
    good_inputs();
    delay = 0;
    while (!freeze && delay < 5) begin
      delay++;
      @(negedge clk);
    end
    if (!freeze || !halted) begin
      fail("no freeze");
    end else begin
      $display("  freeze %0d cycles after the error", delay + 1);
      if (delay + 1 > 2) begin
        fail("freeze later than two cycles");
      end
    end
    repeat (10) @(negedge clk);
    if (!freeze || !halted) begin
      fail("halt did not stay");
    end
    $display("  %0d events", evt_log.size());
    if (evt_log.size() != reports) begin
      fail($sformatf("expected %0d events, got %0d", reports, evt_log.size()));
    end else if (reports != 0 && evt_log[0].code != code) begin
      fail($sformatf("expected event %0d, got %0d", code, evt_log[0].code));
    end
  endtask

  // Check the information word of the single report
  task automatic expect_info(input logic [23:0] info);
    if (evt_log.size() == 1 && evt_log[0].info !== info) begin
      fail($sformatf("information word %06h, expected %06h", evt_log[0].info, info));
    end
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    good_inputs();

    restart("fatal");
    fatal[2] = 1'b1;
    pulse_and_check(EVT_PARITY_FATAL);
    expect_info(24'h000402);

    // A flag whose unit logs its own event halts without a second report
    restart("reported_fatal");
    fatal[1] = 1'b1;
    pulse_and_check(EVT_PARITY_FATAL, 0);

    restart("reported_then_other_fatal");
    fatal[1] = 1'b1;
    @(negedge clk);
    fatal[0] = 1'b1;
    pulse_and_check(EVT_PARITY_FATAL, 0);

    restart("reported_with_other_fatal");
    fatal[1] = 1'b1;
    fatal[0] = 1'b1;
    pulse_and_check(EVT_PARITY_FATAL);
    expect_info(24'h000302);

    restart("reported_with_rail");
    fatal[1] = 1'b1;
    rails[4] = 2'b00;
    pulse_and_check(EVT_TWORAIL);
    expect_info(24'h000203);

    restart("reported_with_halt_request");
    fatal[1] = 1'b1;
    halt_req = 1'b1;
    pulse_and_check(EVT_HALT);
    expect_info(24'h000206);

    restart("rail_00");
    rails[3] = 2'b00;
    pulse_and_check(EVT_TWORAIL);

    restart("rail_11");
    rails[0] = 2'b11;
    pulse_and_check(EVT_TWORAIL);

    restart("halt_request");
    halt_req = 1'b1;
    pulse_and_check(EVT_HALT);
    expect_info(24'h000004);

    restart("good_codes");
    for (int i = 0; i < 40; i++) begin
      for (int r = 0; r < NumRails; r++) begin
        rails[r] = $urandom_range(0, 1) ? 2'b01 : 2'b10;
      end
      @(negedge clk);
    end
    good_inputs();
    repeat (3) @(negedge clk);
    if (freeze || halted || evt_log.size() != 0) begin
      fail("good rail codes raised halt");
    end

    // Either halt register alone must still freeze the hub
    restart("halt_register_stuck");
    register_forced = 1'b1;
    force u_dut.halt_q = 1'b0;
    fatal[0] = 1'b1;
    pulse_and_check(EVT_PARITY_FATAL);
    release u_dut.halt_q;

    restart("run_register_stuck");
    force u_dut.run_q = 1'b1;
    rails[1] = 2'b11;
    pulse_and_check(EVT_TWORAIL);
    release u_dut.run_q;
    register_forced = 1'b0;

    restart("reset_clears");
    if (freeze || halted) begin
      fail("reset did not clear the halt");
    end

    rst_n = 1'b0;
    @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED tb_selfcheck");
    end else begin
      $display("TEST FAILED tb_selfcheck (%0d errors)", errors);
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [NumFatal + 3:0] control_bits;

  assign control_bits = {
      evt.evt.valid,
      fatal,
      halt_req,
      freeze,
      halted
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
