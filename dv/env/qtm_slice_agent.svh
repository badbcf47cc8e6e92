// Slice model: replays the program on one PIO port

typedef enum int {
  RSP_NONE = -1,
  RSP_OKAY = 0,
  RSP_SLVERR = 2
} rsp_e;

// What one slice saw for one op
class qtm_slice_result;
  qtm_pio_op op;
  int position;
  int bresp = RSP_NONE;
  int rresp = RSP_NONE;
  bit [PioDataWidth-1:0] rdata;
  bit [PioIdWidth-1:0] rsp_id;
  int rsp_beats;
  bit rlast_ok = 1;
  bit rdata_nonzero;
  longint aw_cycle = -1;
  longint w_cycle = -1;
  longint rsp_cycle = -1;
  bit done;
endclass

class qtm_slice_agent;
  int slice;
  virtual qtm_tb_pio_if vif;
  qtm_env_cfg cfg;
  qtm_coverage cov;

  // Per-slice program copy and the pause before each op
  qtm_pio_op ops[$];
  int unsigned pause[$];
  qtm_slice_result results[$];

  int unsigned writes_out;
  int unsigned reads_out;
  int b_wait[$];
  int r_wait[$];
  bit running;
  bit finished;
  bit eager;
  int aw_waited;
  int aw_wait_max;
  longint w_wait_max;
  int unsigned bready_percent = 100;
  int unsigned rready_percent = 100;
  int errors;

  // Wait before the op at this position until cleared, give up the rest of the program, and start a
  // program again at a position, after ops appended to the ones already run
  int hold_before = -1;
  bit abandon;
  int resume_at;

  function new(int slice, virtual qtm_tb_pio_if vif, qtm_env_cfg cfg, qtm_coverage cov);
    this.slice = slice;
    this.vif = vif;
    this.cfg = cfg;
    this.cov = cov;
  endfunction

  function void idle();
    vif.awvalid <= 0;
    vif.wvalid <= 0;
    vif.arvalid <= 0;
    vif.bready <= 0;
    vif.rready <= 0;
    vif.awid <= 0;
    vif.awaddr <= 0;
    vif.awlen <= 0;
    vif.awsize <= 0;
    vif.awburst <= 2'b01;
    vif.wdata <= 0;
    vif.wstrb <= 0;
    vif.wlast <= 0;
    vif.arid <= 0;
    vif.araddr <= 0;
    vif.arlen <= 0;
    vif.arsize <= 0;
    vif.arburst <= 2'b01;
  endfunction

  // Load a program; the pause list holds the skew and stalls
  function void load(qtm_pio_op plan[$], int unsigned skew);
    ops.delete();
    pause.delete();
    results.delete();
    foreach (plan[i]) begin
      ops.push_back(plan[i]);
      pause.push_back(i == 0 ? skew : ($urandom_range(99) < cfg.stall_percent ? $urandom_range(cfg.stall_max) : 0));
    end
  endfunction

  function void flush();
    writes_out = 0;
    reads_out = 0;
    b_wait.delete();
    r_wait.delete();
    running = 0;
  endfunction

  task automatic run_program();
    running = 1;
    finished = 0;
    for (int position = resume_at; position < ops.size(); position++) begin
      qtm_slice_result result;
      while (position == hold_before && !abandon) @(posedge vif.clk_i);
      if (abandon) break;
      result = new();
      result.op = ops[position];
      result.position = position;
      results.push_back(result);
      repeat (pause[position]) @(posedge vif.clk_i);
      if (ops[position].is_write()) begin
        while (reads_out != 0 || writes_out >= cfg.max_writes_out) @(posedge vif.clk_i);
        issue_write(result);
      end else begin
        while (writes_out != 0 || reads_out != 0) @(posedge vif.clk_i);
        issue_read(result);
      end
    end
    while (writes_out != 0 || reads_out != 0) @(posedge vif.clk_i);
    finished = 1;
  endtask

  task automatic issue_write(qtm_slice_result result);
    qtm_pio_op op = result.op;
    int unsigned aw_delay = !eager && $urandom_range(99) < 30 ? $urandom_range(3) : 0;
    int unsigned w_delay = !eager && $urandom_range(99) < 30 ? $urandom_range(3) : 0;
    writes_out++;
    b_wait.push_back(results.size() - 1);
    fork
      begin
        repeat (aw_delay) @(posedge vif.clk_i);
        vif.awvalid <= 1;
        vif.awid <= op.id;
        vif.awaddr <= op.axaddr;
        vif.awlen <= op.axlen;
        vif.awsize <= op.axsize;
        vif.awburst <= 2'b01;
        forever begin
          @(posedge vif.clk_i);
          if (cov != null) cov.sample_stall(slice, "pio_aw", 1, vif.awready);
          if (vif.awready) break;
          aw_waited++;
          if (aw_waited > aw_wait_max) aw_wait_max = aw_waited;
        end
        aw_waited = 0;
        result.aw_cycle = cycle;
        vif.awvalid <= 0;
      end
      begin
        repeat (w_delay) @(posedge vif.clk_i);
        for (int beat = 0; beat <= op.axlen; beat++) begin
          vif.wvalid <= 1;
          vif.wdata <= op.ring_software ? PioDataWidth'(op.consumer_value(cfg)) : op.wdata[beat];
          vif.wstrb <= op.strb;
          vif.wlast <= beat == op.axlen;
          forever begin
            @(posedge vif.clk_i);
            if (vif.wready) break;
            if (result.aw_cycle >= 0 && cycle - result.aw_cycle > w_wait_max) w_wait_max = cycle - result.aw_cycle;
          end
        end
        result.w_cycle = cycle;
        vif.wvalid <= 0;
        vif.wlast <= 0;
      end
    join
  endtask

  task automatic issue_read(qtm_slice_result result);
    qtm_pio_op op = result.op;
    reads_out++;
    r_wait.push_back(results.size() - 1);
    vif.arvalid <= 1;
    vif.arid <= op.id;
    vif.araddr <= op.axaddr;
    vif.arlen <= op.axlen;
    vif.arsize <= op.axsize;
    vif.arburst <= 2'b01;
    do @(posedge vif.clk_i); while (!vif.arready);
    result.aw_cycle = cycle;
    vif.arvalid <= 0;
  endtask

  // Collect B and R, with random ready
  task automatic collect();
    forever begin
      @(posedge vif.clk_i);
      if (rst_n && $isunknown({vif.awready, vif.wready, vif.arready, vif.bvalid, vif.rvalid})) begin
        $error("slice %0d PIO: unknown awready %b, wready %b, arready %b, bvalid %b or rvalid %b",
               slice, vif.awready, vif.wready, vif.arready, vif.bvalid, vif.rvalid);
        errors++;
      end
      if (vif.bvalid && vif.bready) take_b();
      if (vif.rvalid && vif.rready) take_r();
      vif.bready <= $urandom_range(99) < bready_percent;
      vif.rready <= $urandom_range(99) < rready_percent;
      if (cov != null) cov.sample_stall(slice, "pio_b", vif.bvalid, vif.bready);
    end
  endtask

  function void take_b();
    qtm_slice_result result;
    if (b_wait.size() == 0) begin
      $error("slice %0d: B with ID %0d and no write waiting", slice, vif.bid);
      errors++;
      return;
    end
    result = results[b_wait.pop_front()];
    result.bresp = vif.bresp;
    result.rsp_id = vif.bid;
    result.rsp_cycle = cycle;
    result.done = 1;
    writes_out--;
  endfunction

  function void take_r();
    qtm_slice_result result;
    if (r_wait.size() == 0) begin
      $error("slice %0d: R with ID %0d and no read waiting", slice, vif.rid);
      errors++;
      return;
    end
    result = results[r_wait[0]];
    result.rsp_beats++;
    if (result.rsp_beats == 1 || vif.rresp != RSP_OKAY) result.rresp = vif.rresp;
    result.rdata = vif.rdata;
    if (vif.rresp == RSP_SLVERR && vif.rdata != 0) result.rdata_nonzero = 1;
    result.rsp_id = vif.rid;
    if (vif.rlast != (result.rsp_beats == result.op.axlen + 1)) result.rlast_ok = 0;
    if (vif.rlast) begin
      // Note the first producer value the hub returns for each op
      if (result.op.kind == OP_LOC_READ && result.op.loc_reg == LOC_RING_PRODUCER && !result.op.extra &&
          vif.rresp == RSP_OKAY && !cfg.ring_producer_seen.exists(result.op.index))
        cfg.ring_producer_seen[result.op.index] = vif.rdata[15:0];
      void'(r_wait.pop_front());
      result.rsp_cycle = cycle;
      result.done = 1;
      reads_out--;
    end
  endfunction
endclass
