// SECDED encoder and decoder testbench

module tb_qtm_secded;

  localparam int unsigned DataWidth = 256;
  localparam int unsigned AddrWidth = 9;
  localparam int unsigned CheckWidth = 10;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned SingleWords = 8;
  localparam int unsigned DoubleErrors = 4000;
  localparam int unsigned AddrErrors = 2000;
  localparam int unsigned WatchdogCycles = 20000;

  typedef enum int {
    EXPECT_CLEAN,
    EXPECT_CORRECTED,
    EXPECT_UNCORRECTABLE
  } outcome_e;

  typedef struct {
    logic [DataWidth-1:0] data;
    outcome_e outcome;
    int unsigned cycle;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [DataWidth-1:0] enc_data = '0;
  logic [AddrWidth-1:0] enc_addr = '0;
  logic [CheckWidth-1:0] enc_check;
  logic dec_valid = 1'b0;
  logic [DataWidth-1:0] dec_data = '0;
  logic [CheckWidth-1:0] dec_check = '0;
  logic [AddrWidth-1:0] dec_addr = '0;
  logic out_valid;
  logic [DataWidth-1:0] out_data;
  logic corrected;
  logic uncorrectable;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  expect_t expected[$];

  always #5 clk = ~clk;

  qtm_secded_enc u_enc (
      .data_i (enc_data),
      .addr_i (enc_addr),
      .check_o(enc_check)
  );

  qtm_secded_dec u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .valid_i        (dec_valid),
      .data_i         (dec_data),
      .check_i        (dec_check),
      .addr_i         (dec_addr),
      .valid_o        (out_valid),
      .data_o         (out_data),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED tb_qtm_secded");
      $finish;
    end
  end

  // Compare each decoded word with its expected outcome
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("unexpected decoder output");
        errors++;
      end else begin
        automatic expect_t item = expected.pop_front();
        automatic logic want_corrected = (item.outcome == EXPECT_CORRECTED);
        automatic logic want_uncorrectable = (item.outcome == EXPECT_UNCORRECTABLE);
        if (corrected !== want_corrected || uncorrectable !== want_uncorrectable ||
            cycle != item.cycle ||
            (item.outcome != EXPECT_UNCORRECTABLE && out_data !== item.data)) begin
          $error("word %0d: corrected %b uncorrectable %b at cycle %0d, expected outcome %0d at %0d",
                 checked, corrected, uncorrectable, cycle, item.outcome, item.cycle);
          errors++;
        end
        checked++;
      end
    end
  end

  // Encode a word, flip the given code bits, present it with a read address
  task automatic send(input logic [DataWidth-1:0] data, input logic [AddrWidth-1:0] write_addr,
                      input logic [AddrWidth-1:0] read_addr, input logic [CodeWidth-1:0] flips,
                      input outcome_e outcome);
    logic [CodeWidth-1:0] code;
    expect_t item;
    enc_data = data;
    enc_addr = write_addr;
    #1;
    code = {enc_check, data} ^ flips;
    dec_valid <= 1'b1;
    dec_data  <= code[DataWidth-1:0];
    dec_check <= code[CodeWidth-1:DataWidth];
    dec_addr  <= read_addr;
    @(posedge clk);
    item.data = data;
    item.outcome = outcome;
    item.cycle = cycle + 2;
    expected.push_back(item);
    if ($urandom_range(7) == 0) begin
      dec_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] value;
    for (int i = 0; i < DataWidth / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  initial begin
    logic [DataWidth-1:0] data;
    logic [AddrWidth-1:0] addr;
    logic [AddrWidth-1:0] other_addr;
    logic [CodeWidth-1:0] flips;
    int unsigned first_bit;
    int unsigned second_bit;

    $display("tb_qtm_secded: reset");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("tb_qtm_secded: clean words");
    send('0, '0, '0, '0, EXPECT_CLEAN);
    send('1, '1, '1, '0, EXPECT_CLEAN);
    for (int n = 0; n < 200; n++) begin
      addr = AddrWidth'($urandom);
      send(random_data(), addr, addr, '0, EXPECT_CLEAN);
    end

    $display("tb_qtm_secded: every single-bit error on %0d words", SingleWords);
    for (int n = 0; n < SingleWords; n++) begin
      data = (n == 0) ? '0 : random_data();
      addr = AddrWidth'($urandom);
      for (int unsigned b = 0; b < CodeWidth; b++) begin
        flips = '0;
        flips[b] = 1'b1;
        send(data, addr, addr, flips, EXPECT_CORRECTED);
      end
    end

    $display("tb_qtm_secded: %0d random double-bit errors", DoubleErrors);
    for (int n = 0; n < DoubleErrors; n++) begin
      first_bit = $urandom_range(CodeWidth - 1);
      do second_bit = $urandom_range(CodeWidth - 1); while (second_bit == first_bit);
      flips = '0;
      flips[first_bit] = 1'b1;
      flips[second_bit] = 1'b1;
      addr = AddrWidth'($urandom);
      send(random_data(), addr, addr, flips, EXPECT_UNCORRECTABLE);
    end

    $display("tb_qtm_secded: every single address bit, then %0d random address errors",
             AddrErrors);
    for (int unsigned b = 0; b < AddrWidth; b++) begin
      addr = AddrWidth'($urandom);
      send(random_data(), addr, addr ^ (AddrWidth'(1) << b), '0, EXPECT_UNCORRECTABLE);
    end
    for (int n = 0; n < AddrErrors; n++) begin
      addr = AddrWidth'($urandom);
      do other_addr = AddrWidth'($urandom); while (other_addr == addr);
      send(random_data(), addr, other_addr, '0, EXPECT_UNCORRECTABLE);
    end

    dec_valid <= 1'b0;
    repeat (5) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%0d words missing", expected.size());
      errors++;
    end
    if (errors == 0 && checked > DoubleErrors + AddrErrors) begin
      $display("tb_qtm_secded: %0d words checked", checked);
      $display("TEST PASSED tb_qtm_secded");
    end else begin
      $error("%0d errors, %0d checked", errors, checked);
      $display("TEST FAILED tb_qtm_secded");
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [1:0] control_bits;

  assign control_bits = {
      dec_valid,
      out_valid
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      $error("unknown valid, ready, flag or halt: %b", control_bits);
      errors++;
    end
  end
endmodule
