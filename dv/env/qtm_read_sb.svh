// Remote read checks

// A READ_REQ that a peer sent us
class qtm_read_req;
  int peer;
  int number;
  qtm_packet pkt;
  bit [MemAddrWidth-1:0] slice_addr;
  bit known_window;
  longint sent_cycle;
  bit acked;
  bit optional;
  bit refused;
  int first_copies;
  int copies;
  int delivered;
  longint last_copy_cycle = -1;
  bit closed;
  bit failed;
  qtm_packet first_rsp;
  qtm_packet rsps[$];
  qtm_packet delivered_rsp;

  function string describe();
    return $sformatf("peer %0d read %0d (seq %0d, slice %010h, %0d bytes)", peer, number, pkt.seq, slice_addr,
                     pkt.len);
  endfunction
endclass

// The bytes one slice returned for one fetch of a request
class qtm_read_copy;
  int slice;
  longint ar_cycle;
  longint last_cycle;
  bit error;
  byte unsigned data[$];
  byte unsigned clean[$];
endclass

class qtm_read_sb;
  qtm_env_cfg cfg;
  qtm_mem_agent mems[NumSlices];
  int errors;

  qtm_read_req reqs[NumPeers][$];
  bit [MemAddrWidth-1:0] window_base[int unsigned];
  int last_number[NumPeers] = '{default: -1};
  int closed_count[NumPeers];
  int sent_count[NumPeers];
  int resends;
  int error_rsps;
  int min_agree;
  bit check_port = 1;
  bit allow_failed;

  // Throughput meter per transmit port
  bit metering[NumPorts];
  longint meter_from[NumPorts];
  longint meter_bytes[NumPorts];
  int meter_rsps[NumPorts];
  int port_rsps[NumPorts];

  // Cover points of the responses
  int unsigned cov_len;
  bit cov_aligned;
  bit cov_cross4k;
  int cov_port;
  bit cov_error;
  bit cov_resend;

  covergroup cg_read;
    coverpoint cov_len {
      bins one = {1};
      bins short_read = {[2 : 31]};
      bins word = {32};
      bins medium_read = {[33 : 511]};
      bins full = {512};
    }
    coverpoint cov_aligned;
    coverpoint cov_cross4k;
    coverpoint cov_port {bins port[] = {0, 1};}
    coverpoint cov_error;
    coverpoint cov_resend;
    len_align: cross cov_len, cov_aligned;
    len_port: cross cov_len, cov_port;
  endgroup

  function new(qtm_env_cfg cfg);
    this.cfg = cfg;
    cg_read = new();
    foreach (cfg.in_window[p]) window_base[cfg.in_window[p]] = cfg.in_base[p];
  endfunction

  function void report(string text);
    $error("read scoreboard: %s", text);
    errors++;
  endfunction

  function void add_window(int unsigned index, bit [MemAddrWidth-1:0] base);
    window_base[index] = base;
  endfunction

  // Slices whose copy must match a released payload: two while at least two slices are live
  function int need_agree();
    if (min_agree != 0) return min_agree;
    return $countones(cfg.live_mask) >= 2 ? 2 : 1;
  endfunction

  // Requests sent and not yet answered, refused or given up
  function int in_flight(int peer);
    return sent_count[peer] - closed_count[peer];
  endfunction

  function void close(qtm_read_req req);
    if (req.closed) return;
    req.closed = 1;
    closed_count[req.peer]++;
  endfunction

  // Requests ----------------------------------------------------------------

  function qtm_read_req find_req(int peer, qtm_packet pkt);
    for (int i = 0; i < reqs[peer].size(); i++) if (reqs[peer][i].pkt == pkt) return reqs[peer][i];
    return null;
  endfunction

  function void req_sent(int peer, qtm_packet pkt);
    qtm_read_req req;
    bit [WindowWidth-1:0] window = pkt.addr[FabAddrWidth-1:OffsetWidth];
    if (find_req(peer, pkt) != null) return;
    req = new();
    req.peer = peer;
    req.number = reqs[peer].size();
    req.pkt = pkt;
    req.sent_cycle = cycle;
    req.known_window = window_base.exists(window);
    if (req.known_window) req.slice_addr = window_base[window] + MemAddrWidth'(pkt.addr[OffsetWidth-1:0]);
    reqs[peer].push_back(req);
    sent_count[peer]++;
  endfunction

  function void req_acked(int peer, qtm_packet pkt);
    qtm_read_req req = find_req(peer, pkt);
    if (req != null) req.acked = 1;
  endfunction

  // A request its sender gave up on may or may not have been accepted
  function void req_failed(int peer, qtm_packet pkt);
    qtm_read_req req = find_req(peer, pkt);
    if (req == null) return;
    req.optional = 1;
    close(req);
    if (!allow_failed && req.known_window)
      report($sformatf("%s was never acknowledged, its sender gave up", req.describe()));
  endfunction

  // The hub must fail every open request of a peer (its destination goes down)
  function void expect_failed(int peer);
    for (int i = 0; i < reqs[peer].size(); i++) begin
      if (reqs[peer][i].closed) continue;
      reqs[peer][i].failed = 1;
      reqs[peer][i].optional = 1;
      close(reqs[peer][i]);
    end
  endfunction

  function void req_refused(int peer, qtm_packet pkt);
    qtm_read_req req = find_req(peer, pkt);
    if (req == null) return;
    req.refused = 1;
    close(req);
  endfunction

  // The request a READ_RSP answers, by its echoed sequence number and tag
  function qtm_read_req answered(int peer, qtm_packet rsp);
    for (int i = reqs[peer].size() - 1; i >= 0; i--) begin
      qtm_read_req req = reqs[peer][i];
      if (req.pkt.seq == rsp.addr[SeqWidth-1:0] && req.pkt.tag == rsp.addr[RspTagLsb+:TagWidth]) return req;
    end
    return null;
  endfunction

  // Fetches seen at the slices -------------------------------------------------

  // Bursts of one fetch: 32-byte words of the range, split at 4 KB
  static function void split(bit [MemAddrWidth-1:0] addr, int unsigned len, ref bit [MemAddrWidth-1:0] starts[$],
                             ref int beats[$]);
    bit [MemAddrWidth-1:0] current = {addr[MemAddrWidth-1:5], 5'd0};
    bit [MemAddrWidth-1:0] last = addr + len - 1;
    starts.delete();
    beats.delete();
    while (current <= last) begin
      bit [MemAddrWidth-1:0] page_end = {current[MemAddrWidth-1:12], 12'hfff};
      bit [MemAddrWidth-1:0] burst_end = last < page_end ? last : page_end;
      starts.push_back(current);
      beats.push_back(int'(burst_end[MemAddrWidth-1:5] - current[MemAddrWidth-1:5]) + 1);
      current = page_end + 1;
    end
  endfunction

  // Every complete fetch of the request's range on one slice between two cycles: bursts split at
  // 4 KB and nowhere else, the first starting at the range's first word. A fetch split any other
  // way is not found, so its response fails the majority check.
  function void fetches(int slice, qtm_read_req req, longint from, longint end_cycle, ref qtm_read_copy found[$]);
    bit [MemAddrWidth-1:0] starts[$];
    int beats[$];
    int offset = int'(req.slice_addr[4:0]);
    found.delete();
    split(req.slice_addr, req.pkt.len, starts, beats);
    for (int i = 0; i < mems[slice].reads.size(); i++) begin
      qtm_mem_read first = mems[slice].reads[i];
      qtm_read_copy copy;
      byte unsigned data[$];
      byte unsigned clean[$];
      int next = i;
      bit complete = 1;
      if (first.ar_cycle < from || first.addr != starts[0] || first.beats != beats[0]) continue;
      copy = new();
      copy.slice = slice;
      copy.ar_cycle = first.ar_cycle;
      foreach (starts[b]) begin
        while (next < mems[slice].reads.size() && mems[slice].reads[next].addr != starts[b]) next++;
        if (next >= mems[slice].reads.size() || mems[slice].reads[next].beats != beats[b] ||
            mems[slice].reads[next].last_cycle < 0 || mems[slice].reads[next].last_cycle >= end_cycle) begin
          complete = 0;
          break;
        end
        foreach (mems[slice].reads[next].data[k]) begin
          data.push_back(mems[slice].reads[next].data[k]);
          clean.push_back(mems[slice].reads[next].clean[k]);
        end
        copy.error |= mems[slice].reads[next].error;
        copy.last_cycle = mems[slice].reads[next].last_cycle;
        next++;
      end
      if (!complete) continue;
      for (int k = 0; k < req.pkt.len; k++) begin
        copy.data.push_back(data[offset+k]);
        copy.clean.push_back(clean[offset+k]);
      end
      found.push_back(copy);
    end
  endfunction

  // Responses on the wire --------------------------------------------------------

  // Every copy of a READ_RSP that starts on a transmit channel, first copies and resends
  function void rsp_seen(int peer, qtm_packet rsp, bit first);
    qtm_read_req req = answered(peer, rsp);
    bit err = rsp.addr[RspErrBit];
    if (rsp.addr[RspErrBit-1:RspTagLsb+TagWidth] != 0)
      report($sformatf("READ_RSP address %08h has bits [30:22] set", rsp.addr));
    port_rsps[rsp.port]++;
    if (metering[rsp.port]) begin
      meter_bytes[rsp.port] += rsp.payload.size();
      meter_rsps[rsp.port]++;
    end
    if (req == null) begin
      report($sformatf("READ_RSP to peer %0d answers no request: %s", peer, rsp.describe()));
      return;
    end
    if (req.refused) report($sformatf("READ_RSP for a denied request, %s: %s", req.describe(), rsp.describe()));
    if (err && (rsp.len != 0 || rsp.payload.size() != 0))
      report($sformatf("error READ_RSP with length %0d and %0d bytes: %s", rsp.len, rsp.payload.size(),
                       rsp.describe()));
    if (!err && (rsp.len != req.pkt.len || rsp.payload.size() != req.pkt.len))
      report($sformatf("READ_RSP length %0d with %0d bytes for %s", rsp.len, rsp.payload.size(), req.describe()));
    if (check_port && rsp.port != cfg.peer_node[peer][0])
      report($sformatf("READ_RSP for %s on port %0d, not the requester's bound port", req.describe(), rsp.port));
    req.copies++;
    req.rsps.push_back(rsp);
    if (first) begin
      req.first_copies++;
      if (req.first_copies > 1)
        report($sformatf("second READ_RSP with a new sequence number for %s: %s", req.describe(), rsp.describe()));
      if (check_port && req.number <= last_number[peer])
        report($sformatf("READ_RSP for %s after the one for read %0d", req.describe(), last_number[peer]));
      if (req.number > last_number[peer]) last_number[peer] = req.number;
      req.first_rsp = rsp;
    end else begin
      resends++;
    end
    if (err) error_rsps++;
    cov_len = req.pkt.len;
    cov_aligned = req.slice_addr[4:0] == 0;
    cov_cross4k = req.known_window && (req.slice_addr[11:0] + req.pkt.len > 'h1000);
    cov_port = rsp.port;
    cov_error = err;
    cov_resend = !first;
    cg_read.sample();
    if (req.known_window) check_payload(req, rsp, first);
    if (rsp.first_cycle > req.last_copy_cycle) req.last_copy_cycle = rsp.first_cycle;
  endfunction

  // A released payload must be what a majority of the live slices returned for one fetch, and
  // what their memories held; an error response is allowed only on a resend that found no majority.
  // The fetch must lie between the start of the copy before it and its own start. A copy stalled
  // partway on a down port finishes after the resend that overtook it, so the copy before it is the
  // latest one that started earlier, not the one that finished last.
  function void check_payload(qtm_read_req req, qtm_packet rsp, bit first);
    longint from = req.sent_cycle;
    int support = 0;
    int fetched = 0;
    qtm_read_copy latest[NumSlices];
    string text = "";
    foreach (req.rsps[i])
      if (req.rsps[i] != rsp && req.rsps[i].first_cycle < rsp.first_cycle && req.rsps[i].first_cycle > from)
        from = req.rsps[i].first_cycle;
    for (int s = 0; s < NumSlices; s++) begin
      qtm_read_copy found[$];
      latest[s] = null;
      if (!cfg.live_mask[s]) continue;
      fetches(s, req, from, rsp.first_cycle, found);
      if (found.size() != 0) begin
        fetched++;
        latest[s] = found[found.size()-1];
      end
      foreach (found[i]) begin
        if (!found[i].error && found[i].data == rsp.payload && found[i].clean == rsp.payload) begin
          support++;
          break;
        end
      end
      text = {text, $sformatf(" slice %0d: %0d fetches", s, found.size())};
    end
    if (rsp.addr[RspErrBit]) begin
      if (first) report($sformatf("error READ_RSP on the first send for %s", req.describe()));
      for (int a = 0; a < NumSlices; a++)
        for (int b = a + 1; b < NumSlices; b++)
          if (latest[a] != null && latest[b] != null && !latest[a].error && !latest[b].error &&
              latest[a].data == latest[b].data)
            report($sformatf("error READ_RSP for %s although slices %0d and %0d agree", req.describe(), a, b));
      return;
    end
    if (support < need_agree())
      report($sformatf("READ_RSP for %s matches %0d slices, needs %0d (%s):%s", req.describe(), support,
                       need_agree(), first ? "first send" : "resend", text));
  endfunction

  function void rsp_delivered(int peer, qtm_packet rsp);
    qtm_read_req req = answered(peer, rsp);
    if (req == null) return;
    req.delivered++;
    if (req.delivered > 1) report($sformatf("%s delivered %0d times", req.describe(), req.delivered));
    if (req.failed) report($sformatf("%s delivered after its destination went down", req.describe()));
    close(req);
    req.delivered_rsp = rsp;
  endfunction

  // Throughput meter ------------------------------------------------------------

  function void meter_start(int port);
    metering[port] = 1;
    meter_from[port] = cycle;
    meter_bytes[port] = 0;
    meter_rsps[port] = 0;
  endfunction

  function real meter_stop(int port);
    metering[port] = 0;
    if (cycle == meter_from[port]) return 0.0;
    return real'(meter_bytes[port]) / real'(cycle - meter_from[port]);
  endfunction

  // End of test ---------------------------------------------------------------------

  // Every live slice got the same W and R bursts in the same order; a slice that left holds a prefix
  function void check_order(bit [NumSlices-1:0] final_live, bit halted);
    int leader = -1;
    for (int s = 0; s < NumSlices; s++) if (cfg.live_mask[s] && final_live[s] && leader < 0) leader = s;
    if (leader < 0)
      for (int s = 0; s < NumSlices; s++)
        if (cfg.live_mask[s] && (leader < 0 || mems[s].events.size() > mems[leader].events.size()))
          leader = s;
    if (leader < 0) return;
    for (int s = 0; s < NumSlices; s++) begin
      int n;
      if (!cfg.live_mask[s] || s == leader) continue;
      n = mems[s].events.size() < mems[leader].events.size() ? mems[s].events.size() :
          mems[leader].events.size();
      for (int i = 0; i < n; i++) begin
        if (mems[s].events[i] != mems[leader].events[i]) begin
          report($sformatf("slice %0d burst %0d is %s, slice %0d burst %0d is %s", s, i, mems[s].events[i],
                           leader, i, mems[leader].events[i]));
          break;
        end
      end
      if (final_live[s] && final_live[leader] && !halted && mems[s].events.size() != mems[leader].events.size())
        report($sformatf("slice %0d got %0d bursts, slice %0d got %0d", s, mems[s].events.size(), leader,
                         mems[leader].events.size()));
      else if (!final_live[s] && final_live[leader] && mems[s].events.size() > mems[leader].events.size())
        report($sformatf("slice %0d left with %0d bursts, more than the %0d of slice %0d", s, mems[s].events.size(),
                         mems[leader].events.size(), leader));
    end
  endfunction

  function void check(bit complete, bit halted, bit [NumSlices-1:0] final_live);
    int total = 0;
    check_order(final_live, halted);
    foreach (reqs[p]) begin
      int answered_count = 0;
      for (int i = 0; i < reqs[p].size(); i++) begin
        qtm_read_req req = reqs[p][i];
        total++;
        if (req.first_copies != 0) answered_count++;
        if (req.refused && req.delivered != 0) report($sformatf("%s was denied and still answered", req.describe()));
        if (complete && !halted && req.acked && !req.optional && !req.refused && req.delivered != 1)
          report($sformatf("%s acknowledged, but its response was delivered %0d times", req.describe(),
                           req.delivered));
      end
      if (reqs[p].size() != 0)
        $display("reads from peer %0d: %0d requests, %0d answered, %0d closed", p, reqs[p].size(), answered_count,
                 closed_count[p]);
    end
    if (total != 0)
      $display("reads: %0d resends, %0d error responses, READ_RSP copies per port %0d and %0d, coverage %0.1f%%",
               resends, error_rsps, port_rsps[0], port_rsps[1], cg_read.get_coverage());
    foreach (mems[s])
      if (cfg.live_mask[s]) $display("slice %0d: %0d read bursts, %0d bursts in all", s, mems[s].reads.size(),
                                     mems[s].events.size());
  endfunction
endclass
