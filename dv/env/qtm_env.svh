// Testbench environment

class qtm_env;
  qtm_env_cfg cfg;
  qtm_coverage cov;
  qtm_ref_model ref_model;
  qtm_scoreboard sb;
  qtm_slice_agent slices[NumSlices];
  qtm_mem_agent mems[NumSlices];
  qtm_fabric fabric;
  qtm_apb_agent apb;
  qtm_configurator regs;
  qtm_pio_op plan[$];
  int unsigned skew[NumSlices];

  function new(qtm_env_cfg cfg, virtual qtm_tb_pio_if pio[NumSlices], virtual qtm_tb_mem_if mem[NumSlices],
               virtual qtm_tb_stream_if tx[NumPorts], virtual qtm_tb_stream_if rx[NumPorts],
               virtual qtm_tb_apb_if apb_vif);
    this.cfg = cfg;
    cov = new();
    ref_model = new(cfg, cov);
    sb = new(cfg, ref_model, cov);
    sb.reads = new(cfg);
    fabric = new(cfg, cov);
    fabric.peers = new[NumPorts];
    for (int s = 0; s < NumSlices; s++) begin
      slices[s] = new(s, pio[s], cfg, cov);
      mems[s] = new(s, mem[s], cfg, cov);
      sb.slices[s] = slices[s];
      sb.mems[s] = mems[s];
      sb.reads.mems[s] = mems[s];
    end
    for (int p = 0; p < NumPorts; p++) begin
      fabric.sinks[p] = new(p, tx[p], cfg, fabric, cov);
      fabric.sources[p] = new(p, rx[p], cfg, fabric, cov);
      fabric.peers[p] = new(p, cfg.peer_node[p], cfg, fabric, cov);
      fabric.peers[p].sb = sb;
    end
    apb = new(apb_vif);
    apb.fabric = fabric;
    regs = new(apb, cfg);
  endfunction

  function void idle();
    foreach (slices[s]) slices[s].idle();
    foreach (mems[s]) mems[s].idle();
    apb.idle();
  endfunction

  // Start every model; they run until the end of the test
  task automatic start();
    for (int s = 0; s < NumSlices; s++) begin
      automatic int slice = s;
      fork
        slices[slice].collect();
        mems[slice].run();
      join_none
    end
    for (int p = 0; p < NumPorts; p++) begin
      automatic int port = p;
      fork
        fabric.sinks[port].run();
        fabric.sources[port].run();
        peer_clock(port);
      join_none
    end
  endtask

  // Add the spare node on port 0, which takes only PIO packets, ahead of the bring-up
  task automatic add_spare_peer();
    automatic int peer = fabric.peers.size();
    fabric.peers = new[peer + 1] (fabric.peers);
    fabric.peers[peer] = new(peer, cfg.peer_node[peer], cfg, fabric, cov);
    fabric.peers[peer].sb = sb;
    fork
      peer_clock(peer);
    join_none
  endtask

  task automatic peer_clock(int peer);
    forever begin
      @(posedge fabric.sinks[fabric.peers[peer].home_port].vif.clk_i);
      if (rst_n) fabric.peers[peer].tick();
    end
  endtask

  // Draw the program: one randomize call per op
  function void build_program(int unsigned count);
    plan.delete();
    for (int i = 0; i < count; i++) begin
      qtm_pio_op op = new();
      op.weight_write = cfg.weight_write;
      op.weight_irq = cfg.weight_irq;
      op.weight_read = cfg.weight_read;
      op.weight_local = cfg.weight_local;
      op.weight_bad = cfg.weight_bad;
      if (!op.randomize()) $fatal(1, "program op %0d did not randomize", i);
      op.index = i;
      op.build(cfg);
      plan.push_back(op);
      cov.sample_op(op);
    end
  endfunction

  // Give each slice its copy, with the divergence knobs applied
  function void deal(int unsigned skews[NumSlices]);
    ref_model.plan = plan;
    foreach (mems[s]) mems[s].corrupt_reads = cfg.diverge_mem && s == cfg.diverge_slice;
    for (int s = 0; s < NumSlices; s++) begin
      qtm_pio_op mine[$];
      foreach (plan[i]) begin
        if (s == cfg.diverge_slice && i == cfg.diverge_op) begin
          qtm_pio_op other = plan[i].clone();
          other.data = ~other.data;
          other.wdata[0] = other.data;
          mine.push_back(other);
        end else begin
          mine.push_back(plan[i]);
        end
      end
      skew[s] = skews[s];
      slices[s].load(mine, skews[s]);
      ref_model.slice_ops[s] = mine;
    end
    ref_model.predict();
  endfunction

  // Insert an op that only one slice issues, ahead of program op index
  function void insert_extra(int slice, int index, qtm_pio_op op, int unsigned pause_before);
    qtm_pio_op extra = op.clone();
    extra.extra = 1;
    extra.index = index;
    slices[slice].ops.insert(index, extra);
    slices[slice].pause.insert(index, pause_before);
    ref_model.slice_ops[slice].insert(index, extra);
  endfunction

  function void draw_skews(ref int unsigned skews[NumSlices]);
    for (int s = 0; s < NumSlices; s++) skews[s] = $urandom_range(cfg.skew_max[s]);
  endfunction

  // Inbound writes from the peers: every length class and alignment
  function void queue_peer_writes(int peer, int unsigned count, bit cross_4k);
    for (int i = 0; i < count; i++) begin
      int unsigned len;
      int unsigned offset;
      byte unsigned data[$];
      case ($urandom_range(7))
        0: len = $urandom_range(16, 1);
        1: len = $urandom_range(32, 17);
        2: len = cfg.peer_len_max;
        3: len = cfg.peer_len_min;
        default: len = $urandom_range(cfg.peer_len_max, cfg.peer_len_min);
      endcase
      if (len < cfg.peer_len_min) len = cfg.peer_len_min;
      if (len > cfg.peer_len_max) len = cfg.peer_len_max;
      if (cross_4k && $urandom_range(1)) offset = 'h1000 * $urandom_range(6, 1) - $urandom_range(len - 1, 0);
      else offset = $urandom_range(cfg.in_span - len, 0);
      for (int b = 0; b < len; b++) data.push_back(8'($urandom()));
      fabric.peers[peer].queue_write(cfg.in_window[peer], offset, data);
    end
  endfunction

  task automatic run_slices();
    for (int s = 0; s < NumSlices; s++) begin
      automatic int slice = s;
      fork
        if (slices[slice].ops.size() != 0) slices[slice].run_program();
      join_none
    end
    wait_slices();
  endtask

  task automatic wait_slices();
    forever begin
      bit busy = 0;
      foreach (slices[s]) if (slices[s].ops.size() != 0 && !slices[s].finished) busy = 1;
      if (!busy) break;
      @(posedge fabric.sinks[0].vif.clk_i);
    end
  endtask

  // Wait until the peers have nothing unacknowledged and the memories have been quiet for a while
  task automatic wait_quiet(int unsigned quiet_cycles = 600, longint unsigned limit = 300000);
    longint start = cycle;
    int quiet = 0;
    int last_writes = -1;
    while (quiet < quiet_cycles) begin
      int writes = 0;
      bit busy = 0;
      @(posedge fabric.sinks[0].vif.clk_i);
      foreach (mems[s]) writes += mems[s].log.size() + mems[s].b_q.size() + mems[s].aw_q.size();
      foreach (fabric.peers[p]) if (!fabric.peers[p].idle()) busy = 1;
      foreach (fabric.sources[p]) if (fabric.sources[p].queue.size() != 0) busy = 1;
      foreach (sb.delivered[p])
        if (!ref_model.halt && sb.delivered[p] < ref_model.packets[p].size() - sb.failed[p].size()) busy = 1;
      if (busy || writes != last_writes) quiet = 0;
      else quiet++;
      last_writes = writes;
      if (cycle - start > limit) begin
        $error("traffic did not settle within %0d cycles", limit);
        sb.errors++;
        break;
      end
    end
  endtask

  // One line of progress for the log
  function void progress();
    string text = $sformatf("[%0d] progress:", cycle);
    foreach (slices[s])
      text = {text, $sformatf(" slice%0d %0d/%0d ops (w%0d r%0d)", s, slices[s].results.size(), slices[s].ops.size(),
                              slices[s].writes_out, slices[s].reads_out)};
    foreach (mems[s]) text = {text, $sformatf(" mem%0d %0d writes", s, mems[s].log.size())};
    foreach (fabric.peers[p])
      text = {text, $sformatf(" peer%0d out %0d pend %0d got %0d/%0d", p, fabric.peers[p].outstanding.size(),
                              fabric.peers[p].pending.size(), sb.delivered[p], ref_model.packets[p].size())};
    $display("%s", text);
  endfunction

  function int errors();
    int total = sb.errors + sb.reads.errors + fabric.errors + apb.errors;
    foreach (slices[s]) total += slices[s].errors + mems[s].errors;
    foreach (fabric.sinks[p]) total += fabric.sinks[p].errors;
    foreach (fabric.peers[p]) total += fabric.peers[p].errors;
    return total;
  endfunction

  function void final_check(bit complete = 1);
    sb.check_responses();
    sb.check_outbound(complete);
    sb.check_slices_inbound();
    sb.reads.check(complete, ref_model.halt, ref_model.final_live);
    sb.summary();
    cov.summary();
    foreach (slices[s])
      $display("slice %0d: longest AW wait %0d cycles, longest W wait after its AW was taken %0d cycles", s,
               slices[s].aw_wait_max, slices[s].w_wait_max);
    foreach (fabric.peers[p]) begin
      qtm_peer peer = fabric.peers[p];
      $display("peer %02h: %0d of ours acknowledged, %0d delivered from the hub, %0d duplicates, %0d out of window",
               peer.node, peer.acked_ok, peer.delivered, peer.duplicates, peer.out_of_window);
      peer.failure_summary();
    end
    apb.check_dest_taken();
  endfunction
endclass
