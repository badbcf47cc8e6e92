// Replay tests

// Queue reads from one peer and keep each request with its window offset
task automatic queue_reads(int peer, int count, int unsigned len, ref qtm_packet reqs[$],
                           ref int unsigned offsets[$]);
  for (int i = 0; i < count; i++) begin
    int unsigned offset = (i % 48) * 'h200 + 'h40 * peer;
    env.fabric.peers[peer].queue_other(PKT_READ_REQ, cfg.in_window[peer], offset, len);
    reqs.push_back(env.fabric.peers[peer].pending[$]);
    offsets.push_back(offset);
  end
endtask

// Check every READ_RSP of one peer against the slices' memory
task automatic check_reads(int peer, ref qtm_packet reqs[$], ref int unsigned offsets[$]);
  int errors_at_start = test_errors;
  foreach (reqs[i]) begin
    check_read_rsp(peer, reqs[i], offsets[i]);
    if (test_errors - errors_at_start > 4) begin
      fail($sformatf("giving up on the READ_RSPs to peer %0d after %0d of %0d", peer, i + 1,
                     reqs.size()));
      break;
    end
  end
  if (env.sb.rsp_delivered[peer] != reqs.size())
    fail($sformatf("%0d READ_RSPs delivered to peer %0d, expected %0d", env.sb.rsp_delivered[peer],
                   peer, reqs.size()));
endtask

// Requesters on both ports lose their sync READ_RSPs, and the first resends too, while they read
// until the slots run out. Every slot then holds a response waiting behind a sync packet, and
// only the second replays of the two sync packets can free them.
task automatic test_replay_slot_starve();
  qtm_packet reqs[NumPorts][$];
  int unsigned offsets[NumPorts][$];
  int reads = 48;
  cfg.weight_write = 0;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_bad = 0;
  cfg.weight_local = 100;
  cfg.ack_timeout = 8000;
  cfg.peer_window = 32;
  cfg.peer_ack_timeout = 1500;
  cfg.peer_max_sends = 40;
  start_program(4);
  bring_up();
  for (int p = 0; p < NumPorts; p++) begin
    env.fabric.peers[p].drop_sync = 2;
    queue_reads(p, reads, 256, reqs[p], offsets[p]);
  end
  $display("[%0d] %s: %0d reads queued on each peer, both sync READ_RSPs to be dropped twice", cycle,
           test_name, reads);
  fork
    begin
      env.run_slices();
      env.wait_quiet(600, 400000);
    end
    begin
      int fewest = NumSlots;
      while (env.sb.rsp_delivered[0] + env.sb.rsp_delivered[1] < 2 * reads) begin
        @(posedge clk_i);
        if ($countones(dut.u_buf.u_alloc.free_q) < fewest) begin
          fewest = $countones(dut.u_buf.u_alloc.free_q);
          $display("[%0d] %s: %0d slots free", cycle, test_name, fewest);
        end
      end
    end
  join_any
  $display("[%0d] %s: %0d resends, READ_RSPs delivered %0d and %0d", cycle, test_name,
           env.sb.resends[0] + env.sb.resends[1], env.sb.rsp_delivered[0],
           env.sb.rsp_delivered[1]);
  for (int p = 0; p < NumPorts; p++) begin
    if (env.fabric.peers[p].drop_sync != 0) fail($sformatf("peer %0d saw no sync READ_RSP", p));
    if (env.fabric.peers[p].downs != 0) fail($sformatf("peer %0d took the hub down", p));
    check_reads(p, reqs[p], offsets[p]);
  end
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_replay_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_replay_slot_starve": test_replay_slot_starve();
    default: found = 1'b0;
  endcase
endtask
