// CRC-32 engine testbench

module tb_qtm_crc32;

  import "DPI-C" function int unsigned qtm_crc32(
    input byte unsigned bytes[],
    input int len
  );

  localparam int unsigned NumPackets = 600;
  localparam int unsigned MaxBytes = 528;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned Latency = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  logic first = 1'b0;
  logic last = 1'b0;
  logic [127:0] data = '0;
  logic [15:0] keep = '0;
  logic valid_out;
  logic [31:0] crc;
  logic gap;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned expected_crc[$];
  int unsigned expected_cycle[$];
  bit expected_any[$];
  logic expected_gap[$];  // x where the flag is undefined
  int unsigned gap_packets = 0;
  int unsigned spread_packets = 0;

  always #5 clk = ~clk;

  qtm_crc32 u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .first_i(first),
      .last_i (last),
      .data_i (data),
      .keep_i (keep),
      .valid_o(valid_out),
      .crc_o  (crc),
      .gap_o  (gap)
  );

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED tb_qtm_crc32");
      $finish;
    end
  end

  // Check every result and its latency
  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      if (expected_crc.size() == 0) begin
        $error("unexpected result %08x", crc);
        errors++;
      end else begin
        automatic int unsigned want = expected_crc.pop_front();
        automatic int unsigned when = expected_cycle.pop_front();
        automatic bit any = expected_any.pop_front();
        automatic logic want_gap = expected_gap.pop_front();
        if ((crc !== want && !any) || cycle != when) begin
          $error("packet %0d: crc %08x at cycle %0d, expected %08x at cycle %0d", checked, crc,
                 cycle, want, when);
          errors++;
        end
        if (gap !== want_gap && want_gap !== 1'bx) begin
          $error("packet %0d: gap %b, expected %b", checked, gap, want_gap);
          errors++;
        end
        checked++;
      end
    end
  end

  // Drive one beat, with random idle cycles before it
  task automatic send_beat(input logic [127:0] beat_data, input logic [15:0] beat_keep,
                           input logic beat_first, input logic beat_last, input bit gaps);
    if (gaps) begin
      while ($urandom_range(
          3
      ) == 0) begin
        valid <= 1'b0;
        data  <= {4{$urandom}};
        keep  <= 16'($urandom);
        first <= 1'($urandom);
        last  <= 1'($urandom);
        @(posedge clk);
      end
    end
    valid <= 1'b1;
    data  <= beat_data;
    keep  <= beat_keep;
    first <= beat_first;
    last  <= beat_last;
    @(posedge clk);
  endtask

  task automatic send_packet(input int unsigned length, input bit trailing_empty, input bit gaps);
    // A fixed-size array, because Verilator passes no dynamic array to an open array argument
    byte unsigned bytes[MaxBytes];
    int unsigned beats;
    int unsigned total_beats;
    foreach (bytes[i]) bytes[i] = 8'($urandom);
    beats = (length == 0) ? 1 : (length + 15) / 16;
    total_beats = beats + (trailing_empty ? 1 : 0);
    for (int unsigned b = 0; b < total_beats; b++) begin
      logic [127:0] beat_data;
      logic [ 15:0] beat_keep;
      beat_data = {4{$urandom}};
      beat_keep = '0;
      for (int unsigned i = 0; i < 16; i++) begin
        if (16 * b + i < length) begin
          beat_data[8*i+:8] = bytes[16*b+i];
          beat_keep[i] = 1'b1;
        end
      end
      if (b == total_beats - 1) begin
        expected_crc.push_back(qtm_crc32(bytes, int'(length)));
        expected_any.push_back(1'b0);
        expected_gap.push_back(1'b0);
      end
      send_beat(beat_data, beat_keep, b == 0, b == total_beats - 1, gaps);
      if (b == total_beats - 1) begin
        expected_cycle.push_back(cycle + Latency);
      end
    end
  endtask

  // Reset the engine after the first beats of a packet while the source finishes the packet.
  // The tail's result has no defined value, but its timing and every later result do.
  task automatic send_cut_packet(input int unsigned beats, input int unsigned cut);
    valid <= 1'b0;
    repeat (Latency + 2) @(posedge clk);
    for (int unsigned b = 0; b < beats; b++) begin
      if (b == cut) begin
        valid <= 1'b0;
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
      if (b == beats - 1) begin
        expected_crc.push_back(0);
        expected_any.push_back(1'b1);
        expected_gap.push_back(1'bx);
      end
      send_beat({4{$urandom}}, (b == beats - 1) ? 16'h00ff : 16'hffff, b == 0, b == beats - 1,
                1'b0);
      if (b == beats - 1) expected_cycle.push_back(cycle + Latency);
    end
  endtask

  // Spread a packet over beats with null beats among them, and with partial beats anywhere when
  // loose. A marked byte after an unmarked one of a beat that is not null is a gap, which leaves
  // the CRC undefined.
  task automatic send_spread(input int unsigned length, input bit loose);
    byte unsigned bytes[MaxBytes];
    logic [15:0] keeps[$];
    int unsigned placed;
    int unsigned next_byte;
    bit hole;
    bit has_gap;
    foreach (bytes[i]) bytes[i] = 8'($urandom);

    // Pick the keeps until every byte is placed
    placed = 0;
    while (placed < length || keeps.size() == 0) begin
      logic [15:0] keep_value;
      case (loose ? $urandom_range(9) : $urandom_range(5))
        0, 1, 2, 3: keep_value = '1;
        4, 5: keep_value = '0;
        6, 7: keep_value = 16'((17'd1 << $urandom_range(16)) - 1);
        default: keep_value = 16'($urandom);
      endcase
      for (int i = 0; i < 16; i++) begin
        if (keep_value[i]) begin
          if (placed < length) placed++;
          else keep_value[i] = 1'b0;
        end
      end
      keeps.push_back(keep_value);
    end
    while ($urandom_range(3) == 0) keeps.push_back('0);

    // Walk the marked lanes in stream order
    hole = 1'b0;
    has_gap = 1'b0;
    foreach (keeps[b]) begin
      if (keeps[b] != '0) begin
        for (int i = 0; i < 16; i++) begin
          if (!keeps[b][i]) hole = 1'b1;
          else if (hole) has_gap = 1'b1;
        end
      end
    end
    spread_packets++;
    if (has_gap) gap_packets++;

    next_byte = 0;
    foreach (keeps[b]) begin
      logic [127:0] beat_data;
      beat_data = {4{$urandom}};
      for (int i = 0; i < 16; i++) begin
        if (keeps[b][i]) begin
          beat_data[8*i+:8] = bytes[next_byte];
          next_byte++;
        end
      end
      if (b == keeps.size() - 1) begin
        expected_crc.push_back(qtm_crc32(bytes, int'(length)));
        expected_any.push_back(has_gap);
        expected_gap.push_back(has_gap);
      end
      send_beat(beat_data, keeps[b], b == 0, b == keeps.size() - 1, 1'b1);
      if (b == keeps.size() - 1) expected_cycle.push_back(cycle + Latency);
    end
  endtask

  initial begin
    int unsigned length;
    $display("tb_qtm_crc32: reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("tb_qtm_crc32: directed lengths 0 to 40 and 500 to 528");
    for (int unsigned l = 0; l <= 40; l++) send_packet(l, 1'b0, 1'b0);
    for (int unsigned l = 500; l <= MaxBytes; l++) send_packet(l, l % 3 == 0, 1'b0);

    if ($test$plusargs("reset_mid_packet")) begin
      $display("tb_qtm_crc32: resets in mid-packet, each followed by whole packets");
      for (int unsigned n = 0; n < 40; n++) begin
        send_cut_packet($urandom_range(3, 8), $urandom_range(1, 2));
        for (int unsigned k = 0; k < 4; k++) send_packet($urandom_range(MaxBytes), 1'b0, 1'b1);
      end
    end

    $display("tb_qtm_crc32: %0d packets of random tkeep", NumPackets);
    for (int unsigned n = 0; n < NumPackets; n++) begin
      send_spread(($urandom_range(4) == 0) ? $urandom_range(20) : $urandom_range(MaxBytes), n % 2);
    end
    $display("tb_qtm_crc32: %0d of them with a gap", gap_packets);
    if (gap_packets < NumPackets / 4 || spread_packets - gap_packets < NumPackets / 4) begin
      $error("%0d of %0d packets with a gap, too few of one kind", gap_packets, spread_packets);
      errors++;
    end

    $display("tb_qtm_crc32: %0d random packets", NumPackets);
    for (int unsigned n = 0; n < NumPackets; n++) begin
      length = ($urandom_range(4) == 0) ? $urandom_range(16) : $urandom_range(MaxBytes);
      send_packet(length, $urandom_range(3) == 0, $urandom_range(1) == 0);
      if (n % 100 == 99) $display("tb_qtm_crc32: %0d packets sent, %0d checked", n + 1, checked);
    end
    valid <= 1'b0;
    repeat (6) @(posedge clk);

    if (expected_crc.size() != 0) begin
      $error("%0d results missing", expected_crc.size());
      errors++;
    end
    if (errors == 0 && checked > 2 * NumPackets) begin
      $display("tb_qtm_crc32: %0d packets checked", checked);
      $display("TEST PASSED tb_qtm_crc32");
    end else begin
      $error("%0d errors, %0d checked", errors, checked);
      $display("TEST FAILED tb_qtm_crc32");
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [1:0] control_bits;

  assign control_bits = {
      valid,
      valid_out
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      $error("unknown valid, ready, flag or halt: %b", control_bits);
      errors++;
    end
  end
endmodule
