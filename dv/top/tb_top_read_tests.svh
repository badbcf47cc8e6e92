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
  if (env.sb.rsp_delivered[peer] != 1) fail($sformatf("%0d READ_RSPs delivered to peer %0d",
                                                      env.sb.rsp_delivered[peer], peer));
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

// A peer reads an unaligned range of its window while the slices write to the fabric
task automatic test_read_smoke();
  qtm_packet req;
  int unsigned offset = 'h413;
  cfg.weight_read = 0;
  start_program(6);
  env.fabric.peers[0].queue_other(PKT_READ_REQ, cfg.in_window[0], offset, 200);
  req = env.fabric.peers[0].pending[$];
  bring_up();
  env.run_slices();
  env.wait_quiet();
  check_read_rsp(0, req, offset);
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
