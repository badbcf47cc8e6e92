// Receive form, configuration parity and vote-out reasons

// Bits of the configuration parity mask, one per register in the order the parity-protected registers
// are listed: CTRL, NODE_ID, INC_BASE, the six cycle limits in address order, then RETRY_LIMITS
localparam int unsigned ParityBitSkewLimit = 3;
localparam int unsigned ParityBitRetryLimits = 8;

// Slice memory writes that overlap a range
function automatic int slice_writes_in(int slice, bit [MemAddrWidth-1:0] base, int unsigned bytes);
  int found = 0;
  foreach (env.mems[slice].log[w])
    foreach (env.mems[slice].log[w].addr[i])
      if (env.mems[slice].log[w].addr[i] >= base && env.mems[slice].log[w].addr[i] < base + bytes) begin
        found++;
        break;
      end
  return found;
endfunction

// Keep masks of a 40-byte packet; shape 0 is the one the packet layout allows
function automatic void keep_shape(int index, output string name, output bit [FabKeepWidth-1:0] shape[$]);
  shape.delete();
  case (index)
    0: begin
      name = "layout";
      shape.push_back(16'hffff);
      shape.push_back(16'hffff);
      shape.push_back(16'h00ff);
    end
    1: begin
      name = "partial beat before the last";
      shape.push_back(16'h7fff);
      shape.push_back(16'h0001);
      shape.push_back(16'hffff);
      shape.push_back(16'h00ff);
    end
    2: begin
      name = "null beat in the middle";
      shape.push_back(16'hffff);
      shape.push_back(16'h0000);
      shape.push_back(16'hffff);
      shape.push_back(16'h00ff);
    end
    3: begin
      name = "partial middle beat, full last beat";
      shape.push_back(16'hffff);
      shape.push_back(16'h00ff);
      shape.push_back(16'hffff);
    end
    4: begin
      name = "null byte inside a middle beat";
      shape.push_back(16'hffff);
      shape.push_back(16'hff7f);
      shape.push_back(16'h01ff);
    end
    5: begin
      name = "last beat not a run from byte 0";
      shape.push_back(16'hffff);
      shape.push_back(16'hffff);
      shape.push_back(16'h0f0f);
    end
    6: begin
      name = "null first byte";
      shape.push_back(16'hfffe);
      shape.push_back(16'hffff);
      shape.push_back(16'h01ff);
    end
    default: begin
      name = "null last beat";
      shape.push_back(16'hffff);
      shape.push_back(16'hffff);
      shape.push_back(16'h00ff);
      shape.push_back(16'h0000);
    end
  endcase
endfunction

// Sync WRITEs of 24 bytes with a good CRC over the marked bytes but keep masks that the layout does not
// allow, on both ports; each must be counted malformed and dropped without an ACK. Then one packet per
// port laid out as allowed must be delivered and acknowledged.
task automatic test_rx_partial_keep(); /*verilator no_inline_task*/
  int shapes = 8;
  int malformed = 0;
  int unsigned count;
  int unsigned acked_before[NumPorts];
  byte unsigned good_data[NumPorts][$];
  int unsigned good_offset = 'h4800;
  cfg.weight_read = 0;
  env.build_program(0);
  env.deal('{0, 0, 0});
  bring_up();

  // Drop the shapes the layout does not allow, one at a time, each as the first packet of its stream
  for (int port = 0; port < NumPorts; port++) begin
    for (int index = 1; index < shapes; index++) begin
      string name;
      bit [FabKeepWidth-1:0] shape[$];
      byte unsigned data[$];
      qtm_packet pkt;
      qtm_peer peer = env.fabric.peers[port];
      int unsigned offset = 'h3000 + 'h40 * (index + port * shapes);
      int acks_before = 0;
      int acks_after = 0;
      int unsigned malformed_before;
      int unsigned crc_before;
      int sent = env.fabric.sources[port].packets;
      keep_shape(index, name, shape);
      for (int b = 0; b < 24; b++) data.push_back(8'($urandom()));
      foreach (peer.acks_by_status[a]) acks_before += peer.acks_by_status[a];
      read_event(EVT_MALFORMED, malformed_before);
      read_event(EVT_CRC, crc_before);
      pkt = peer.send_shaped(port, cfg.in_window[port], offset, data, shape);
      $display("[%0d] %s: port %0d, %s, tkeep %p: %s crc %08h", cycle, test_name, port, name, shape,
               pkt.describe(), pkt.crc);
      while (env.fabric.sources[port].packets == sent) @(posedge clk_i);
      repeat (300) @(posedge clk_i);
      malformed++;

      // Check the counters, the ACKs and the slices for this packet alone
      read_event(EVT_MALFORMED, count);
      if (count != malformed_before + 1)
        fail($sformatf("port %0d, %s: EVT_MALFORMED rose by %0d, expected 1", port, name, count - malformed_before));
      read_event(EVT_CRC, count);
      if (count != crc_before) fail($sformatf("port %0d, %s: EVT_CRC rose by %0d, expected 0", port, name,
                                              count - crc_before));
      foreach (peer.acks_by_status[a]) acks_after += peer.acks_by_status[a];
      if (acks_after != acks_before) fail($sformatf("port %0d, %s: %0d ACKs for a malformed packet", port, name,
                                                    acks_after - acks_before));
      for (int s = 0; s < NumSlices; s++)
        if (slice_writes_in(s, cfg.in_base[port] + offset, 24) != 0)
          fail($sformatf("port %0d, %s: slice %0d got the malformed packet's bytes", port, name, s));
    end
  end

  // Send one packet per port in the allowed shape
  for (int port = 0; port < NumPorts; port++) begin
    string name;
    bit [FabKeepWidth-1:0] shape[$];
    keep_shape(0, name, shape);
    for (int b = 0; b < 24; b++) good_data[port].push_back(8'($urandom()));
    acked_before[port] = env.fabric.peers[port].acked_ok;
    env.fabric.peers[port].queue_write(cfg.in_window[port], good_offset, good_data[port]);
    env.fabric.peers[port].launch_shaped(port, shape);
    $display("[%0d] %s: port %0d, %s shape, tkeep %p", cycle, test_name, port, name, shape);
  end
  env.wait_quiet();
  for (int port = 0; port < NumPorts; port++) begin
    if (env.fabric.peers[port].acked_ok != acked_before[port] + 1)
      fail($sformatf("port %0d: the packet in the allowed shape was acknowledged %0d times",
                     port, env.fabric.peers[port].acked_ok - acked_before[port]));
    for (int s = 0; s < NumSlices; s++) begin
      logic [191:0] seen;
      for (int b = 0; b < 24; b++) begin
        bit [MemAddrWidth-1:0] addr = cfg.in_base[port] + good_offset + b;
        seen[8*b+:8] = env.mems[s].mem.exists(addr) ? env.mems[s].mem[addr] : 8'hxx;
        if (seen[8*b+:8] !== good_data[port][b]) begin
          fail($sformatf("port %0d: slice %0d byte %0d of the allowed packet is %02h, expected %02h", port, s,
                         b, seen[8*b+:8], good_data[port][b]));
          break;
        end
      end
    end
  end
  $display("[%0d] %s: %0d packets in shapes the layout does not allow", cycle, test_name, malformed);
  expect_event(EVT_MALFORMED, malformed, malformed);
  expect_event(EVT_CRC, 0, 0);
  expect_event(EVT_BAD_DST, 0, 0);
  finish_test();
endtask

// One injected configuration parity error from reset with the hub disabled; returns HALT_INFO
task automatic parity_run(bit [ApbAddrWidth-1:0] offset, bit [ApbDataWidth-1:0] value, string name,
                          int unsigned mask_bit, int unsigned most_reports, output bit [ApbDataWidth-1:0] info);
  bit [ApbDataWidth-1:0] cause;
  bit [ApbDataWidth-1:0] first;
  bit [ApbDataWidth-1:0] first_info;
  bit [ApbDataWidth-1:0] test_reg;
  bit [23:0] want = 24'(1) << mask_bit;
  int unsigned reports;
  longint written;
  info = 0;
  env.idle();
  reset_hub(10);

  // Store the register with the wrong parity
  env.apb.write(qtm_reg_pkg::RegTest, 1 << qtm_reg_pkg::TestCfgParityInjectLsb);
  env.apb.write(offset, value);
  written = cycle;
  $display("[%0d] %s: %s written with TEST.CFG_PARITY_INJECT set", cycle, test_name, name);
  while (!halt_o && cycle < written + 200) @(posedge clk_i);
  if (!halt_o) begin
    fail($sformatf("%s: no halt within 200 cycles of the write", name));
    return;
  end
  repeat (20) @(posedge clk_i);

  // Read the fatal capture, the first-error capture and the counter
  env.apb.read(qtm_reg_pkg::RegHaltCause, cause);
  env.apb.read(qtm_reg_pkg::RegHaltInfo, info);
  env.apb.read(qtm_reg_pkg::RegFirstErr, first);
  env.apb.read(qtm_reg_pkg::RegFirstErrInfo, first_info);
  env.apb.read(qtm_reg_pkg::RegTest, test_reg);
  read_event(EVT_PARITY_FATAL, reports);
  $display("[%0d] %s: %s: HALT_CAUSE %08h HALT_INFO %06h FIRST_ERR %08h FIRST_ERR_INFO %06h EVT_PARITY_FATAL %0d",
           cycle, test_name, name, cause, info, first, first_info, reports);

  if (!cause[qtm_reg_pkg::HaltCauseHaltedLsb] || !cause[qtm_reg_pkg::HaltCauseFatalLsb] ||
      !cause[qtm_reg_pkg::HaltCauseCfgParityLsb] || cause[qtm_reg_pkg::HaltCauseCodeLsb+:5] != EVT_PARITY_FATAL)
    fail($sformatf("%s: HALT_CAUSE %08h, expected halted, fatal, configuration parity and code %0d", name, cause,
                   EVT_PARITY_FATAL));
  if (info != 32'(want)) fail($sformatf("%s: HALT_INFO %06h, expected the parity mask %06h", name, info, want));
  if (!first[qtm_reg_pkg::FirstErrValidLsb] || first[4:0] != EVT_PARITY_FATAL)
    fail($sformatf("%s: FIRST_ERR %08h, expected valid with code %0d", name, first, EVT_PARITY_FATAL));
  if (first_info != 32'(want))
    fail($sformatf("%s: FIRST_ERR_INFO %06h, expected the parity mask %06h", name, first_info, want));
  if (test_reg[qtm_reg_pkg::TestCfgParityInjectLsb]) fail($sformatf("%s: TEST.CFG_PARITY_INJECT still set", name));
  if (reports < 1 || reports > most_reports)
    fail($sformatf("%s: EVT_PARITY_FATAL %0d, expected 1%s", name, reports, most_reports > 1 ? " or 2" : ""));
endtask

// The parity mask names the failing register: SKEW_LIMIT, then RETRY_LIMITS after a reset
task automatic test_cfg_parity_mask(); /*verilator no_inline_task*/
  bit [ApbDataWidth-1:0] skew_info;
  bit [ApbDataWidth-1:0] retry_info;

  // The voter checks the skew limit's parity too, one cycle later, and may report it a second time
  parity_run(qtm_reg_pkg::RegSkewLimit, 999, "SKEW_LIMIT", ParityBitSkewLimit, 2, skew_info);
  parity_run(qtm_reg_pkg::RegRetryLimits, 'h202, "RETRY_LIMITS", ParityBitRetryLimits, 1, retry_info);

  if (skew_info == retry_info)
    fail($sformatf("HALT_INFO %06h for both registers, so software cannot tell which failed", skew_info));
  if ($countones(skew_info) != 1 || $countones(retry_info) != 1)
    fail($sformatf("HALT_INFO %06h and %06h, expected one mask bit each", skew_info, retry_info));
  env.ref_model.halt = 1;
  finish_test();
endtask

// Vote-out entries in one slice's ring, as their information words
function automatic void vote_out_records(int slice, ref bit [23:0] records[$]);
  logic [127:0] entry;
  records.delete();
  for (int index = 0; index < 64; index++) begin
    if (!read_bytes(slice, entry_addr(index, 64), 16, entry)) break;
    if (!ring_entry(slice, index, 64, 8'd2, entry)) break;
    if (entry[8*10+:16] == 16'(EVT_VOTE_OUT)) records.push_back(entry[23:0]);
  end
endfunction

function automatic bit [23:0] vote_out_info(int slice, int reason);
  return 24'((1 << slice) | (reason << 4));
endfunction

// An absent slice is voted out for skew whatever the other copies do. +case=tmr_differ: slices 0 and 1
// present different writes with slice 1 on probation, slice 2 presents nothing. +case=dmr: slice 1
// presents nothing, no probation. +case=tmr_agree: slices 0 and 1 agree, slice 2 presents nothing.
task automatic test_vote_absent_reason(); /*verilator no_inline_task*/
  string which;
  int absent;
  int miscompares = 0;
  int vote_outs = 0;
  int allowed_codes[$];
  bit [23:0] want_records[NumSlices][$];
  bit [ApbDataWidth-1:0] first;
  bit [ApbDataWidth-1:0] first_info;
  bit [ApbDataWidth-1:0] cause;
  if (!$value$plusargs("case=%s", which)) which = "tmr_differ";
  cfg.skew_limit = 100;
  cfg.allow_simplex = 1;
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
  case (which)
    "tmr_differ": begin
      cfg.probation = 3'b010;
      cfg.diverge_slice = 1;
      cfg.diverge_op = 0;
      absent = 2;
      miscompares = 1;
      vote_outs = 2;
      want_records[0] = '{vote_out_info(2, 1), vote_out_info(1, 0)};
      allowed_codes = '{EVT_VOTE_OUT, EVT_MISCOMPARE, EVT_SKEW_TIMEOUT};
    end
    "dmr": begin
      cfg.live_mask = 3'b011;
      absent = 1;
      allowed_codes = '{EVT_SKEW_TIMEOUT, EVT_HALT};
    end
    "tmr_agree": begin
      absent = 2;
      vote_outs = 1;
      want_records[0] = '{vote_out_info(2, 1)};
      want_records[1] = '{vote_out_info(2, 1)};
      allowed_codes = '{EVT_VOTE_OUT, EVT_SKEW_TIMEOUT};
    end
    default: $fatal(1, "%s: unknown case %s", test_name, which);
  endcase

  // One remote write; the absent slice and any slice that is not live present nothing
  env.build_program(1);
  env.ref_model.absent_from[absent] = 0;
  env.deal('{0, 0, 0});
  foreach (env.slices[s]) if (s == absent || !cfg.live_mask[s]) env.slices[s].ops.delete();
  $display("%s: case %s, live %03b, probation %03b, slice %0d absent, expect live %03b halt %0d", test_name, which,
           cfg.live_mask, cfg.probation, absent, env.ref_model.final_live, env.ref_model.halt);
  ring_bring_up(64);
  env.run_slices();
  env.wait_quiet();

  // Check the counters
  expect_event(EVT_SKEW_TIMEOUT, 1, 1);
  expect_event(EVT_MISCOMPARE, miscompares, miscompares);
  expect_event(EVT_VOTE_OUT, vote_outs, vote_outs);
  if (which == "dmr") begin
    expect_event(EVT_HALT, 1, 1);
    env.apb.read(qtm_reg_pkg::RegHaltCause, cause);
    if (!cause[qtm_reg_pkg::HaltCauseHaltedLsb]) fail($sformatf("HALT_CAUSE %08h, expected halted", cause));
  end

  // Check the vote-out records in the ring of every slice that stays live, in any order
  foreach (env.slices[s]) begin
    bit [23:0] records[$];
    if (!env.ref_model.final_live[s] || env.ref_model.halt) continue;
    vote_out_records(s, records);
    $display("[%0d] %s: slice %0d ring holds vote-out records %p", cycle, test_name, s, records);
    if (records.size() != want_records[s].size())
      fail($sformatf("slice %0d: %0d vote-out records, expected %0d", s, records.size(), want_records[s].size()));
    foreach (want_records[s][i]) begin
      int found[$] = records.find_index(x) with (x == want_records[s][i]);
      if (found.size() != 1)
        fail($sformatf("slice %0d: no vote-out record %02h (slice %0d, reason %0d)", s, want_records[s][i],
                       $clog2(want_records[s][i][2:0]), want_records[s][i][6:4]));
    end
  end

  // Check the first error: one of the events this case reports, and a vote-out names the right reason
  env.apb.read(qtm_reg_pkg::RegFirstErr, first);
  env.apb.read(qtm_reg_pkg::RegFirstErrInfo, first_info);
  $display("[%0d] %s: FIRST_ERR %08h FIRST_ERR_INFO %06h", cycle, test_name, first, first_info);
  if (!first[qtm_reg_pkg::FirstErrValidLsb]) begin
    fail("FIRST_ERR holds no error");
  end else begin
    int found[$] = allowed_codes.find_index(x) with (x == int'(first[4:0]));
    string codes = "";
    foreach (allowed_codes[i]) codes = {codes, $sformatf(" %0d", allowed_codes[i])};
    if (found.size() == 0) fail($sformatf("FIRST_ERR code %0d, expected one of%s", first[4:0], codes));
    if (first[4:0] == EVT_VOTE_OUT) begin
      bit known = 0;
      foreach (want_records[s]) foreach (want_records[s][i]) if (first_info[23:0] == want_records[s][i]) known = 1;
      if (!known) fail($sformatf("FIRST_ERR_INFO %06h is not a vote-out of this case", first_info));
    end
  end
  finish_test(!env.ref_model.halt);
endtask

// Run the named test if it belongs here
task automatic run_error_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_rx_partial_keep": test_rx_partial_keep();
    "top_cfg_parity_mask": test_cfg_parity_mask();
    "top_vote_absent_reason": test_vote_absent_reason();
    default: found = 1'b0;
  endcase
endtask
