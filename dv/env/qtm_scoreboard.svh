// Scoreboard: majority agreement, identical inbound order, exactly-once delivery

// A WRITE a peer sent us, with the slice bytes it must produce
class qtm_inbound;
  int peer;
  int number;
  qtm_packet pkt;
  bit acked;
  bit optional;
  bit [MemAddrWidth-1:0] slice_addr;
endclass

class qtm_scoreboard;
  qtm_env_cfg cfg;
  qtm_ref_model ref_model;
  qtm_coverage cov;
  qtm_slice_agent slices[NumSlices];
  qtm_mem_agent mems[NumSlices];
  qtm_read_sb reads;
  int errors;

  // Outbound: packets seen on the wire and delivered, per peer
  qtm_packet seen_pkts[NumPeers][int];
  int delivered[NumPeers];
  int next_delivery[NumPeers];
  bit failed[NumPeers][int];
  bit late_allowed[NumPeers][int];
  bit late_delivered[NumPeers][int];
  int resends[NumPeers];
  int latency[$];
  int latency_port[$];
  int latency_op[$];
  longint latency_first[$];
  int latency_from = -1;

  // Read responses, numbered in the order they started, apart from the voted packets
  qtm_packet read_rsps[NumPeers][int];
  int rsp_delivered[NumPeers];

  // Inbound: every WRITE each peer sent, in sending order
  qtm_inbound inbound[NumPeers][$];
  bit probes[NumPeers][bit [SeqWidth-1:0]];

  function new(qtm_env_cfg cfg, qtm_ref_model ref_model, qtm_coverage cov);
    this.cfg = cfg;
    this.ref_model = ref_model;
    this.cov = cov;
  endfunction

  function void report(string text);
    $error("scoreboard: %s", text);
    errors++;
  endfunction

  // Forget the outbound history, as after a reset of the hub
  function void restart_outbound();
    foreach (seen_pkts[p]) begin
      seen_pkts[p].delete();
      delivered[p] = 0;
      next_delivery[p] = 0;
      failed[p].delete();
      late_allowed[p].delete();
      late_delivered[p].delete();
      read_rsps[p].delete();
      rsp_delivered[p] = 0;
    end
  endfunction

  // Everything acknowledged so far may be lost by a reset of the hub
  function void reset_inbound();
    foreach (inbound[p, i]) inbound[p][i].optional = 1;
  endfunction

  // Outbound checks ---------------------------------------------------------

  function bit same_request(qtm_packet seen, qtm_packet want);
    return seen.dst == want.dst && seen.src == want.src && seen.ptype == want.ptype && seen.len == want.len &&
        seen.addr == want.addr && seen.payload == want.payload;
  endfunction

  // Packet n to a peer, in the order the packets started on the wire
  function void hub_packet(int peer, qtm_packet pkt, bit first, int n);
    if (pkt.ptype == PKT_READ_RSP) reads.rsp_seen(peer, pkt, first);
    if (!first) begin
      resends[peer]++;
      return;
    end
    if (pkt.ptype == PKT_READ_RSP) begin
      read_rsps[peer][n] = pkt;
      return;
    end
    seen_pkts[peer][n] = pkt;
    if (n >= ref_model.packets[peer].size()) begin
      report($sformatf("packet with no voted op behind it: %s", pkt.describe()));
      return;
    end
    if (!same_request(pkt, ref_model.packets[peer][n])) begin
      report($sformatf("packet %0d to %02h does not match voted op %0d: seen %s payload %p, voted %s payload %p",
                       n, pkt.dst, ref_model.packet_op[peer][n], pkt.describe(), pkt.payload,
                       ref_model.packets[peer][n].describe(), ref_model.packets[peer][n].payload));
      return;
    end
    check_presented(ref_model.packet_op[peer][n], pkt);
    if (latency_from >= 0 && ref_model.packet_op[peer][n] >= latency_from) note_latency(ref_model.packet_op[peer][n], pkt);
  endfunction

  // An op takes effect only once every live slice that is not voted out has presented it
  function void check_presented(int index, qtm_packet pkt);
    qtm_expect_op outcome = ref_model.outcome_of(index);
    if (outcome == null) return;
    for (int s = 0; s < NumSlices; s++) begin
      longint last = -1;
      if (!outcome.live[s] || outcome.voted_out[s]) continue;
      // The latest result for op index; a packet leaves soon after its op, so search from the newest
      for (int i = slices[s].results.size() - 1; i >= 0; i--) begin
        qtm_slice_result result = slices[s].results[i];
        if (result.op.index == index && !result.op.extra) begin
          last = result.w_cycle > result.aw_cycle ? result.w_cycle : result.aw_cycle;
          break;
        end
      end
      if (last < 0 || last >= pkt.first_cycle)
        report($sformatf("op %0d left at cycle %0d before slice %0d presented it (%0d)", index, pkt.first_cycle, s,
                         last));
    end
  endfunction

  // Cycles from the last live slice's W handshake to the first flit
  function void note_latency(int index, qtm_packet pkt);
    longint last = -1;
    int cycles;
    for (int s = 0; s < NumSlices; s++) begin
      if (!ref_model.cfg.live_mask[s]) continue;
      foreach (slices[s].results[i]) begin
        qtm_slice_result result = slices[s].results[i];
        if (result.op.index == index && !result.op.extra) begin
          if (result.w_cycle > last) last = result.w_cycle;
          if (result.aw_cycle > last) last = result.aw_cycle;
        end
      end
    end
    cycles = int'(pkt.first_cycle - last);
    latency.push_back(cycles);
    latency_port.push_back(pkt.port);
    latency_op.push_back(index);
    latency_first.push_back(pkt.first_cycle);
    if (cov != null) cov.sample_latency(cycles);
    $display("[%0d] latency op %0d to port %0d: %0d cycles from the last W handshake to the first flit", cycle,
             index, pkt.port, cycles);
  endfunction

  // Deliveries follow the first appearances, less the packets that the hub failed
  function void hub_delivered(int peer, qtm_packet pkt);
    int n;
    if (pkt.ptype == PKT_READ_RSP) begin
      reads.rsp_delivered(peer, pkt);
      rsp_delivered[peer]++;
      return;
    end
    if (failed[peer].first(n)) begin
      do begin
        if (n < ref_model.packets[peer].size() && seen_pkts[peer].exists(n) && seen_pkts[peer][n].same_content(pkt))
        begin
          if (late_allowed[peer].exists(n) && !late_delivered[peer].exists(n)) begin
            late_delivered[peer][n] = 1;
            $display("[%0d] scoreboard: peer %0d got failed packet %0d, whose first beat was on the link: %s", cycle,
                     peer, n, pkt.describe());
          end else if (late_delivered[peer].exists(n)) begin
            report($sformatf("peer %0d got failed packet %0d a second time: %s", peer, n, pkt.describe()));
          end else begin
            report($sformatf("peer %0d got packet %0d, which the hub had to fail: %s", peer, n, pkt.describe()));
          end
          return;
        end
      end while (failed[peer].next(n));
    end
    while (failed[peer].exists(next_delivery[peer])) next_delivery[peer]++;
    if (!seen_pkts[peer].exists(next_delivery[peer]) || !seen_pkts[peer][next_delivery[peer]].same_content(pkt))
      report($sformatf("peer %0d delivery %0d out of order: %s", peer, delivered[peer], pkt.describe()));
    next_delivery[peer]++;
    delivered[peer]++;
  endfunction

  // The test knows that the hub must fail this packet (a destination reset while it was unacknowledged)
  function void expect_failed(int peer, int n);
    failed[peer][n] = 1;
  endfunction

  // A failed packet whose first beat was already valid on a link still completes there, so it may reach
  // the peer, once
  function void allow_late_delivery(int peer, int n);
    late_allowed[peer][n] = 1;
  endfunction

  function int late_deliveries(int peer);
    return late_delivered[peer].num();
  endfunction

  // A refused packet must never reach a slice
  function void peer_refused(int peer, qtm_packet pkt);
    reads.req_refused(peer, pkt);
    for (int i = 0; i < inbound[peer].size(); i++) begin
      if (inbound[peer][i].pkt == pkt) begin
        inbound[peer].delete(i);
        break;
      end
    end
  endfunction

  // Inbound records ----------------------------------------------------------

  function void peer_sent(int peer, qtm_packet pkt);
    qtm_inbound item;
    if (pkt.ptype == PKT_READ_REQ) begin
      reads.req_sent(peer, pkt);
      return;
    end
    if (pkt.recorded) return;
    pkt.recorded = 1;
    item = new();
    item.peer = peer;
    item.number = inbound[peer].size();
    item.pkt = pkt;
    item.slice_addr = cfg.in_base[peer] + MemAddrWidth'(pkt.addr[OffsetWidth-1:0]);
    inbound[peer].push_back(item);
    if (cov != null) cov.sample_in_packet(pkt, pkt.port);
  endfunction

  // Recent packets are acknowledged first, so search from the newest
  function void peer_acked(int peer, qtm_packet pkt);
    reads.req_acked(peer, pkt);
    for (int i = inbound[peer].size() - 1; i >= 0; i--) begin
      if (inbound[peer][i].pkt == pkt) begin
        inbound[peer][i].acked = 1;
        break;
      end
    end
  endfunction

  // A packet its sender gave up on may or may not have been delivered
  function void peer_failed(int peer, qtm_packet pkt);
    reads.req_failed(peer, pkt);
    for (int i = 0; i < inbound[peer].size(); i++) if (inbound[peer][i].pkt == pkt) inbound[peer][i].optional = 1;
  endfunction

  function void probe_sent(int peer, qtm_packet pkt);
    probes[peer][pkt.seq] = 1;
  endfunction

  function bit is_probe(int peer, bit [SeqWidth-1:0] seq);
    return probes[peer].exists(seq);
  endfunction

  function int window_of(bit [MemAddrWidth-1:0] addr);
    foreach (cfg.in_base[p]) if (addr >= cfg.in_base[p] && addr < cfg.in_base[p] + cfg.in_size) return p;
    return -1;
  endfunction

  // Match one slice's write log against the peers' packets; returns the order of completed packets
  function void match_slice(int slice, ref string order[$], input bit must_finish);
    int packet[NumPeers];
    int offset[NumPeers];
    int other_writes;
    order.delete();
    foreach (packet[p]) begin
      packet[p] = 0;
      offset[p] = 0;
    end
    foreach (mems[slice].log[w]) begin
      qtm_mem_write write = mems[slice].log[w];
      int peer;
      bit matched = 0;
      if (write.addr.size() == 0) continue;
      peer = window_of(write.addr[0]);
      if (peer < 0) begin
        other_writes++;
        continue;
      end

      // Skip packets that may have been lost to a reset
      while (packet[peer] < inbound[peer].size()) begin
        qtm_inbound item = inbound[peer][packet[peer]];
        if (write.addr[0] == item.slice_addr + offset[peer]) begin
          matched = 1;
          break;
        end
        if (!item.optional || offset[peer] != 0) break;
        packet[peer]++;
      end
      // A packet lost to a reset may be delivered again in the next incarnation
      if (!matched) begin
        for (int i = packet[peer] - 1; i >= 0; i--) begin
          if (inbound[peer][i].optional && offset[peer] == 0 && write.addr[0] == inbound[peer][i].slice_addr) begin
            packet[peer] = i;
            matched = 1;
            break;
          end
        end
      end
      if (!matched) begin
        report($sformatf("slice %0d write %0d at %010h (%0d bytes) is not the next write of peer %0d", slice,
                         write.order, write.addr[0], write.addr.size(), peer));
        return;
      end
      foreach (write.addr[i]) begin
        qtm_inbound item;
        if (packet[peer] >= inbound[peer].size()) begin
          report($sformatf("slice %0d write %0d runs past the packets of peer %0d", slice, write.order, peer));
          return;
        end
        item = inbound[peer][packet[peer]];
        if (write.addr[i] != item.slice_addr + offset[peer] || write.data[i] != item.pkt.payload[offset[peer]]) begin
          report($sformatf("slice %0d write %0d byte %010h=%02h, expected %010h=%02h (peer %0d packet %0d)", slice,
                           write.order, write.addr[i], write.data[i], item.slice_addr + offset[peer],
                           item.pkt.payload[offset[peer]], peer, item.number));
          return;
        end
        offset[peer]++;
        if (offset[peer] == item.pkt.payload.size()) begin
          order.push_back($sformatf("%0d.%0d", peer, item.number));
          offset[peer] = 0;
          packet[peer]++;
        end
      end
    end
    if (other_writes != 0) $display("slice %0d: %0d writes outside the inbound windows", slice, other_writes);
    if (!must_finish) return;
    foreach (packet[p]) begin
      for (int i = packet[p]; i < inbound[p].size(); i++) begin
        if (inbound[p][i].acked && !inbound[p][i].optional) begin
          report($sformatf("slice %0d never got peer %0d packet %0d (%s)", slice, p, i,
                           inbound[p][i].pkt.describe()));
          break;
        end
      end
    end
  endfunction

  // End-of-test checks --------------------------------------------------------

  function void check_slices_inbound();
    string orders[NumSlices][$];
    int reference = -1;
    for (int s = 0; s < NumSlices; s++) begin
      if (!cfg.live_mask[s]) continue;
      match_slice(s, orders[s], ref_model.final_live[s] && !ref_model.halt);
      if (ref_model.final_live[s] && reference < 0) reference = s;
    end
    if (reference < 0) return;
    for (int s = 0; s < NumSlices; s++) begin
      int n = orders[s].size();
      if (!cfg.live_mask[s] || s == reference) continue;
      if (ref_model.final_live[s] && n != orders[reference].size())
        report($sformatf("slice %0d completed %0d inbound writes, slice %0d completed %0d", s, n, reference,
                         orders[reference].size()));
      for (int i = 0; i < n && i < orders[reference].size(); i++) begin
        if (orders[s][i] != orders[reference][i]) begin
          report($sformatf("inbound order differs at %0d: slice %0d has %s, slice %0d has %s", i, s, orders[s][i],
                           reference, orders[reference][i]));
          break;
        end
      end
    end
    $display("inbound: %0d writes in one order on slice %0d", orders[reference].size(), reference);
  endfunction

  function void check_outbound(bit complete);
    foreach (seen_pkts[p]) begin
      int want = ref_model.packets[p].size();
      if (complete && !ref_model.halt && seen_pkts[p].num() != want)
        report($sformatf("peer %0d saw %0d voted packets, expected %0d", p, seen_pkts[p].num(), want));
      if (complete && !ref_model.halt && delivered[p] != want - failed[p].size())
        report($sformatf("peer %0d had %0d packets delivered, expected %0d exactly once", p, delivered[p],
                         want - failed[p].size()));
      $display("outbound to peer %0d: %0d of %0d voted packets seen, %0d delivered, %0d failed, %0d resends", p,
               seen_pkts[p].num(), want, delivered[p], failed[p].size(), resends[p]);
      if (late_delivered[p].num() != 0)
        $display("outbound to peer %0d: %0d failed packets reached it from the link", p, late_delivered[p].num());
    end
  endfunction

  function void check_responses();
    string problems[$];
    ref_model.resolve_ring(problems);
    foreach (problems[i]) report(problems[i]);
    for (int s = 0; s < NumSlices; s++) begin
      bit saw_error = 0;
      foreach (slices[s].results[i]) begin
        qtm_slice_result result = slices[s].results[i];
        qtm_pio_op op = result.op;
        exp_rsp_e want = ref_model.slice_expect[s][i];
        int resp = op.is_write() ? result.bresp : result.rresp;
        qtm_expect_op outcome = op.extra ? null : ref_model.outcome_of(op.index);
        string where = $sformatf("slice %0d %s", s, op.describe());
        if (!result.done) begin
          report($sformatf("%s: no response", where));
          continue;
        end
        if (result.rsp_id != op.id) report($sformatf("%s: response ID %0d", where, result.rsp_id));
        if (!op.is_write() && !result.rlast_ok) report($sformatf("%s: RLAST wrong", where));
        if (!op.is_write() && result.rdata_nonzero) report($sformatf("%s: SLVERR with non-zero data", where));
        if (!op.is_write() && result.rsp_beats != op.axlen + 1)
          report($sformatf("%s: %0d R beats", where, result.rsp_beats));
        case (want)
          // An op that must be answered OKAY shows the slice live at that point, as after a join
          EXP_OKAY: begin
            if (resp != RSP_OKAY) report($sformatf("%s: response %0d, expected OKAY", where, resp));
            else saw_error = 0;
          end
          EXP_SLVERR: if (resp != RSP_SLVERR) report($sformatf("%s: response %0d, expected SLVERR", where, resp));
          default: begin
            // An invalid op is answered SLVERR whether or not the slice is out yet
            if (resp == RSP_SLVERR) begin
              if (!op.is_bad() && !(outcome != null && outcome.read_err)) saw_error = 1;
            end else if (saw_error) begin
              report($sformatf("%s: OKAY after an earlier SLVERR of a voted-out slice", where));
            end
          end
        endcase
        if (halt_cycle >= 0 && result.aw_cycle > halt_cycle + 2 && result.w_cycle > halt_cycle + 2 &&
            resp != RSP_SLVERR)
          report($sformatf("%s: presented after the halt and answered %0d", where, resp));
        if (!op.is_write() && resp == RSP_OKAY) begin
          bit [PioDataWidth-1:0] mask = '1;
          if (outcome == null || !outcome.exec)
            report($sformatf("%s: read answered OKAY but the op never executed", where));
          else if ((result.rdata & mask) != (outcome.read_value & mask))
            report($sformatf("%s: read %016h, expected %016h", where, result.rdata & mask, outcome.read_value & mask));
        end
      end
    end
  endfunction

  function void summary();
    if (latency.size() != 0) begin
      int worst = 0;
      int total = 0;
      foreach (latency[i]) begin
        total += latency[i];
        if (latency[i] > worst) worst = latency[i];
      end
      $display("latency: %0d packets, worst %0d cycles, mean %0d.%0d cycles (limit 12)", latency.size(), worst,
               total / latency.size(), (total * 10 / latency.size()) % 10);
    end
  endfunction
endclass
