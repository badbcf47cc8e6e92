// Fabric streams: the sink of the hub's transmit side and the source of its receive side

typedef class qtm_fabric;

class qtm_stream_sink;
  int port;
  virtual qtm_tb_stream_if vif;
  qtm_env_cfg cfg;
  qtm_fabric fabric;
  qtm_coverage cov;

  byte unsigned bytes[$];
  bit in_packet;
  longint first_cycle = -1;
  bit was_waiting;
  bit [FabDataWidth-1:0] held_data;
  bit [FabKeepWidth-1:0] held_keep;
  bit held_last;
  int unsigned stall_percent;
  int unsigned stall_burst;
  int unsigned hold_after_first;

  // Hold tready low for hold_after_cycles from the cycle after the last beat of the first packet to
  // hold_after_node with sequence number hold_after_seq, and the cycle in which that hold began
  int hold_after_seq = -1;
  bit [NodeWidth-1:0] hold_after_node;
  int unsigned hold_after_cycles;
  longint held_from = -1;
  int packets;
  int beats;
  int errors;
  bit truncated;

  // Count idle beats inside a packet instead of failing on them; the stream protocol allows them
  bit allow_idle;
  int idle_beats;
  string pending_text;
  longint pending_cycle;

  function new(int port, virtual qtm_tb_stream_if vif, qtm_env_cfg cfg, qtm_fabric fabric, qtm_coverage cov);
    this.port = port;
    this.vif = vif;
    this.cfg = cfg;
    this.fabric = fabric;
    this.cov = cov;
    stall_percent = cfg.tx_stall_percent;
  endfunction

  function void report(string text);
    $error("port %0d transmit: %s", port, text);
    errors++;
  endfunction

  function void drop_partial(string why);
    if (in_packet || bytes.size() != 0) begin
      $display("[%0d] port %0d transmit: partial packet of %0d bytes discarded (%s)", cycle, port, bytes.size(),
               why);
      truncated = 1;
    end
    bytes.delete();
    in_packet = 0;
    first_cycle = -1;
    was_waiting = 0;
  endfunction

  task automatic run();
    vif.tready <= 0;
    forever begin
      @(posedge vif.clk_i);
      if (!rst_n) begin
        drop_partial("reset");
        vif.tready <= 0;
        continue;
      end
      check_and_take();
      if (stall_burst != 0) begin
        stall_burst--;
        vif.tready <= 0;
      end else begin
        vif.tready <= $urandom_range(99) >= stall_percent;
      end
    end
  endtask

  // A halt may drop tvalid up to two cycles before halt_o rises, so hold the verdict
  function void note(string text);
    if (pending_text == "") begin
      pending_text = text;
      pending_cycle = cycle;
    end
  endfunction

  function void check_and_take();
    bit frozen = halt;

    // Fail on an unknown handshake or halt, which the checks below would take as low
    if ($isunknown({vif.tvalid, vif.tready, halt})) begin
      report($sformatf("unknown tvalid %b, tready %b or halt %b", vif.tvalid, vif.tready, halt));
    end
    if (frozen) pending_text = "";
    else if (pending_text != "" && cycle - pending_cycle > 3) begin
      report(pending_text);
      pending_text = "";
    end

    // Stream rules: valid held and data stable until taken
    if (was_waiting && !frozen) begin
      if (!vif.tvalid) note("tvalid dropped before tready");
      else if (vif.tdata != held_data || vif.tkeep != held_keep || vif.tlast != held_last)
        report("data changed while waiting for tready");
    end
    if (in_packet && !vif.tvalid && !frozen) begin
      if (allow_idle) idle_beats++;
      else note("idle beat inside a packet");
    end
    if (frozen && in_packet && !vif.tvalid) drop_partial("halt");
    if (vif.tvalid && first_cycle < 0) begin
      first_cycle = cycle;
      fabric.started(port, vif.tdata);
    end
    was_waiting = vif.tvalid && !vif.tready;
    held_data = vif.tdata;
    held_keep = vif.tkeep;
    held_last = vif.tlast;
    if (cov != null) cov.sample_stall(port, "fab_tx", vif.tvalid, vif.tready);
    if (!(vif.tvalid && vif.tready)) return;

    // Beat taken
    beats++;
    if (vif.tlast) begin
      int count = 0;
      while (count < FabKeepWidth && vif.tkeep[count]) count++;
      if (count == 0 || vif.tkeep != FabKeepWidth'((1 << count) - 1))
        report($sformatf("last tkeep %04h is not a run from byte 0", vif.tkeep));
    end else if (vif.tkeep != '1) begin
      report($sformatf("tkeep %04h on a beat that is not last", vif.tkeep));
    end
    for (int i = 0; i < FabKeepWidth; i++) begin
      if (vif.tkeep[i]) bytes.push_back(vif.tdata[8*i+:8]);
      else if (vif.tdata[8*i+:8] != 0) report($sformatf("byte %0d outside tkeep is %02h, not zero", i,
                                                        vif.tdata[8*i+:8]));
    end
    // Hold the rest of a packet behind its first beat when asked
    if (!in_packet && !vif.tlast && hold_after_first != 0) begin
      stall_burst = hold_after_first;
      hold_after_first = 0;
    end
    in_packet = !vif.tlast;
    if (vif.tlast && hold_after_seq >= 0 && bytes.size() >= HeaderBytes && bytes[0] == hold_after_node &&
        pkt_type_e'(bytes[2][2:0]) != PKT_ACK && {bytes[5], bytes[4]} == SeqWidth'(hold_after_seq)) begin
      stall_burst = hold_after_cycles;
      hold_after_seq = -1;
      held_from = cycle + 1;
    end
    if (vif.tlast) begin
      packets++;
      fabric.from_hub(port, bytes, first_cycle);
      bytes.delete();
      first_cycle = -1;
    end
  endfunction
endclass

class qtm_stream_source;
  int port;
  virtual qtm_tb_stream_if vif;
  qtm_env_cfg cfg;
  qtm_fabric fabric;
  qtm_coverage cov;
  qtm_beats queue[$];
  int unsigned gap_percent;
  int packets;

  // Start the next packet in the cycle after a last beat, with no idle beat between
  bit back_to_back;

  function new(int port, virtual qtm_tb_stream_if vif, qtm_env_cfg cfg, qtm_fabric fabric, qtm_coverage cov);
    this.port = port;
    this.vif = vif;
    this.cfg = cfg;
    this.fabric = fabric;
    this.cov = cov;
    gap_percent = cfg.rx_gap_percent;
  endfunction

  function void push(qtm_beats item);
    queue.push_back(item);
  endfunction

  function void push_front(qtm_beats item);
    queue.push_front(item);
  endfunction

  task automatic run();
    bit chained = 0;
    vif.tvalid <= 0;
    vif.tdata <= 0;
    vif.tkeep <= 0;
    vif.tlast <= 0;
    forever begin
      qtm_beats item;
      if (!chained) @(posedge vif.clk_i);
      chained = 0;
      if (queue.size() == 0 || $urandom_range(99) < gap_percent) begin
        vif.tvalid <= 0;
        continue;
      end
      item = queue.pop_front();
      repeat (item.delay) @(posedge vif.clk_i);
      foreach (item.data[i]) begin
        vif.tvalid <= 1;
        vif.tdata <= item.data[i];
        vif.tkeep <= item.keep[i];
        vif.tlast <= i == item.data.size() - 1;
        forever begin
          @(posedge vif.clk_i);
          if (rst_n && $isunknown(vif.tready)) begin
            $error("port %0d receive: unknown tready", port);
            fabric.errors++;
          end
          if (cov != null) cov.sample_stall(port, "fab_rx", 1, vif.tready);
          if (vif.tready) break;
        end
      end
      packets++;
      if (item.pkt != null) begin
        if (item.pkt.arrived < 0) item.pkt.arrived = cycle;
        item.pkt.arrivals++;
      end
      fabric.sent_to_hub(port, item);
      if (back_to_back && queue.size() != 0 && queue[0].delay == 0) begin
        chained = 1;
        continue;
      end
      vif.tvalid <= 0;
      vif.tlast <= 0;
    end
  endtask
endclass
