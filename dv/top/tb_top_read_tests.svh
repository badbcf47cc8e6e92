// Remote read tests

// Check the READ_RSP that answers a peer's READ_REQ against every slice's memory
task automatic check_read_rsp(int peer, qtm_packet req, int unsigned offset);
  qtm_packet rsp;
  int found;
  int mismatches;
  bit [MemAddrWidth-1:0] base;
  found = 0;
  foreach (env.sb.read_rsps[peer][n]) begin
    qtm_packet seen;
    seen = env.sb.read_rsps[peer][n];
    if (seen.addr[15:0] == req.seq && seen.addr[RspTagLsb+:TagWidth] == req.tag) begin
      rsp = seen;
      found++;
    end
  end
  if (found != 1) begin
    fail($sformatf("%0d READ_RSPs to peer %0d answer seq %0d tag %0d, expected 1", found, peer,
                   req.seq, req.tag));
    return;
  end
  if (rsp.addr[RspErrBit]) fail("READ_RSP carries the error flag");
  if (rsp.len != req.len || rsp.payload.size() != int'(req.len)) begin
    fail($sformatf("READ_RSP len %0d with %0d payload bytes, expected %0d", rsp.len,
                   rsp.payload.size(), req.len));
    return;
  end
  base = cfg.in_base[peer] + offset;
  mismatches = 0;
  for (int s = 0; s < NumSlices; s++) begin
    for (int i = 0; i < int'(req.len); i++) begin
      if (rsp.payload[i] != env.mems[s].peek(base + i)) mismatches++;
    end
  end
  if (mismatches != 0) fail($sformatf("%0d READ_RSP bytes differ from the slices' memory", mismatches));
  $display("[%0d] %s: READ_RSP of %0d bytes at slice address %010h matches every slice", cycle,
           test_name, rsp.len, base);
endtask

// A peer reads an unaligned range of its window while the slices write to the fabric. A second
// read loses its first READ_RSP at the peer, so the hub replays it after the ACK timeout.
task automatic test_read_smoke();
  qtm_packet req;
  qtm_packet lost_req;
  int unsigned offset = 'h413;
  int unsigned lost_offset = 'h1000;
  int replays;
  cfg.weight_read = 0;
  start_program(6);
  env.fabric.peers[0].queue_other(PKT_READ_REQ, cfg.in_window[0], offset, 200);
  req = env.fabric.peers[0].pending[$];
  bring_up();
  env.run_slices();
  env.wait_quiet();
  check_read_rsp(0, req, offset);

  $display("[%0d] %s: second read, its first READ_RSP lost at the peer", cycle, test_name);
  replays = 0;
  env.fabric.peers[0].queue_other(PKT_READ_REQ, cfg.in_window[0], lost_offset, 96);
  lost_req = env.fabric.peers[0].pending[$];
  env.fabric.peers[0].blackhole = 1;
  fork
    begin
      while (env.sb.read_rsps[0].size() < 2) @(posedge clk_i);
      env.fabric.peers[0].blackhole = 0;
      $display("[%0d] %s: first copy dropped", cycle, test_name);
    end
    while (env.sb.resends[0] == 0) begin
      @(posedge clk_i);
      if (dut.replay.req_valid && dut.replay.req_ready) replays++;
    end
  join
  env.wait_quiet();
  if (replays != 1) fail($sformatf("%0d replay requests reached the comparator, expected 1", replays));
  check_read_rsp(0, lost_req, lost_offset);
  if (env.sb.rsp_delivered[0] != 2) fail($sformatf("%0d READ_RSPs delivered, expected 2",
                                                   env.sb.rsp_delivered[0]));
  expect_event(EVT_NO_RESOURCE, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_read_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_read_smoke": test_read_smoke();
    default: found = 1'b0;
  endcase
endtask
