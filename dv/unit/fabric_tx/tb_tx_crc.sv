// Transmit CRC testbench

module tb_tx_crc;
  import qtm_pkg::*;
  import qtm_tx_pkg::*;

  import "DPI-C" function int unsigned qtm_crc32(
    input byte unsigned bytes[],
    input int len
  );

  localparam int unsigned NumPackets = 3000;
  localparam int unsigned MaxBytes = MaxPayloadBytes + HeaderBytes;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  logic advance;
  logic in_valid;
  beat_t in_beat;
  logic out_valid;
  beat_t out_beat;
  logic [CrcWidth-1:0] out_crc;
  logic [CrcWidth-1:0] held_crc;

  qtm_tx_crc u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .advance_i(advance),
      .in_valid_i(in_valid),
      .in_beat_i(in_beat),
      .out_valid_o(out_valid),
      .out_beat_o(out_beat),
      .out_crc_o(out_crc),
      .held_crc_o(held_crc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned cycles = 0;
  int unsigned expected[$];

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycles);
      $display("TEST FAILED tb_tx_crc");
      $finish;
    end
  end

  // Drive and check on the falling edge, so that nothing races the DUT's registers. A beat is
  // taken, and an output moves on, at a rising edge with advance high.
  beat_t beats[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      advance  = 1'b1;
      in_valid = 1'b0;
      in_beat  = '0;
    end else begin
      if (in_valid && advance) begin
        void'(beats.pop_front());
      end
      advance = ($urandom_range(0, 4) != 0);

      // Compare each finished CRC with zlib's, in packet order
      if (advance && out_valid && out_beat.crc_end) begin
        if (expected.size() == 0) begin
          errors++;
          $error("CRC %08h with no packet outstanding", out_crc);
        end else begin
          if (out_crc != expected[0]) begin
            errors++;
            $error("packet %0d: CRC %08h, expected %08h", checked, out_crc, expected[0]);
          end
          void'(expected.pop_front());
          checked++;
        end
      end

      // Leave a gap now and then
      in_valid = (beats.size() != 0) && ($urandom_range(0, 3) != 0);
      in_beat  = in_valid ? beats[0] : '0;
    end
  end

  // Split a packet into beats of 16 bytes; the last data beat holds the CRC end
  task automatic queue_packet(input int unsigned length);
    byte unsigned bytes[MaxBytes];
    beat_t beat;
    int unsigned offset;
    int unsigned count;

    foreach (bytes[i]) bytes[i] = 8'($urandom());
    expected.push_back(qtm_crc32(bytes, int'(length)));

    offset = 0;
    while (offset < length) begin
      count = ((length - offset) < BeatBytes) ? (length - offset) : BeatBytes;
      beat  = '0;
      for (int unsigned i = 0; i < count; i++) begin
        beat.data[8*i+:8] = bytes[offset+i];
      end
      beat.keep = '1;
      beat.first = (offset == 0);
      beat.data_bytes = ByteCountWidth'(count);
      beat.crc_end = (offset + count == length);
      beat.last = beat.crc_end;
      beats.push_back(beat);
      offset += count;
    end
  endtask

  initial begin
    int unsigned length;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);

    $display("tx_crc: %0d packets of 1 to %0d bytes, random stalls and gaps", NumPackets, MaxBytes);
    for (int unsigned n = 0; n < NumPackets; n++) begin
      length = (n < MaxBytes) ? (n + 1) : $urandom_range(1, MaxBytes);
      queue_packet(length);
    end
    rst_n = 1'b1;

    // Wait for every CRC
    while (expected.size() != 0) begin
      @(posedge clk);
      if ((cycles % 20000) == 0) begin
        $display("tx_crc: cycle %0d, %0d CRCs checked", cycles, checked);
      end
    end
    repeat (4) @(posedge clk);

    $display("tx_crc: %0d CRCs checked, %0d errors", checked, errors);
    if (errors != 0 || checked != NumPackets || beats.size() != 0) begin
      $error("%0d errors, %0d of %0d CRCs checked", errors, checked, NumPackets);
      $display("TEST FAILED tb_tx_crc");
    end else begin
      $display("TEST PASSED tb_tx_crc");
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [1:0] control_bits;

  assign control_bits = {
      in_valid,
      out_valid
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      $error("unknown valid, ready, flag or halt: %b", control_bits);
      errors++;
    end
  end
endmodule
