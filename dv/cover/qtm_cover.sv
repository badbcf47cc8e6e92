// Functional cover points of the hub

`define QTM_COVER(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

module qtm_cover
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Top ports
    input logic                    f0_tx_tvalid,
    input logic                    f0_tx_tready,
    input logic [FabDataWidth-1:0] f0_tx_tdata,
    input logic                    f0_tx_tlast,
    input logic                    f1_tx_tvalid,
    input logic                    f1_tx_tready,
    input logic [FabDataWidth-1:0] f1_tx_tdata,
    input logic                    f1_tx_tlast,
    input logic                    f0_rx_tvalid,
    input logic                    f0_rx_tready,
    input logic [FabDataWidth-1:0] f0_rx_tdata,
    input logic                    f0_rx_tlast,
    input logic                    f1_rx_tvalid,
    input logic                    f1_rx_tready,
    input logic [FabDataWidth-1:0] f1_rx_tdata,
    input logic                    f1_rx_tlast,
    input logic                    s0_mem_awvalid,
    input logic                    s0_mem_awready,
    input logic                    s0_mem_wvalid,
    input logic                    s0_mem_wready,
    input logic                    s1_mem_awvalid,
    input logic                    s1_mem_awready,
    input logic                    s1_mem_wvalid,
    input logic                    s1_mem_wready,
    input logic                    s2_mem_awvalid,
    input logic                    s2_mem_awready,
    input logic                    s2_mem_wvalid,
    input logic                    s2_mem_wready,
    input logic                    s0_mem_bvalid,
    input logic                    s0_mem_bready,
    input logic                    s1_mem_bvalid,
    input logic                    s1_mem_bready,
    input logic                    s2_mem_bvalid,
    input logic                    s2_mem_bready,
    input logic                    halt_o,

    // Internal signals, read by name in the bind
    input logic    [NumSlices-1:0] live_i,
    input logic    [NumSlices-1:0] joining_i,
    input logic    [NumSlices-1:0] probation_i,
    input logic                    decided_i,
    input pio_op_t                 decided_op_i,
    input evt_t                    member_evt_i,
    input evt_t                    voter_evt_i,
    input evt_t                    accept_evt_i,
    input evt_t                    ring_evt_i,
    input logic                    verdict_go_i,
    input logic                    verdict_replay_i,
    input logic                    verdict_retried_i,
    input logic    [NumSlices-1:0] verdict_live_i,
    input logic    [NumSlices-1:0] verdict_probation_i,
    input logic    [NumSlices-1:0] verdict_good_i
);

  // Slices counted in a mask
  function automatic int unsigned count(input logic [NumSlices-1:0] mask);
    int unsigned total = 0;
    for (int s = 0; s < NumSlices; s++) total += mask[s];
    return total;
  endfunction

  // Fabric packet headers, first beat of each packet
  logic [NumPorts-1:0] tx_inside_q;
  logic [NumPorts-1:0] rx_inside_q;
  logic [NumPorts-1:0] tx_first;
  logic [NumPorts-1:0] rx_first;
  pkt_hdr_t            tx_hdr  [NumPorts];
  pkt_hdr_t            rx_hdr  [NumPorts];

  assign tx_first[0] = f0_tx_tvalid && f0_tx_tready && !tx_inside_q[0];
  assign tx_first[1] = f1_tx_tvalid && f1_tx_tready && !tx_inside_q[1];
  assign rx_first[0] = f0_rx_tvalid && f0_rx_tready && !rx_inside_q[0];
  assign rx_first[1] = f1_rx_tvalid && f1_rx_tready && !rx_inside_q[1];
  assign tx_hdr[0] = pkt_hdr_t'(f0_tx_tdata[$bits(pkt_hdr_t)-1:0]);
  assign tx_hdr[1] = pkt_hdr_t'(f1_tx_tdata[$bits(pkt_hdr_t)-1:0]);
  assign rx_hdr[0] = pkt_hdr_t'(f0_rx_tdata[$bits(pkt_hdr_t)-1:0]);
  assign rx_hdr[1] = pkt_hdr_t'(f1_rx_tdata[$bits(pkt_hdr_t)-1:0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_inside_q <= '0;
      rx_inside_q <= '0;
    end else begin
      if (f0_tx_tvalid && f0_tx_tready) tx_inside_q[0] <= !f0_tx_tlast;
      if (f1_tx_tvalid && f1_tx_tready) tx_inside_q[1] <= !f1_tx_tlast;
      if (f0_rx_tvalid && f0_rx_tready) rx_inside_q[0] <= !f0_rx_tlast;
      if (f1_rx_tvalid && f1_rx_tready) rx_inside_q[1] <= !f1_rx_tlast;
    end
  end

  // Resends and late copies, tracked per stream and sequence number
  typedef logic [NodeWidth+IncWidth+SeqWidth-1:0] packet_key_t;

  logic [NumPorts-1:0] sent_ports   [packet_key_t];
  logic [NumPorts-1:0] first_port   [packet_key_t];
  logic [NumPorts-1:0] acked_port   [packet_key_t];
  logic [NumPorts-1:0] peer_ports   [packet_key_t];
  logic                hub_resend_same;
  logic                hub_resend_other;
  logic                late_original;
  logic                peer_resend_same;
  logic                peer_resend_other;

  always_ff @(posedge clk_i) begin
    hub_resend_same   <= 1'b0;
    hub_resend_other  <= 1'b0;
    late_original     <= 1'b0;
    peer_resend_same  <= 1'b0;
    peer_resend_other <= 1'b0;
    if (!rst_ni) begin
      sent_ports.delete();
      first_port.delete();
      acked_port.delete();
      peer_ports.delete();
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic [NumPorts-1:0] port_bit;
        packet_key_t key;
        port_bit = NumPorts'(1) << p;

        // Hub packets leaving on the transmit channels
        if (tx_first[p] && tx_hdr[p].ptype != PKT_ACK) begin
          key = {tx_hdr[p].dst, tx_hdr[p].inc, tx_hdr[p].seq};
          if (!sent_ports.exists(key)) begin
            sent_ports[key] = port_bit;
            first_port[key] = port_bit;
          end else begin
            if ((sent_ports[key] & port_bit) != '0) hub_resend_same <= 1'b1;
            else hub_resend_other <= 1'b1;
            sent_ports[key] = sent_ports[key] | port_bit;
          end
        end

        // Peer ACKs of hub packets; a second ACK on the first port after the
        // first ACK came back on the other one is the late original
        if (rx_first[p] && rx_hdr[p].ptype == PKT_ACK && rx_hdr[p].addr[1:0] == ACK_OK) begin
          key = {rx_hdr[p].src, rx_hdr[p].inc, rx_hdr[p].seq};
          if (sent_ports.exists(key) && sent_ports[key] == '1) begin
            if (!acked_port.exists(key)) begin
              acked_port[key] = port_bit;
            end else if (acked_port[key] != port_bit && first_port[key] == port_bit
                         && first_port[key] != acked_port[key]) begin
              late_original <= 1'b1;
            end
          end
        end

        // Peer packets arriving on the receive channels
        if (rx_first[p] && rx_hdr[p].ptype != PKT_ACK) begin
          key = {rx_hdr[p].src, rx_hdr[p].inc, rx_hdr[p].seq};
          if (!peer_ports.exists(key)) begin
            peer_ports[key] = port_bit;
          end else begin
            if ((peer_ports[key] & port_bit) != '0) peer_resend_same <= 1'b1;
            else peer_resend_other <= 1'b1;
            peer_ports[key] = peer_ports[key] | port_bit;
          end
        end
      end
    end
  end

  // Voted op kinds in each mode
  logic op_remote_write;
  logic op_remote_read;
  logic op_interrupt;
  logic op_local_write;
  logic op_local_read;
  logic op_invalid;
  logic mode_tmr;
  logic mode_dmr;
  logic mode_simplex;
  pio_region_e op_region;

  assign op_region = pio_region_e'(decided_op_i.addr[PioRegionLsb+:2]);
  assign op_invalid = decided_i && decided_op_i.err;
  assign op_remote_write = decided_i && !decided_op_i.err && decided_op_i.write
      && op_region == PIO_REGION_MEMORY;
  assign op_remote_read = decided_i && !decided_op_i.err && !decided_op_i.write
      && op_region == PIO_REGION_MEMORY;
  assign op_interrupt = decided_i && !decided_op_i.err && decided_op_i.write
      && op_region == PIO_REGION_IRQ;
  assign op_local_write = decided_i && !decided_op_i.err && decided_op_i.write
      && op_region == PIO_REGION_LOCAL;
  assign op_local_read = decided_i && !decided_op_i.err && !decided_op_i.write
      && op_region == PIO_REGION_LOCAL;
  assign mode_tmr = count(live_i) == 3;
  assign mode_dmr = count(live_i) == 2;
  assign mode_simplex = count(live_i) == 1;

  `QTM_COVER(c_tmr_remote_write, mode_tmr && op_remote_write)
  `QTM_COVER(c_tmr_remote_read, mode_tmr && op_remote_read)
  `QTM_COVER(c_tmr_interrupt, mode_tmr && op_interrupt)
  `QTM_COVER(c_tmr_local_write, mode_tmr && op_local_write)
  `QTM_COVER(c_tmr_local_read, mode_tmr && op_local_read)
  `QTM_COVER(c_tmr_invalid, mode_tmr && op_invalid)
  `QTM_COVER(c_dmr_remote_write, mode_dmr && op_remote_write)
  `QTM_COVER(c_dmr_remote_read, mode_dmr && op_remote_read)
  `QTM_COVER(c_dmr_interrupt, mode_dmr && op_interrupt)
  `QTM_COVER(c_dmr_local_write, mode_dmr && op_local_write)
  `QTM_COVER(c_dmr_local_read, mode_dmr && op_local_read)
  `QTM_COVER(c_dmr_invalid, mode_dmr && op_invalid)
  `QTM_COVER(c_simplex_remote_write, mode_simplex && op_remote_write)
  `QTM_COVER(c_simplex_remote_read, mode_simplex && op_remote_read)
  `QTM_COVER(c_simplex_interrupt, mode_simplex && op_interrupt)
  `QTM_COVER(c_simplex_local_write, mode_simplex && op_local_write)
  `QTM_COVER(c_simplex_local_read, mode_simplex && op_local_read)
  `QTM_COVER(c_simplex_invalid, mode_simplex && op_invalid)

  // Vote-outs by reason, and the live count before each
  logic                 voteout;
  vo_reason_e           voteout_reason;
  logic [NumSlices-1:0] voteout_mask;
  logic [NumSlices-1:0] joining_q;
  int unsigned          live_before;

  assign voteout = member_evt_i.valid && member_evt_i.code == EVT_VOTE_OUT;
  assign voteout_reason = vo_reason_e'(member_evt_i.info[6:4]);
  assign voteout_mask = member_evt_i.info[NumSlices-1:0];
  assign live_before = count(live_i | voteout_mask);

  always_ff @(posedge clk_i) begin
    joining_q <= joining_i;
  end

  `QTM_COVER(c_voteout_miscompare, voteout && voteout_reason == VO_MISCOMPARE)
  `QTM_COVER(c_voteout_skew, voteout && voteout_reason == VO_SKEW)
  `QTM_COVER(c_voteout_mem_timeout, voteout && voteout_reason == VO_MEM_TIMEOUT)
  `QTM_COVER(c_voteout_mem_error, voteout && voteout_reason == VO_MEM_ERROR)
  `QTM_COVER(c_voteout_software, voteout && voteout_reason == VO_SOFTWARE)
  `QTM_COVER(c_voteout_join_fail, voteout && voteout_reason == VO_JOIN_FAIL)

  // Probation bits
  logic [NumSlices-1:0] probation_q;

  always_ff @(posedge clk_i) begin
    probation_q <= probation_i;
  end

  `QTM_COVER(c_probation_set, (probation_i & ~probation_q) != '0)
  `QTM_COVER(c_probation_clear, (~probation_i & probation_q) != '0)

  // Corner cases of the voting
  logic voter_miscompare_halt;

  assign voter_miscompare_halt = voter_evt_i.valid && voter_evt_i.code == EVT_MISCOMPARE
      && voter_evt_i.info[13];

  `QTM_COVER(c_lag_out_others_agree, voteout && voteout_reason == VO_SKEW && live_before == 3)
  `QTM_COVER(c_dmr_miscompare_probation,
             voteout && voteout_reason == VO_MISCOMPARE && live_before == 2)
  `QTM_COVER(c_dmr_miscompare_halt, voter_miscompare_halt && mode_dmr)

  // Read comparator verdicts, first fetch and replay
  logic                 verdict_first;
  logic                 verdict_replay;
  logic [NumSlices-1:0] verdict_good;
  int unsigned          verdict_live_count;
  int unsigned          verdict_suspects;

  assign verdict_first = verdict_go_i && !verdict_replay_i;
  assign verdict_replay = verdict_go_i && verdict_replay_i;
  assign verdict_good = verdict_live_i & verdict_good_i;
  assign verdict_live_count = count(verdict_live_i);
  assign verdict_suspects = count(verdict_live_i & verdict_probation_i);

  `QTM_COVER(c_verdict_tmr_all_match,
             verdict_first && verdict_live_count == 3 && count(verdict_good) == 3)
  `QTM_COVER(c_verdict_tmr_one_dissent,
             verdict_first && verdict_live_count == 3 && count(verdict_good) == 2)
  `QTM_COVER(c_verdict_tmr_reference_out,
             verdict_first && verdict_live_count == 3 && count(verdict_good) == 1)
  `QTM_COVER(c_verdict_dmr_match,
             verdict_first && verdict_live_count == 2 && verdict_good == verdict_live_i)
  `QTM_COVER(c_verdict_dmr_probation,
             verdict_first && verdict_live_count == 2 && count(verdict_good) == 1
             && verdict_suspects == 1)
  `QTM_COVER(c_verdict_dmr_halt,
             verdict_first && verdict_live_count == 2 && count(verdict_good) == 1
             && verdict_suspects != 1)
  `QTM_COVER(c_verdict_dmr_reference_left,
             verdict_first && verdict_live_count == 2 && verdict_good == '0)
  `QTM_COVER(c_verdict_simplex_release,
             verdict_first && verdict_live_count == 1 && verdict_good != '0)
  `QTM_COVER(c_verdict_simplex_refetch,
             verdict_first && verdict_live_count == 1 && verdict_good == '0)
  `QTM_COVER(c_verdict_replay_majority,
             verdict_replay && verdict_live_count >= 2 && count(verdict_good) >= 2)
  `QTM_COVER(c_verdict_replay_refetch,
             verdict_replay && verdict_live_count == 3 && count(verdict_good) < 2
             && !verdict_retried_i)
  `QTM_COVER(c_verdict_replay_error,
             verdict_replay && verdict_live_count >= 2 && count(verdict_good) < 2
             && (verdict_live_count == 2 || verdict_retried_i))
  `QTM_COVER(c_verdict_replay_simplex, verdict_replay && verdict_live_count == 1)

  // Retries, failover and the late original
  `QTM_COVER(c_hub_resend_same_port, hub_resend_same)
  `QTM_COVER(c_hub_resend_other_port, hub_resend_other)
  `QTM_COVER(c_late_original_after_failover, late_original)
  `QTM_COVER(c_peer_resend_same_port, peer_resend_same)
  `QTM_COVER(c_peer_resend_other_port, peer_resend_other)

  // Access-table parity error while a packet is on a receive channel
  logic acc_parity;

  assign acc_parity = accept_evt_i.valid && accept_evt_i.code == EVT_ACC_PARITY;

  `QTM_COVER(c_acc_parity, acc_parity)
  `QTM_COVER(c_acc_parity_mid_burst, acc_parity && (rx_inside_q != '0 || rx_first != '0))

  // A joining slice stalls on a replicated write and is dropped. A stall is either channel held
  // low or no B for a write that is owed, because the memory write timeout drops a slice for the
  // second.
  logic [NumSlices-1:0] mem_aw_taken;
  logic [NumSlices-1:0] mem_b_taken;
  logic [NumSlices-1:0] mem_b_waiting;
  logic [NumSlices-1:0] mem_write_stalled;
  logic [NumSlices-1:0] left_join_q;
  logic [7:0]           writes_owed_q[NumSlices];

  assign mem_aw_taken = {s2_mem_awvalid && s2_mem_awready, s1_mem_awvalid && s1_mem_awready,
                         s0_mem_awvalid && s0_mem_awready};
  assign mem_b_taken = {s2_mem_bvalid && s2_mem_bready, s1_mem_bvalid && s1_mem_bready,
                        s0_mem_bvalid && s0_mem_bready};
  assign mem_b_waiting = {writes_owed_q[2] != 0 && !s2_mem_bvalid, writes_owed_q[1] != 0 && !s1_mem_bvalid,
                          writes_owed_q[0] != 0 && !s0_mem_bvalid};
  assign mem_write_stalled = mem_b_waiting
      | {(s2_mem_awvalid && !s2_mem_awready) || (s2_mem_wvalid && !s2_mem_wready),
         (s1_mem_awvalid && !s1_mem_awready) || (s1_mem_wvalid && !s1_mem_wready),
         (s0_mem_awvalid && !s0_mem_awready) || (s0_mem_wvalid && !s0_mem_wready)};

  // Count writes owed per live or joining slice, and remember a slice that left a join without
  // becoming live, because the vote-out event can follow the cleared joining bit by a cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      left_join_q <= '0;
      for (int s = 0; s < NumSlices; s++) writes_owed_q[s] <= '0;
    end else begin
      left_join_q <= (left_join_q | (joining_q & ~joining_i & ~live_i)) & ~joining_i;
      for (int s = 0; s < NumSlices; s++) begin
        if (!live_i[s] && !joining_i[s]) writes_owed_q[s] <= '0;
        else
          writes_owed_q[s] <= writes_owed_q[s] + 8'(mem_aw_taken[s])
              - 8'(mem_b_taken[s] && writes_owed_q[s] != 0);
      end
    end
  end

  c_join_write_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ((joining_i & mem_write_stalled) != '0) [* 64]);
  `QTM_COVER(c_join_dropped_on_write,
             voteout && voteout_reason == VO_MEM_TIMEOUT && (voteout_mask & (joining_q | left_join_q)) != '0)

  // Interrupt ring overflow
  `QTM_COVER(c_ring_full, ring_evt_i.valid && ring_evt_i.code == EVT_RING_OVERFLOW)

  // Inbound ranges across a 4 KB boundary
  logic [NumPorts-1:0] rx_cross_4k;

  assign rx_cross_4k[0] = ({1'b0, rx_hdr[0].addr[11:0]} + 13'(rx_hdr[0].len)) > 13'h1000;
  assign rx_cross_4k[1] = ({1'b0, rx_hdr[1].addr[11:0]} + 13'(rx_hdr[1].len)) > 13'h1000;

  `QTM_COVER(c_write_cross_4k_port0, rx_first[0] && rx_hdr[0].ptype == PKT_WRITE && rx_cross_4k[0])
  `QTM_COVER(c_write_cross_4k_port1, rx_first[1] && rx_hdr[1].ptype == PKT_WRITE && rx_cross_4k[1])
  `QTM_COVER(c_read_req_cross_4k_port0,
             rx_first[0] && rx_hdr[0].ptype == PKT_READ_REQ && rx_cross_4k[0])
  `QTM_COVER(c_read_req_cross_4k_port1,
             rx_first[1] && rx_hdr[1].ptype == PKT_READ_REQ && rx_cross_4k[1])

  // Packet types on both ports and in both directions
  `QTM_COVER(c_tx0_write, tx_first[0] && tx_hdr[0].ptype == PKT_WRITE)
  `QTM_COVER(c_tx0_read_req, tx_first[0] && tx_hdr[0].ptype == PKT_READ_REQ)
  `QTM_COVER(c_tx0_read_rsp, tx_first[0] && tx_hdr[0].ptype == PKT_READ_RSP)
  `QTM_COVER(c_tx0_interrupt, tx_first[0] && tx_hdr[0].ptype == PKT_INTERRUPT)
  `QTM_COVER(c_tx0_ack, tx_first[0] && tx_hdr[0].ptype == PKT_ACK)
  `QTM_COVER(c_tx1_write, tx_first[1] && tx_hdr[1].ptype == PKT_WRITE)
  `QTM_COVER(c_tx1_read_req, tx_first[1] && tx_hdr[1].ptype == PKT_READ_REQ)
  `QTM_COVER(c_tx1_read_rsp, tx_first[1] && tx_hdr[1].ptype == PKT_READ_RSP)
  `QTM_COVER(c_tx1_interrupt, tx_first[1] && tx_hdr[1].ptype == PKT_INTERRUPT)
  `QTM_COVER(c_tx1_ack, tx_first[1] && tx_hdr[1].ptype == PKT_ACK)
  `QTM_COVER(c_rx0_write, rx_first[0] && rx_hdr[0].ptype == PKT_WRITE)
  `QTM_COVER(c_rx0_read_req, rx_first[0] && rx_hdr[0].ptype == PKT_READ_REQ)
  `QTM_COVER(c_rx0_read_rsp, rx_first[0] && rx_hdr[0].ptype == PKT_READ_RSP)
  `QTM_COVER(c_rx0_interrupt, rx_first[0] && rx_hdr[0].ptype == PKT_INTERRUPT)
  `QTM_COVER(c_rx0_ack, rx_first[0] && rx_hdr[0].ptype == PKT_ACK)
  `QTM_COVER(c_rx1_write, rx_first[1] && rx_hdr[1].ptype == PKT_WRITE)
  `QTM_COVER(c_rx1_read_req, rx_first[1] && rx_hdr[1].ptype == PKT_READ_REQ)
  `QTM_COVER(c_rx1_read_rsp, rx_first[1] && rx_hdr[1].ptype == PKT_READ_RSP)
  `QTM_COVER(c_rx1_interrupt, rx_first[1] && rx_hdr[1].ptype == PKT_INTERRUPT)
  `QTM_COVER(c_rx1_ack, rx_first[1] && rx_hdr[1].ptype == PKT_ACK)

endmodule

`undef QTM_COVER
