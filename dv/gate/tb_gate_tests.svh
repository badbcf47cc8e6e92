// Gate-level test scenarios, selected by +test=NAME

qtm_env_cfg cfg;
qtm_env env;
string test_name;
int test_errors;

// Count a test-level failure
function automatic void fail(string text);
  $error("%s: %s", test_name, text);
  test_errors++;
endfunction

// Hold the global reset, then release it
task automatic reset_hub(int unsigned cycles = 8);
  rst_ni <= 1'b0;
  repeat (cycles) @(posedge clk_i);
  rst_ni <= 1'b1;
  reset_release = cycle + 1;
endtask

task automatic bring_up();
  env.idle();
  reset_hub(10);
  env.regs.configure();
  $display("[%0d] %s: hub configured and enabled", cycle, test_name);
endtask

task automatic expect_membership(string when);
  bit [ApbDataWidth-1:0] status;
  env.regs.read_status(status);
  if (!env.ref_model.halt && status[qtm_reg_pkg::StatusLiveLsb+:NumSlices] != env.ref_model.final_live)
    fail($sformatf("%s: live mask %03b, expected %03b", when, status[qtm_reg_pkg::StatusLiveLsb+:NumSlices],
                   env.ref_model.final_live));
  if (status[qtm_reg_pkg::StatusHaltLsb] != env.ref_model.halt)
    fail($sformatf("%s: STATUS.HALT %0d, expected %0d", when, status[qtm_reg_pkg::StatusHaltLsb],
                   env.ref_model.halt));
  if (halt_o != env.ref_model.halt) fail($sformatf("%s: halt_o %0d, expected %0d", when, halt_o, env.ref_model.halt));
endtask

task automatic finish_test(bit complete = 1);
  int total;
  env.final_check(complete);
  expect_membership("end of test");
  total = env.errors() + test_errors;
  $display("[%0d] %s: %0d errors", cycle, test_name, total);
  if (total == 0) $display("TEST PASSED tb_gate");
  else $display("TEST FAILED tb_gate (%s, %0d errors)", test_name, total);
  $finish;
endtask

// Scenarios -----------------------------------------------------------------

// Slices write and read through the voter while the transmit sinks stall
task automatic test_pio_out();
  int unsigned skews[NumSlices];
  cfg.num_ops = 120;
  cfg.tx_stall_percent = 20;
  env.build_program(cfg.num_ops);
  env.draw_skews(skews);
  env.deal(skews);
  bring_up();
  env.run_slices();
  $display("[%0d] %s: slices done", cycle, test_name);
  env.wait_quiet();
  finish_test();
endtask

// From unknown values through the reset sequence, then idle and configured
task automatic test_reset_x();
  int unsigned unknown_cycles = 0;
  env.idle();

  // Check the control outputs through reset and the idle cycles after it
  fork
    begin
      reset_hub(10);
      repeat (200) @(posedge clk_i);
    end
    forever begin
      @(negedge clk_i);
      if (control_checked && $isunknown({slice_control, port_control, status_control})) begin
        if (unknown_cycles == 0) fail($sformatf("control outputs unknown after reset:%s", unknown_controls()));
        unknown_cycles++;
      end
    end
  join_any
  disable fork;
  $display("[%0d] %s: %0d cycles with an unknown control output in and after reset", cycle, test_name,
           unknown_cycles);
  check_reset_registers("200 cycles after reset");

  // Configure through the register block, which reads back every register it writes
  env.regs.configure();
  repeat (50) @(posedge clk_i);
  if ($isunknown({slice_control, port_control, status_control}))
    fail($sformatf("control outputs unknown after configuration:%s", unknown_controls()));
  check_reset_registers("after configuration");
  if (halt_o !== 1'b0) fail($sformatf("halt_o is %b after reset, expected 0", halt_o));
  if (irq_o !== '0) fail($sformatf("irq_o is %b after reset, expected 0", irq_o));
  $display("[%0d] %s: %0d errors", cycle, test_name, test_errors);
  if (test_errors == 0) $display("TEST PASSED tb_gate");
  else $display("TEST FAILED tb_gate (%s, %0d errors)", test_name, test_errors);
  $finish;
endtask

// Name the registers with a reset that are unknown, from the list beside the netlist
task automatic check_reset_registers(string when);
  int unsigned unknown = 0;
  string path;
  string names[$];
  if ($isunknown(reset_registers)) begin
    int handle;
    string line;
    if (!$value$plusargs("registers=%s", path)) fail("no +registers= list of register names");
    handle = $fopen(path, "r");
    if (handle == 0) fail($sformatf("cannot read %s", path));
    for (int i = 0; i < ResetRegisters; i++) begin
      line = "";
      if (handle != 0) void'($fgets(line, handle));
      if ($isunknown(reset_registers[i])) begin
        unknown++;
        names.push_back(line.substr(0, line.len() - 2));
      end
    end
    if (handle != 0) $fclose(handle);
    foreach (names[i]) $display("%s: unknown register %s %s", test_name, names[i], when);
    fail($sformatf("%0d of %0d registers with a reset unknown %s", unknown, ResetRegisters, when));
  end
  $display("[%0d] %s: %0d of %0d registers with a reset unknown %s", cycle, test_name, unknown, ResetRegisters,
           when);
endtask

// Dispatch ------------------------------------------------------------------

initial begin : main
  virtual qtm_tb_pio_if pio_v[NumSlices];
  virtual qtm_tb_mem_if mem_v[NumSlices];
  virtual qtm_tb_stream_if tx_v[NumPorts];
  virtual qtm_tb_stream_if rx_v[NumPorts];
  pio_v[0] = pio[0];
  pio_v[1] = pio[1];
  pio_v[2] = pio[2];
  mem_v[0] = mem[0];
  mem_v[1] = mem[1];
  mem_v[2] = mem[2];
  tx_v[0] = tx[0];
  tx_v[1] = tx[1];
  rx_v[0] = rx[0];
  rx_v[1] = rx[1];
  cfg = new();
  cfg.from_plusargs();
  if (!$value$plusargs("test=%s", test_name)) test_name = "top_pio_out";
  env = new(cfg, pio_v, mem_v, tx_v, rx_v, apb);
  env.idle();
  env.start();
  $display("[%0d] %s: start", cycle, test_name);
  case (test_name)
    "top_pio_out": test_pio_out();
    "gate_reset_x": test_reset_x();
    default: begin
      $error("unknown test %s", test_name);
      $display("TEST FAILED tb_gate (unknown test)");
      $finish;
    end
  endcase
end

// Cycle watchdog
initial begin : watchdog
  wait (cfg != null);
  forever begin
    @(posedge clk_i);
    if (cycle % 2000 == 0 && env != null) env.progress();
    if (cycle > cfg.watchdog_cycles) begin
      env.progress();
      $error("watchdog: %s still running after %0d cycles", test_name, cycle);
      $display("TEST FAILED tb_gate (watchdog)");
      $finish;
    end
  end
end
