// Slice port testbench

module tb_qtm_slice_port;
  import qtm_pkg::*;

  localparam int unsigned Slice = 1;
  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic halt = 1'b0;
  logic force_clear = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = !clk;

  // PIO side
  logic pio_awvalid = 1'b0;
  logic pio_awready;
  logic [PioIdWidth-1:0] pio_awid = '0;
  logic [PioAddrWidth-1:0] pio_awaddr = '0;
  logic [7:0] pio_awlen = '0;
  logic [2:0] pio_awsize = '0;
  logic [1:0] pio_awburst = '0;
  logic pio_wvalid = 1'b0;
  logic pio_wready;
  logic [PioDataWidth-1:0] pio_wdata = '0;
  logic [PioStrbWidth-1:0] pio_wstrb = '0;
  logic pio_wlast = 1'b0;
  logic pio_bvalid;
  logic pio_bready = 1'b0;
  logic [PioIdWidth-1:0] pio_bid;
  logic [1:0] pio_bresp;
  logic pio_arvalid = 1'b0;
  logic pio_arready;
  logic [PioIdWidth-1:0] pio_arid = '0;
  logic [PioAddrWidth-1:0] pio_araddr = '0;
  logic [7:0] pio_arlen = '0;
  logic [2:0] pio_arsize = '0;
  logic [1:0] pio_arburst = '0;
  logic pio_rvalid;
  logic pio_rready = 1'b0;
  logic [PioIdWidth-1:0] pio_rid;
  logic [PioDataWidth-1:0] pio_rdata;
  logic [1:0] pio_rresp;
  logic pio_rlast;

  // Memory side
  logic mem_awvalid;
  logic mem_awready = 1'b0;
  logic [MemIdWidth-1:0] mem_awid;
  logic [MemAddrWidth-1:0] mem_awaddr;
  logic [7:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic [1:0] mem_awburst;
  logic mem_wvalid;
  logic mem_wready = 1'b0;
  logic [MemDataWidth-1:0] mem_wdata;
  logic [MemStrbWidth-1:0] mem_wstrb;
  logic mem_wlast;
  logic mem_bvalid = 1'b0;
  logic mem_bready;
  logic [MemIdWidth-1:0] mem_bid = '0;
  logic [1:0] mem_bresp = '0;
  logic mem_arvalid;
  logic mem_arready = 1'b0;
  logic [MemIdWidth-1:0] mem_arid;
  logic [MemAddrWidth-1:0] mem_araddr;
  logic [7:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic mem_rvalid = 1'b0;
  logic mem_rready;
  logic [MemIdWidth-1:0] mem_rid = '0;
  logic [MemDataWidth-1:0] mem_rdata = '0;
  logic [1:0] mem_rresp = '0;
  logic mem_rlast = 1'b0;

  qtm_pio_op_if op ();

  // Second copy of the voter's ready, flipped in the fault test
  logic op_ready_b;
  logic ready_flip = 1'b0;
  logic ready_phase;
  logic [1:0] ready_rail;

  assign op_ready_b = op.ready ^ ready_flip;

  always @(posedge clk) begin
    ready_phase <= rst_n ? !ready_phase : 1'b0;
  end
  qtm_rdval_if rdval ();
  qtm_memw_if memw ();
  qtm_memr_if memr ();
  qtm_member_if member ();
  qtm_voteout_if voteout ();
  qtm_slice_ctl_if ctl ();
  qtm_evt_if evt ();
  qtm_check_if check ();

  qtm_slice_port #(
      .SliceIndex(Slice)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .halt_i       (halt),
      .force_clear_i(force_clear),
      .pio_awvalid  (pio_awvalid),
      .pio_awready  (pio_awready),
      .pio_awid     (pio_awid),
      .pio_awaddr   (pio_awaddr),
      .pio_awlen    (pio_awlen),
      .pio_awsize   (pio_awsize),
      .pio_awburst  (pio_awburst),
      .pio_wvalid   (pio_wvalid),
      .pio_wready   (pio_wready),
      .pio_wdata    (pio_wdata),
      .pio_wstrb    (pio_wstrb),
      .pio_wlast    (pio_wlast),
      .pio_bvalid   (pio_bvalid),
      .pio_bready   (pio_bready),
      .pio_bid      (pio_bid),
      .pio_bresp    (pio_bresp),
      .pio_arvalid  (pio_arvalid),
      .pio_arready  (pio_arready),
      .pio_arid     (pio_arid),
      .pio_araddr   (pio_araddr),
      .pio_arlen    (pio_arlen),
      .pio_arsize   (pio_arsize),
      .pio_arburst  (pio_arburst),
      .pio_rvalid   (pio_rvalid),
      .pio_rready   (pio_rready),
      .pio_rid      (pio_rid),
      .pio_rdata    (pio_rdata),
      .pio_rresp    (pio_rresp),
      .pio_rlast    (pio_rlast),
      .mem_awvalid  (mem_awvalid),
      .mem_awready  (mem_awready),
      .mem_awid     (mem_awid),
      .mem_awaddr   (mem_awaddr),
      .mem_awlen    (mem_awlen),
      .mem_awsize   (mem_awsize),
      .mem_awburst  (mem_awburst),
      .mem_wvalid   (mem_wvalid),
      .mem_wready   (mem_wready),
      .mem_wdata    (mem_wdata),
      .mem_wstrb    (mem_wstrb),
      .mem_wlast    (mem_wlast),
      .mem_bvalid   (mem_bvalid),
      .mem_bready   (mem_bready),
      .mem_bid      (mem_bid),
      .mem_bresp    (mem_bresp),
      .mem_arvalid  (mem_arvalid),
      .mem_arready  (mem_arready),
      .mem_arid     (mem_arid),
      .mem_araddr   (mem_araddr),
      .mem_arlen    (mem_arlen),
      .mem_arsize   (mem_arsize),
      .mem_arburst  (mem_arburst),
      .mem_rvalid   (mem_rvalid),
      .mem_rready   (mem_rready),
      .mem_rid      (mem_rid),
      .mem_rdata    (mem_rdata),
      .mem_rresp    (mem_rresp),
      .mem_rlast    (mem_rlast),
      .op           (op),
      .op_ready_b_i (op_ready_b),
      .phase_i      (ready_phase),
      .phase_n_i    (!ready_phase),
      .ready_rail_o (ready_rail),
      .rdval        (rdval),
      .memw         (memw),
      .memr         (memr),
      .member       (member),
      .voteout      (voteout),
      .ctl          (ctl),
      .evt          (evt),
      .check        (check)
  );

  // ---------------------------------------------------------------------------
  // Reference rules for one PIO access
  // ---------------------------------------------------------------------------

  function automatic bit region_ok(bit write, logic [47:0] addr);
    case (addr[47:46])
      2'b00:   return addr[45:12] == 0;
      2'b10:   return addr[45:40] == 0;
      2'b11:   return write && addr[45:40] == 0;
      default: return 0;
    endcase
  endfunction

  function automatic bit run_ok(logic [7:0] strb);
    int first;
    int count;
    first = -1;
    count = 0;
    for (int i = 0; i < 8; i++) begin
      if (strb[i]) begin
        if (first < 0) first = i;
        count++;
      end
    end
    if (!(count == 1 || count == 2 || count == 4 || count == 8)) return 0;
    if (first % count != 0) return 0;
    for (int i = first; i < first + count; i++) if (!strb[i]) return 0;
    return 1;
  endfunction

  function automatic logic [7:0] lanes(logic [2:0] low, logic [2:0] size);
    int bytes;
    int base;
    logic [7:0] mask;
    if (size > 3) return 8'hff;
    bytes = 1 << size;
    base  = (low / bytes) * bytes;
    mask  = '0;
    for (int i = base; i < base + bytes; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  typedef struct {
    bit write;
    logic [3:0] id;
    logic [47:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [63:0] data;
    logic [7:0] strb;
    int beats;
    bit last_ok;
  } access_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
  } bexp_t;

  typedef struct {
    logic [3:0] id;
    logic [7:0] len;
    bit self;
    bit valued;
    logic [63:0] data;
    bit err;
  } rexp_t;

  typedef struct {
    logic [63:0] data;
    bit err;
  } rdval_t;

  access_t aw_pending[$];
  pio_op_t expect_ops[$];
  logic [7:0] expect_len[$];
  bexp_t expect_b[$];
  rexp_t expect_r[$];
  rdval_t rdval_queue[$];

  bit usable_now;
  bit voter_stall = 1'b0;
  bit voter_eager = 1'b0;
  int unsigned aw_cycles[$];
  int unsigned ar_cycles[$];
  int unsigned w_cycles[$];
  bit rdval_stall = 1'b0;
  int unsigned ops_seen = 0;
  int unsigned reads_seen = 0;
  int unsigned drained = 0;
  int unsigned invalid_seen = 0;
  int unsigned last_w_cycle = 0;
  int unsigned latency_max = 0;
  bit latency_probe = 1'b0;
  int unsigned release_cycle = 0;
  int unsigned first_aw_cycle = 0;

  assign usable_now = cfg.enable && member.live[Slice] && !halt;

  function automatic pio_op_t make_op(access_t a);
    pio_op_t result;
    bit valid;
    result = '0;
    result.write = a.write;
    result.id = a.id;
    result.size = a.size;
    result.addr = a.addr;
    valid = (a.len == 0) && (a.size <= 3) && (a.burst != 2'b11) && region_ok(a.write, a.addr);
    if (a.write) begin
      valid = valid && a.last_ok && run_ok(a.strb) && ((a.strb & ~lanes(a.addr[2:0], a.size)) == 0);
      if (valid) begin
        result.strb = a.strb;
        result.data = a.data;
      end
    end else begin
      valid = valid && ((a.addr[2:0] & 3'((1 << a.size[1:0]) - 1)) == 0);
      if (valid) result.strb = lanes(a.addr[2:0], a.size);
    end
    result.err = !valid;
    return result;
  endfunction

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    $display("TEST FAILED tb_qtm_slice_port");
  endtask

  // Check the second valid line that the voter's second core reads
  always @(posedge clk) begin
    if (op.valid_b !== op.valid) begin
      fail("the second op valid differs from the valid");
    end
  end

  // ---------------------------------------------------------------------------
  // PIO monitor
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      rdval.valid <= 1'b0;
    end else begin
      if (pio_awvalid && pio_awready) begin
        access_t a;
        a.write = 1;
        a.id = pio_awid;
        a.addr = pio_awaddr;
        a.len = pio_awlen;
        a.size = pio_awsize;
        a.burst = pio_awburst;
        a.beats = 0;
        a.last_ok = 1;
        aw_pending.push_back(a);
        aw_cycles.push_back(cycle);
        if (first_aw_cycle == 0) first_aw_cycle = cycle;
        if (pio_arvalid && pio_arready) fail("AR and AW taken in one cycle");
      end
      if (pio_wvalid && pio_wready) begin
        w_cycles.push_back(cycle);
        if (aw_pending.size() == 0) fail("W taken with no address");
        else begin
          if (aw_pending[0].beats == 0) begin
            aw_pending[0].data = pio_wdata;
            aw_pending[0].strb = pio_wstrb;
            aw_pending[0].last_ok = pio_wlast;
          end
          aw_pending[0].beats++;
          if (aw_pending[0].beats == int'(aw_pending[0].len) + 1) begin
            access_t a;
            pio_op_t o;
            a = aw_pending.pop_front();
            if (a.len != 0) a.last_ok = 0;
            o = make_op(a);
            expect_ops.push_back(o);
            expect_len.push_back(a.len);
            expect_b.push_back('{a.id, (o.err || !usable_now) ? 2'b10 : 2'b00});
            last_w_cycle = cycle;
          end
        end
      end
      if (pio_arvalid && pio_arready) begin
        access_t a;
        ar_cycles.push_back(cycle);
        a.write = 0;
        a.id = pio_arid;
        a.addr = pio_araddr;
        a.len = pio_arlen;
        a.size = pio_arsize;
        a.burst = pio_arburst;
        a.data = '0;
        a.strb = '0;
        a.beats = 0;
        a.last_ok = 1;
        expect_ops.push_back(make_op(a));
        expect_len.push_back(a.len);
      end

      // Voter model
      if (op.valid && !usable_now) fail("op presented while the slice is not usable");
      if (usable_now && !ready_flip && (dut.u_pio.queue_pop !== (op.valid && op.ready)))
        fail("queue popped without the voter");
      if (rst_n && !ready_flip && (ready_rail == 2'b00 || ready_rail == 2'b11))
        fail("ready check flagged two equal readies");
      if (op.valid && latency_probe) begin
        latency_max   = (cycle - last_w_cycle > latency_max) ? cycle - last_w_cycle : latency_max;
        latency_probe = 0;
      end
      if (op.valid && op.ready && !ready_flip) begin
        if (expect_ops.size() == 0) fail("op with nothing expected");
        else begin
          pio_op_t e;
          logic [7:0] len;
          e   = expect_ops.pop_front();
          len = expect_len.pop_front();
          if (op.op !== e) fail($sformatf("op %p, expected %p", op.op, e));
          if (op.parity !== ^op.op) fail("op parity");
          ops_seen++;
          if (e.err) invalid_seen++;
          if (!e.write) begin
            rdval_t v;
            v.data = {$urandom, $urandom};
            v.err  = e.err || ($urandom_range(0, 15) == 0);
            rdval_queue.push_back(v);
            expect_r.push_back('{e.id, len, 0, 0, v.data, v.err});
            reads_seen++;
          end
        end
      end

      // Ops drained by the port itself
      if (!usable_now && dut.u_pio.queue_pop) begin
        pio_op_t e;
        logic [7:0] len;
        e   = expect_ops.pop_front();
        len = expect_len.pop_front();
        drained++;
        if (!e.write) expect_r.push_back('{e.id, len, 1, 0, 64'd0, 1});
      end

      // Read values taken, or abandoned when the slice stops being usable
      if (rdval.valid && rdval.ready) begin
        int i;
        for (i = 0; i < expect_r.size(); i++) begin
          if (!expect_r[i].self && !expect_r[i].valued) break;
        end
        if (i == expect_r.size()) fail("read value taken with no read waiting");
        else expect_r[i].valued = 1;
        void'(rdval_queue.pop_front());
      end
      if (!usable_now) begin
        foreach (expect_r[i]) begin
          if (!expect_r[i].valued) expect_r[i].self = 1;
        end
        rdval_queue.delete();
      end

      // Present the next read value, holding it until taken
      if (rdval.valid && !rdval.ready && usable_now) begin
        rdval.valid <= 1'b1;
      end else if (usable_now && !rdval_stall && rdval_queue.size() > 0 && $urandom_range(
              0, 2
          ) != 0) begin
        rdval.valid <= 1'b1;
        rdval.data  <= rdval_queue[0].data;
        rdval.err   <= rdval_queue[0].err;
      end else begin
        rdval.valid <= 1'b0;
      end

      // B in order
      if (pio_bvalid && pio_bready) begin
        if (expect_b.size() == 0) fail("unexpected B");
        else begin
          if (pio_bid !== expect_b[0].id || pio_bresp !== expect_b[0].resp)
            fail($sformatf(
                 "B id %0d resp %0d, expected id %0d resp %0d",
                 pio_bid,
                 pio_bresp,
                 expect_b[0].id,
                 expect_b[0].resp
                 ));
          void'(expect_b.pop_front());
        end
      end

      // R in order with the voted value
      if (pio_rvalid && pio_rready) begin
        if (expect_r.size() == 0) fail("unexpected R");
        else begin
          logic [1:0] resp;
          resp = (expect_r[0].self || expect_r[0].err || expect_r[0].len != 0) ? 2'b10 : 2'b00;
          if (pio_rid !== expect_r[0].id || pio_rresp !== resp)
            fail($sformatf(
                 "R id %0d resp %0d, expected id %0d resp %0d",
                 pio_rid,
                 pio_rresp,
                 expect_r[0].id,
                 resp
                 ));
          if (resp == 2'b00 && pio_rdata !== expect_r[0].data)
            fail($sformatf("R data %h, expected %h", pio_rdata, expect_r[0].data));
          if (pio_rlast !== (expect_r[0].len == 0)) fail("R last");
          if (expect_r[0].len == 0) void'(expect_r.pop_front());
          else expect_r[0].len--;
        end
      end
    end
  end

  // Voter readiness
  always @(posedge clk) begin
    op.ready <= !voter_stall && (voter_eager || $urandom_range(0, 3) != 0);
  end

  // ---------------------------------------------------------------------------
  // PIO drivers
  // ---------------------------------------------------------------------------

  bit pio_bp = 1'b1;
  bit pio_hold_b = 1'b0;
  bit pio_hold_r = 1'b0;

  always @(posedge clk) begin
    pio_bready <= !pio_hold_b && (pio_bp ? ($urandom_range(0, 2) != 0) : 1'b1);
    pio_rready <= !pio_hold_r && (pio_bp ? ($urandom_range(0, 2) != 0) : 1'b1);
  end

  function automatic logic [47:0] random_addr(bit valid_only);
    logic [47:0] a;
    int pick;
    pick = (valid_only || $urandom_range(0, 3) != 0) ? $urandom_range(0, 2) : $urandom_range(3, 5);
    a = {$urandom, $urandom};
    case (pick)
      0: a[47:12] = '0;
      1: a[47:40] = 8'b10_000000;
      2: a[47:40] = 8'b11_000000;
      3: a[47:46] = 2'b01;
      default: ;
    endcase
    return a;
  endfunction

  function automatic logic [7:0] random_strb(logic [2:0] size, logic [2:0] low, bit valid_only);
    logic [7:0] run;
    int bytes;
    int base;
    if (!valid_only && $urandom_range(0, 5) == 0) return 8'($urandom);
    bytes = 1 << $urandom_range(0, int'(size));
    base  = (int'(low) / (1 << size)) * (1 << size);
    base  = base + bytes * $urandom_range(0, (1 << size) / bytes - 1);
    run   = '0;
    for (int i = base; i < base + bytes; i++) run[i] = 1'b1;
    return run;
  endfunction

  typedef struct {
    logic [3:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } addr_beat_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0] strb;
    logic last;
  } data_beat_t;

  addr_beat_t aw_queue[$];
  addr_beat_t ar_queue[$];
  data_beat_t w_queue[$];
  bit pio_gaps = 1'b1;

  // One process drives each channel, so valid is never written twice in a cycle
  always @(posedge clk) begin
    if (pio_awvalid && pio_awready) void'(aw_queue.pop_front());
    if (pio_wvalid && pio_wready) void'(w_queue.pop_front());
    if (pio_arvalid && pio_arready) void'(ar_queue.pop_front());
    if (!(pio_awvalid && !pio_awready)) begin
      pio_awvalid <= aw_queue.size() > 0 && (!pio_gaps || $urandom_range(0, 2) == 0);
      if (aw_queue.size() > 0) begin
        pio_awid <= aw_queue[0].id;
        pio_awaddr <= aw_queue[0].addr;
        pio_awlen <= aw_queue[0].len;
        pio_awsize <= aw_queue[0].size;
        pio_awburst <= aw_queue[0].burst;
      end
    end
    if (!(pio_wvalid && !pio_wready)) begin
      pio_wvalid <= w_queue.size() > 0 && (!pio_gaps || $urandom_range(0, 2) == 0);
      if (w_queue.size() > 0) begin
        pio_wdata <= w_queue[0].data;
        pio_wstrb <= w_queue[0].strb;
        pio_wlast <= w_queue[0].last;
      end
    end
    if (!(pio_arvalid && !pio_arready)) begin
      pio_arvalid <= ar_queue.size() > 0 && (!pio_gaps || $urandom_range(0, 2) == 0);
      if (ar_queue.size() > 0) begin
        pio_arid <= ar_queue[0].id;
        pio_araddr <= ar_queue[0].addr;
        pio_arlen <= ar_queue[0].len;
        pio_arsize <= ar_queue[0].size;
        pio_arburst <= ar_queue[0].burst;
      end
    end
  end

  task automatic pio_write(bit valid_only);
    addr_beat_t a;
    a.size = 3'($urandom_range(0, 3));
    if (!valid_only && $urandom_range(0, 9) == 0) a.size = 3'($urandom_range(4, 5));
    a.addr = random_addr(valid_only);
    a.len = (!valid_only && $urandom_range(0, 9) == 0) ? 8'($urandom_range(1, 3)) : 8'd0;
    a.id = 4'($urandom);
    a.burst = (!valid_only && $urandom_range(0, 19) == 0) ? 2'b11 : 2'($urandom_range(0, 2));
    aw_queue.push_back(a);
    for (int beat = 0; beat <= int'(a.len); beat++) begin
      data_beat_t d;
      d.data = {$urandom, $urandom};
      d.strb = random_strb(a.size > 3 ? 3'd3 : a.size, a.addr[2:0], valid_only);
      d.last = (beat == int'(a.len)) ^ (!valid_only && $urandom_range(0, 29) == 0);
      w_queue.push_back(d);
    end
  endtask

  task automatic pio_read(bit valid_only);
    addr_beat_t a;
    a.size = 3'($urandom_range(0, 3));
    if (!valid_only && $urandom_range(0, 9) == 0) a.size = 3'($urandom_range(4, 5));
    a.addr = random_addr(valid_only);
    if (valid_only || $urandom_range(0, 3) != 0)
      a.addr[2:0] = a.addr[2:0] & ~3'((1 << a.size[1:0]) - 1);
    if (valid_only && a.addr[47:46] == 2'b11) a.addr[47:46] = 2'b10;
    a.id = 4'($urandom);
    a.len = (!valid_only && $urandom_range(0, 9) == 0) ? 8'($urandom_range(1, 3)) : 8'd0;
    a.burst = 2'b01;
    ar_queue.push_back(a);
  endtask

  task automatic wait_queues();
    while (aw_queue.size() != 0 || w_queue.size() != 0 || ar_queue.size() != 0) @(posedge clk);
  endtask

  // Both kinds in flight, so address handshakes of both kinds meet
  task automatic pio_traffic(int count, bit valid_only);
    for (int i = 0; i < count; i++) begin
      pio_write(valid_only);
      pio_read(valid_only);
      while (aw_queue.size() > 4 || ar_queue.size() > 4) @(posedge clk);
    end
    wait_queues();
  endtask

  function automatic void clear_handshakes();
    aw_cycles.delete();
    ar_cycles.delete();
    w_cycles.delete();
  endfunction

  // Addresses of one kind back to back, every one taken in its own cycle
  task automatic address_rate(bit writes, int count);
    wait_pio_idle();
    pio_gaps = 0;
    pio_bp = 0;
    voter_eager = 1;
    clear_handshakes();
    for (int i = 0; i < count; i++) begin
      if (writes) pio_write(1);
      else pio_read(1);
    end
    wait_pio_idle();
    if (writes) begin
      if (aw_cycles.size() != count || w_cycles.size() != count)
        fail($sformatf("%0d AW and %0d W taken of %0d", aw_cycles.size(), w_cycles.size(), count));
      else if (aw_cycles[count-1] - aw_cycles[0] != count - 1)
        fail($sformatf("%0d AW took %0d cycles", count, aw_cycles[count-1] - aw_cycles[0] + 1));
      else if (w_cycles[count-1] - w_cycles[0] != count - 1)
        fail($sformatf("%0d W took %0d cycles", count, w_cycles[count-1] - w_cycles[0] + 1));
    end else begin
      if (ar_cycles.size() != count)
        fail($sformatf("%0d AR taken of %0d", ar_cycles.size(), count));
      else if (ar_cycles[count-1] - ar_cycles[0] != count - 1)
        fail($sformatf("%0d AR took %0d cycles", count, ar_cycles[count-1] - ar_cycles[0] + 1));
    end
    $display(
        "tb_qtm_slice_port: %0d %s addresses in %0d cycles", count, writes ? "write" : "read",
        writes ? aw_cycles[aw_cycles.size()-1] - aw_cycles[0] + 1 : ar_cycles[ar_cycles.size()-1] - ar_cycles[0] + 1);
    voter_eager = 0;
    pio_bp = 1;
    pio_gaps = 1;
  endtask

  // With the voter stalled, 16 ops fill the queue, the capture register takes
  // one more address, and then AW, AR and W all stay refused
  task automatic full_queue(bit writes);
    int unsigned refused;
    wait_pio_idle();
    pio_gaps = 0;
    pio_bp = 0;
    voter_stall = 1;
    clear_handshakes();
    for (int i = 0; i < 18; i++) begin
      if (writes) pio_write(1);
      else pio_read(1);
    end
    wait_cycles(60);
    // One access of the other kind waits beside them
    if (writes) pio_read(1);
    else pio_write(1);
    wait_cycles(5);
    refused = 0;
    repeat (100) begin
      @(posedge clk);
      #1;
      if (pio_awready || pio_arready || pio_wready)
        fail($sformatf(
             "ready with a full queue: aw %b ar %b w %b", pio_awready, pio_arready, pio_wready));
      else refused++;
    end
    if (writes && (aw_cycles.size() != 17 || w_cycles.size() != 16 || ar_cycles.size() != 0))
      fail($sformatf(
           "full queue took %0d AW, %0d W, %0d AR, expected 17, 16, 0",
           aw_cycles.size(),
           w_cycles.size(),
           ar_cycles.size()
           ));
    if (!writes && (ar_cycles.size() != 17 || aw_cycles.size() != 0 || w_cycles.size() != 0))
      fail($sformatf(
           "full queue took %0d AR, %0d AW, %0d W, expected 17, 0, 0",
           ar_cycles.size(),
           aw_cycles.size(),
           w_cycles.size()
           ));
    $display(
        "tb_qtm_slice_port: full queue with %s: %0d AW, %0d W, %0d AR, refused for %0d cycles",
        writes ? "writes" : "reads", aw_cycles.size(), w_cycles.size(), ar_cycles.size(), refused);
    voter_stall = 0;
    wait_pio_idle();
    pio_bp   = 1;
    pio_gaps = 1;
  endtask

  task automatic wait_pio_idle();
    int guard;
    guard = 0;
    while ((expect_ops.size() != 0 || expect_b.size() != 0 || expect_r.size() != 0 ||
            aw_pending.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0 ||
            ar_queue.size() != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000)
      fail($sformatf(
           "PIO did not drain: %0d ops, %0d B, %0d R left",
           expect_ops.size(),
           expect_b.size(),
           expect_r.size()
           ));
  endtask

  // ---------------------------------------------------------------------------
  // Slice memory model
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [39:0] addr;
    logic [7:0]  len;
    int unsigned due;
  } burst_t;

  burst_t slave_aw[$];
  burst_t slave_ar[$];
  int unsigned slave_wbeats = 0;
  int unsigned slave_wburst[$];
  int unsigned b_due[$];
  int unsigned slave_rbeat = 0;
  int unsigned ar_taken = 0;
  int unsigned aw_taken = 0;
  int unsigned zero_beats = 0;
  int unsigned data_beats = 0;
  bit slave_stall_r = 1'b0;
  bit slave_stall_b = 1'b0;
  bit slave_hold_aw = 1'b0;
  bit slave_hold_w = 1'b0;
  bit slave_hold_ar = 1'b0;
  int unsigned slave_ready_every = 0;
  bit slave_err_b = 1'b0;
  bit slave_err_r = 1'b0;
  int unsigned slave_latency = 20;

  function automatic logic [255:0] mem_word(logic [39:0] addr, int beat);
    return {8{addr[31:0] ^ 32'(beat * 32'h9e3779b9)}};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_awready <= 0;
      mem_wready  <= 0;
      mem_arready <= 0;
      mem_bvalid  <= 0;
      mem_rvalid  <= 0;
    end else begin
      mem_awready <= ($urandom_range(0, 3) != 0) && !slave_hold_aw;
      mem_wready  <= ($urandom_range(0, 3) != 0) && !slave_hold_w;

      // Take AW and W once every few cycles on a slow slice
      if (slave_ready_every != 0) begin
        mem_awready <= (cycle % slave_ready_every == 0) && !slave_hold_aw;
        mem_wready  <= (cycle % slave_ready_every == 0) && !slave_hold_w;
      end
      mem_arready <= ($urandom_range(0, 3) != 0) && !slave_hold_ar;

      if (mem_awvalid && mem_awready) begin
        if (mem_awid !== 0 || mem_awsize !== 3'd5 || mem_awburst !== 2'b01) fail("AW attributes");
        slave_aw.push_back('{mem_awaddr, mem_awlen, 0});
        aw_taken++;
      end
      if (mem_wvalid && mem_wready) begin
        if (mem_wstrb == 0) zero_beats++;
        else data_beats++;
        slave_wbeats++;
        if (mem_wlast) begin
          slave_wburst.push_back(slave_wbeats);
          slave_wbeats = 0;
        end
      end

      // Pair data bursts with addresses; data may lead its address
      if (slave_aw.size() > 0 && slave_wburst.size() > 0) begin
        burst_t head;
        int unsigned beats;
        head  = slave_aw.pop_front();
        beats = slave_wburst.pop_front();
        if (beats != int'(head.len) + 1)
          fail($sformatf("W burst of %0d beats, length field %0d", beats, head.len));
        b_due.push_back(cycle + slave_latency);
      end

      if (mem_bvalid && mem_bready) begin
        mem_bvalid <= 1'b0;
      end else if (!mem_bvalid && b_due.size() > 0 && b_due[0] <= cycle && !slave_stall_b) begin
        void'(b_due.pop_front());
        mem_bvalid <= 1'b1;
        mem_bid <= 4'd0;
        mem_bresp <= slave_err_b ? 2'b10 : 2'b00;
      end

      if (mem_arvalid && mem_arready) begin
        if (mem_arid !== 1 || mem_arsize !== 3'd5 || mem_arburst !== 2'b01) fail("AR attributes");
        slave_ar.push_back('{mem_araddr, mem_arlen, cycle + slave_latency});
        ar_taken++;
      end
      if (mem_rvalid && mem_rready) begin
        if (mem_rlast) begin
          void'(slave_ar.pop_front());
          slave_rbeat = 0;
        end else begin
          slave_rbeat++;
        end
      end
      if (!(mem_rvalid && !mem_rready)) begin
        int unsigned beat;
        bit more;
        beat = slave_rbeat;
        more = slave_ar.size() > 0;
        if (more && !slave_stall_r && $urandom_range(0, 3) != 0) begin
          burst_t head;
          head = slave_ar[0];
          if (head.due <= cycle) begin
            mem_rvalid <= 1'b1;
            mem_rid <= 4'd1;
            mem_rdata <= mem_word(head.addr, beat);
            mem_rresp <= slave_err_r ? 2'b10 : 2'b00;
            mem_rlast <= (beat == int'(head.len));
          end else begin
            mem_rvalid <= 1'b0;
          end
        end else begin
          mem_rvalid <= 1'b0;
        end
      end
    end
  end

  task automatic slave_reset();
    slave_aw.delete();
    slave_ar.delete();
    b_due.delete();
    slave_wbeats = 0;
    slave_wburst.delete();
    slave_rbeat = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Hub-side memory clients
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [39:0] addr;
    logic [7:0]  len;
  } rd_t;

  rd_t reads_sent[$];
  int unsigned read_beat = 0;
  int unsigned reads_done = 0;
  int unsigned writes_b = 0;
  int unsigned writes_b_err = 0;
  bit hub_hold_r = 1'b0;
  int unsigned up_r_seen = 0;
  int unsigned up_b_seen = 0;

  always @(posedge clk) begin
    memr.r_ready <= !hub_hold_r && ($urandom_range(0, 3) != 0);
    memw.b_ready <= ($urandom_range(0, 3) != 0);
    if (rst_n && memr.r_valid && memr.r_ready) begin
      up_r_seen++;
      if (reads_sent.size() == 0) fail("read data with no read");
      else begin
        if (memr.r_data !== mem_word(reads_sent[0].addr, read_beat))
          fail($sformatf("read data beat %0d", read_beat));
        if (memr.r_last !== (read_beat == int'(reads_sent[0].len))) fail("read last");
        if (memr.r_last) begin
          void'(reads_sent.pop_front());
          read_beat = 0;
          reads_done++;
        end else begin
          read_beat++;
        end
      end
    end
    if (rst_n && memw.b_valid && memw.b_ready) begin
      up_b_seen++;
      writes_b++;
      if (memw.b_err) writes_b_err++;
    end
  end

  typedef struct {
    logic [39:0] addr;
    logic [7:0]  len;
  } mreq_t;

  typedef struct {
    logic [255:0] data;
    logic last;
  } mbeat_t;

  mreq_t  mar_queue[$];
  mreq_t  maw_queue[$];
  mbeat_t mw_queue [$];

  always @(posedge clk) begin
    if (memr.ar_valid && memr.ar_ready) begin
      if ((member.live[Slice] || member.joining[Slice]) && !halt)
        reads_sent.push_back('{mar_queue[0].addr, mar_queue[0].len});
      void'(mar_queue.pop_front());
    end
    if (memw.aw_valid && memw.aw_ready) void'(maw_queue.pop_front());
    if (memw.w_valid && memw.w_ready) void'(mw_queue.pop_front());
    if (!(memr.ar_valid && !memr.ar_ready)) begin
      memr.ar_valid <= mar_queue.size() > 0 && $urandom_range(0, 1) == 0;
      if (mar_queue.size() > 0) begin
        memr.ar_addr <= mar_queue[0].addr;
        memr.ar_len  <= mar_queue[0].len;
      end
    end
    if (!(memw.aw_valid && !memw.aw_ready)) begin
      memw.aw_valid <= maw_queue.size() > 0 && $urandom_range(0, 1) == 0;
      if (maw_queue.size() > 0) begin
        memw.aw_addr <= maw_queue[0].addr;
        memw.aw_len  <= maw_queue[0].len;
      end
    end
    if (!(memw.w_valid && !memw.w_ready)) begin
      memw.w_valid <= mw_queue.size() > 0 && $urandom_range(0, 2) != 0;
      if (mw_queue.size() > 0) begin
        memw.w_data <= mw_queue[0].data;
        memw.w_strb <= 32'hffff_ffff;
        memw.w_last <= mw_queue[0].last;
      end
    end
  end

  task automatic mem_read(logic [39:0] addr, logic [7:0] len);
    mar_queue.push_back('{addr, len});
  endtask

  // Queue a write burst; a burst cut short sends only its first beats
  task automatic mem_write(logic [39:0] addr, logic [7:0] len, int stop_after);
    maw_queue.push_back('{addr, len});
    for (int beat = 0; beat <= int'(len) && beat != stop_after; beat++) begin
      mw_queue.push_back('{{8{$urandom}}, beat == int'(len)});
    end
  endtask

  task automatic wait_mem_queues();
    while (mar_queue.size() != 0 || maw_queue.size() != 0 || mw_queue.size() != 0) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Membership model and event log
  // ---------------------------------------------------------------------------

  int unsigned voteouts = 0;
  vo_reason_e last_reason;
  evt_code_e last_event;
  int unsigned events = 0;
  int unsigned voteout_cycle = 0;
  int unsigned stall_cycle = 0;
  bit apply_voteout = 1'b1;
  bit voted_out = 1'b0;
  bit live_cmd = 1'b1;
  bit joining_cmd = 1'b0;
  int unsigned revive = 0;
  int unsigned revive_seen = 0;

  // The testbench sets the wish, a vote-out overrides it until revived
  assign member.live = {1'b1, live_cmd && !voted_out, 1'b1};
  assign member.joining = {1'b0, joining_cmd, 1'b0};
  assign member.probation = 3'b000;

  always @(posedge clk) begin
    if (revive != revive_seen) begin
      revive_seen <= revive;
      voted_out   <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && voteout.req != 0) begin
      if (voteout.req != 3'(1 << Slice)) fail("vote-out names another slice");
      voteouts++;
      last_reason   = voteout.reason[Slice];
      voteout_cycle = cycle;
      if (apply_voteout) voted_out <= 1'b1;
    end
    if (rst_n && evt.evt.valid) begin
      events++;
      last_event = evt.evt.code;
    end
    if (rst_n && check.fatal) fail("fatal check raised");
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic set_live(bit value);
    live_cmd <= value;
    if (value) revive++;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_mem_idle();
    int guard;
    guard = 0;
    while ((ctl.busy || reads_sent.size() != 0 || mar_queue.size() != 0 || maw_queue.size() != 0 ||
            mw_queue.size() != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail("memory side did not drain");
  endtask

  task automatic soft_reset(bit force_it);
    int guard;
    ctl.soft_reset_req <= 1'b1;
    guard = 0;
    if (force_it) begin
      wait_cycles(100);
      if (ctl.soft_reset_done) fail("soft reset completed with responses outstanding");
      if (!ctl.in_reset || !ctl.busy) fail("soft reset not pending while busy");
      if (pio_awready || pio_arready) fail("PIO accepts while in reset");
      force_clear <= 1'b1;
    end
    do begin
      @(negedge clk);
      guard++;
    end while (!ctl.soft_reset_done && guard < 5000);
    @(posedge clk);
    if (guard >= 5000) fail("soft reset never completed");
    if (force_it && guard > 103) fail($sformatf("force-clear took %0d cycles", guard - 100));
    force_clear <= 1'b0;
    ctl.soft_reset_req <= 1'b0;
  endtask

  // Accept while blocked
  task automatic inject_blocked(string side);
    $display("tb_qtm_slice_port: fault injection, %s side accepts while blocked", side);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(20);
    @(negedge clk);
    if (side == "pio") begin
      force dut.pio_block = 1'b1;
      force dut.u_pio.pio_arready = 1'b1;
    end else if (side == "mem") begin
      force dut.mem_block = 1'b1;
      force dut.u_mem.memw_aw_ready_o = 1'b1;
    end else begin
      fail($sformatf("unknown fault %s", side));
    end
    wait_cycles(4);

    // Check that the fault is in place and the rest of the port is quiet
    if (side == "pio" && (pio_awready || !pio_arready || !dut.u_pio.block_i))
      fail("PIO fault not in place");
    if (side == "mem" && (mem_awvalid || mem_wvalid || mem_arvalid || mem_bready || mem_rready ||
                          !dut.u_mem.memw_aw_ready_o || !dut.u_mem.block_i))
      fail("memory fault not in place");
    release dut.pio_block;
    release dut.u_pio.pio_arready;
    release dut.mem_block;
    release dut.u_mem.memw_aw_ready_o;
    wait_cycles(4);
    if (errors == 0) $display("TEST PASSED tb_qtm_slice_port");
    else $display("TEST FAILED tb_qtm_slice_port: %0d errors", errors);
  endtask

  // Offer the voter's ready on one line only, both ways round, while an op
  // waits, and check that the op stays queued with a non-code word on the
  // check's pair in every cycle, and leaves once the readies agree
  task automatic inject_ready_copy();
    int taken;
    $display("tb_qtm_slice_port: fault injection, the two voter readies differ");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    voter_stall = 1;
    wait_cycles(20);
    pio_write(1);
    while (!op.valid) @(posedge clk);
    taken = ops_seen;
    for (int kind = 0; kind < 2; kind++) begin
      @(negedge clk);
      voter_stall = (kind == 1);
      ready_flip  = 1'b1;
      repeat (8) begin
        @(negedge clk);
        if (dut.u_pio.queue_pop) fail($sformatf("op popped on differing readies, case %0d", kind));
        if (ready_rail != 2'b00 && ready_rail != 2'b11) begin
          fail($sformatf("differing readies not flagged on the check's pair, case %0d", kind));
        end
      end
    end

    // Mend the ready and check that the op leaves
    ready_flip  = 1'b0;
    voter_stall = 0;
    wait_pio_idle();
    if (ops_seen != taken + 1) fail($sformatf("%0d ops taken after the readies agreed", ops_seen - taken));
    wait_cycles(4);
    if (errors == 0) $display("TEST PASSED tb_qtm_slice_port");
    else $display("TEST FAILED tb_qtm_slice_port: %0d errors", errors);
  endtask

  // Global reset with every response and request valid held high by its ready. The consumer
  // samples the port at the first edge with rst_n low, where the registers behind the valids
  // still hold their beats.
  task automatic reset_with_valids();
    int guard;
    logic [4:0] held;
    $display("tb_qtm_slice_port: global reset while PIO B, R and memory AW, W, AR are valid");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(20);

    // Stall every channel and put a beat on each
    pio_hold_b = 1;
    pio_hold_r = 1;
    slave_hold_aw = 1;
    slave_hold_w = 1;
    slave_hold_ar = 1;
    pio_gaps = 0;
    pio_write(1);
    pio_read(1);
    mem_write(40'h100, 8'd3, -1);
    mem_read(40'h200, 8'd1);
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!(pio_bvalid && pio_rvalid && mem_awvalid && mem_wvalid && mem_arvalid) &&
               guard < 200);
    if (guard >= 200) begin
      fail($sformatf("valids never all high: pio b %b r %b, mem aw %b w %b ar %b", pio_bvalid,
                     pio_rvalid, mem_awvalid, mem_wvalid, mem_arvalid));
      return;
    end
    $display("tb_qtm_slice_port: every valid high after %0d cycles, reset goes low", guard);

    // Drop the reset just after the edge, as a synchronous reset does
    rst_n <= 1'b0;
    @(posedge clk);
    held = {dut.u_pio.b_out_valid, dut.u_pio.r_out_valid, dut.u_mem.aw_skid_out_valid,
            dut.u_mem.wout_valid_q, dut.u_mem.ar_skid_out_valid};
    if (held != '1) fail($sformatf("a register behind the valids did not hold its beat: %b", held));
    if (pio_bvalid || pio_rvalid || mem_awvalid || mem_wvalid || mem_arvalid)
      fail($sformatf("valid high in the first reset cycle: pio b %b r %b, mem aw %b w %b ar %b",
                     pio_bvalid, pio_rvalid, mem_awvalid, mem_wvalid, mem_arvalid));
    else $display("tb_qtm_slice_port: every valid low in the first reset cycle");
    wait_cycles(3);
    if (errors == 0) $display("TEST PASSED tb_qtm_slice_port");
    else $display("TEST FAILED tb_qtm_slice_port: %0d errors", errors);
  endtask

  initial begin
    string fault;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.mem_read_timeout = 20'd200;
    cfg.mem_write_timeout = 20'd200;
    ctl.soft_reset_req = 1'b0;
    rdval.data = '0;
    rdval.err = 1'b0;
    // Start the upstream memory requests idle, where a two-state start would be random
    memw.aw_valid = 1'b0;
    memw.w_valid = 1'b0;
    memr.ar_valid = 1'b0;

    // Fault injection and the reset test run alone
    if ($value$plusargs("fault=%s", fault)) begin
      if (fault == "ready_copy") inject_ready_copy();
      else inject_blocked(fault);
      $finish;
    end
    if ($test$plusargs("reset_valids")) begin
      reset_with_valids();
      $finish;
    end

    // Access in the first cycle after reset
    $display("tb_qtm_slice_port: reset, then a write in the first cycle after it");
    repeat (5) @(posedge clk);
    if (pio_awready || pio_arready || pio_wready) fail("PIO ready during reset");
    pio_bp = 0;
    pio_gaps = 0;
    voter_stall = 0;
    latency_probe = 1;
    aw_queue.push_back('{4'd5, {2'b10, 6'd0, 8'd7, 32'h0000_1000}, 8'd0, 3'd3, 2'b01});
    w_queue.push_back('{64'h0123_4567_89ab_cdef, 8'hff, 1'b1});
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    wait_queues();
    if (first_aw_cycle != release_cycle + 1)
      fail($sformatf("first AW taken %0d cycles after reset", first_aw_cycle - release_cycle));
    pio_gaps = 1;
    wait_pio_idle();
    $display("tb_qtm_slice_port: W handshake to op valid took %0d cycles", latency_max);
    if (latency_max > 2) fail("op later than 2 cycles after the W handshake");

    // Random traffic, valid and invalid, with backpressure
    $display("tb_qtm_slice_port: random PIO traffic on a live slice");
    pio_bp = 1;
    pio_traffic(300, 0);
    wait_pio_idle();
    $display("tb_qtm_slice_port: %0d ops voted, %0d invalid, %0d reads", ops_seen, invalid_seen,
             reads_seen);
    if (invalid_seen < 20 || reads_seen < 100) fail("too little coverage of op kinds");

    // Slow voter fills the queue
    $display("tb_qtm_slice_port: voter stalled, queue fills");
    voter_stall = 1;
    fork
      pio_traffic(40, 1);
      begin
        wait_cycles(400);
        voter_stall = 0;
      end
    join
    wait_pio_idle();

    // One address per cycle while the queue drains
    $display("tb_qtm_slice_port: back-to-back writes, then back-to-back reads");
    address_rate(1, 40);
    address_rate(0, 40);

    // Full queue, one more address, then nothing
    $display("tb_qtm_slice_port: full queue with writes, then with reads");
    full_queue(1);
    full_queue(0);

    // Not live: SLVERR from the port itself
    $display("tb_qtm_slice_port: slice not live, port answers SLVERR");
    set_live(0);
    @(posedge clk);
    pio_traffic(60, 0);
    wait_pio_idle();
    if (drained < 100) fail("too few drained ops");

    // Hub halted and hub disabled behave the same
    $display("tb_qtm_slice_port: halted, then disabled");
    set_live(1);
    halt <= 1'b1;
    @(posedge clk);
    pio_traffic(20, 1);
    wait_pio_idle();
    halt <= 1'b0;
    cfg.enable <= 1'b0;
    @(posedge clk);
    pio_traffic(20, 1);
    wait_pio_idle();
    cfg.enable <= 1'b1;
    @(posedge clk);

    // Live drops while a read waits for its value
    $display("tb_qtm_slice_port: live drops while a read waits for its value");
    rdval_stall = 1;
    pio_read(1);
    wait_cycles(30);
    if (expect_r.size() != 1) fail("read not voted");
    set_live(0);
    wait_cycles(2);
    set_live(1);
    rdval_stall = 0;
    wait_pio_idle();

    // Memory traffic
    $display("tb_qtm_slice_port: memory reads and writes");
    fork
      for (int i = 0; i < 200; i++) begin
        mem_read(40'($urandom) & ~40'h1f, 8'($urandom_range(0, 15)));
        repeat ($urandom_range(0, 2)) @(posedge clk);
      end
      for (int i = 0; i < 100; i++) begin
        mem_write(40'($urandom) & ~40'h1f, 8'($urandom_range(0, 15)), -1);
      end
    join
    wait_mem_idle();
    if (reads_done != 200 || writes_b != 100 || writes_b_err != 0)
      fail($sformatf("%0d reads and %0d writes completed", reads_done, writes_b));

    // 32 reads outstanding
    $display("tb_qtm_slice_port: 32 reads outstanding");
    slave_stall_r = 1;
    ar_taken = 0;
    fork
      for (int i = 0; i < 40; i++) mem_read(40'(i * 64), 8'd0);
      begin
        wait_cycles(150);
        $display("tb_qtm_slice_port: %0d reads issued with the slice stalled", ar_taken);
        if (ar_taken != 32) fail("not exactly 32 reads outstanding");
        slave_stall_r = 0;
      end
    join
    wait_mem_idle();
    if (voteouts != 0) fail("vote-out while the stall stayed below the timeout");

    // The hub holding R low never times out the slice
    $display("tb_qtm_slice_port: hub holds R low past the timeout");
    hub_hold_r = 1;
    for (int i = 0; i < 8; i++) mem_read(40'(i * 32), 8'd3);
    wait_cycles(800);
    if (voteouts != 0) fail("read timer ran while the hub held R low");
    hub_hold_r = 0;
    wait_mem_idle();

    // Read timeout
    $display("tb_qtm_slice_port: read timeout");
    slave_stall_r = 1;
    mem_read(40'h100, 8'd1);
    wait_cycles(260);
    if (voteouts != 1 || last_reason != VO_MEM_TIMEOUT || last_event != EVT_MEM_TIMEOUT)
      fail("no vote-out for a read timeout");
    if (voteout_cycle < 200) fail("read timeout too early");

    // Voted out: new requests are sunk, old responses drained and dropped
    up_r_seen = 0;
    ar_taken  = 0;
    mem_read(40'h200, 8'd0);
    mem_write(40'h400, 8'd2, -1);
    wait_cycles(20);
    slave_stall_r = 0;
    wait_cycles(200);
    if (ar_taken != 0) fail("read issued after vote-out");
    if (up_r_seen != 0) fail("read data forwarded after vote-out");
    reads_sent.delete();
    if (ctl.busy) fail("still busy after the drain");

    // Soft reset with responses outstanding
    $display("tb_qtm_slice_port: soft reset waits for outstanding reads");
    set_live(1);
    slave_latency = 300;
    ar_taken = 0;
    mem_read(40'h800, 8'd7);
    mem_read(40'h900, 8'd0);
    // Both reads must reach the slice before it leaves, however the driver's
    // gaps fall
    for (int i = 0; i < 100 && ar_taken < 2; i++) @(posedge clk);
    if (ar_taken != 2) fail($sformatf("%0d of 2 reads reached the slice", ar_taken));
    wait_cycles(5);
    set_live(0);
    apply_voteout = 0;
    fork
      soft_reset(0);
      begin
        wait_cycles(100);
        if (!ctl.in_reset || !ctl.busy) fail("soft reset did not wait");
        if (pio_awready || pio_arready) fail("PIO accepts while in reset");
        pio_gaps = 0;
        pio_read(1);
      end
    join
    @(negedge clk);
    if (!pio_arvalid || !pio_arready)
      fail("read not taken in the first cycle after the soft reset");
    pio_gaps = 1;
    reads_sent.delete();
    slave_latency = 20;

    // Access in the first cycle after the soft reset
    $display("tb_qtm_slice_port: access in the first cycle after the soft reset");
    set_live(1);
    apply_voteout = 1;
    pio_read(1);
    wait_pio_idle();
    mem_read(40'h40, 8'd0);
    wait_mem_idle();

    // A joining slice takes memory traffic while its PIO is answered SLVERR
    $display("tb_qtm_slice_port: joining slice");
    set_live(0);
    joining_cmd <= 1'b1;
    @(posedge clk);
    begin
      int unsigned drained_before;
      int unsigned reads_before;
      drained_before = drained;
      reads_before   = reads_done;
      fork
        pio_traffic(20, 1);
        for (int i = 0; i < 20; i++) mem_read(40'(i * 64), 8'd1);
        for (int i = 0; i < 10; i++) mem_write(40'(i * 64), 8'd1, -1);
      join
      wait_pio_idle();
      wait_mem_queues();
      wait_mem_idle();
      if (drained - drained_before != 40)
        fail($sformatf("%0d joining slice ops drained", drained - drained_before));
      if (reads_done - reads_before != 20)
        fail($sformatf("%0d joining slice reads served", reads_done - reads_before));
    end
    joining_cmd <= 1'b0;
    set_live(1);
    @(posedge clk);

    // Write vote-out in mid-burst: the port completes it with empty beats
    $display("tb_qtm_slice_port: vote-out in mid-burst");
    zero_beats = 0;
    fork
      mem_write(40'h1000, 8'd7, 3);
      begin
        wait_cycles(40);
        set_live(0);
      end
    join
    wait_cycles(200);
    if (zero_beats != 5) fail($sformatf("%0d empty beats completed the burst", zero_beats));
    if (ctl.busy) fail("busy after the burst was completed");
    soft_reset(0);

    // Write error response
    $display("tb_qtm_slice_port: write error response");
    set_live(1);
    slave_err_b = 1;
    up_b_seen   = 0;
    mem_write(40'h2000, 8'd0, -1);
    wait_cycles(80);
    if (voteouts != 2 || last_reason != VO_MEM_ERROR || last_event != EVT_MEM_ERROR)
      fail("no vote-out for an error response");
    slave_err_b = 0;
    soft_reset(0);

    // Write timeout
    $display("tb_qtm_slice_port: write timeout");
    set_live(1);
    slave_stall_b = 1;
    mem_write(40'h3000, 8'd1, -1);
    wait_cycles(300);
    if (voteouts != 3 || last_reason != VO_MEM_TIMEOUT) fail("no vote-out for a write timeout");
    slave_stall_b = 0;
    wait_cycles(100);
    soft_reset(0);

    // A slow slice that takes a beat now and then is never timed out
    $display("tb_qtm_slice_port: slow slice takes AW and W every 150 cycles");
    set_live(1);
    slave_ready_every = 150;
    aw_taken = 0;
    data_beats = 0;
    mem_write(40'h3400, 8'd7, -1);
    mem_write(40'h3800, 8'd3, -1);
    wait_mem_queues();
    wait_mem_idle();
    slave_ready_every = 0;
    $display("tb_qtm_slice_port: slow writes done, %0d addresses and %0d beats taken", aw_taken,
             data_beats);
    if (aw_taken != 2 || data_beats != 12) fail("slow writes not completed");
    if (voteouts != 3) fail("vote-out of a slow slice that kept taking beats");

    // A slice that never takes the address times out
    $display("tb_qtm_slice_port: slice holds AW and W low");
    slave_hold_aw = 1;
    slave_hold_w  = 1;
    mem_write(40'h3c00, 8'd1, -1);
    while (!mem_awvalid) @(posedge clk);
    stall_cycle = cycle;
    wait_cycles(300);
    if (voteouts != 4 || last_reason != VO_MEM_TIMEOUT || last_event != EVT_MEM_TIMEOUT)
      fail("no vote-out for a slice that holds AW low");
    else if (voteout_cycle - stall_cycle < 200) fail("write timeout too early with AW held");
    else $display("tb_qtm_slice_port: voted out %0d cycles after AW", voteout_cycle - stall_cycle);
    slave_hold_aw = 0;
    slave_hold_w  = 0;
    wait_cycles(100);
    soft_reset(0);

    // A slice that takes the address but never the data times out
    $display("tb_qtm_slice_port: slice takes AW and holds W low");
    set_live(1);
    slave_hold_w = 1;
    aw_taken = 0;
    mem_write(40'h4000, 8'd1, -1);
    while (aw_taken == 0) @(posedge clk);
    stall_cycle = cycle;
    wait_cycles(300);
    if (voteouts != 5 || last_reason != VO_MEM_TIMEOUT || last_event != EVT_MEM_TIMEOUT)
      fail("no vote-out for a slice that holds W low");
    else if (voteout_cycle - stall_cycle < 200) fail("write timeout too early with W held");
    else $display("tb_qtm_slice_port: voted out %0d cycles after AW", voteout_cycle - stall_cycle);
    slave_hold_w = 0;
    wait_cycles(100);
    soft_reset(0);

    // Force-clear with a response that never comes
    $display("tb_qtm_slice_port: force-clear");
    set_live(1);
    slave_stall_r = 1;
    mem_read(40'h5000, 8'd2);
    wait_cycles(10);
    set_live(0);
    apply_voteout = 0;
    soft_reset(1);
    @(posedge clk);
    if (ctl.busy || mem_arvalid || mem_awvalid || mem_wvalid) fail("force-clear left state");
    slave_stall_r = 0;
    slave_reset();
    reads_sent.delete();

    // Traffic again after the force-clear
    $display("tb_qtm_slice_port: traffic after the force-clear");
    set_live(1);
    apply_voteout = 1;
    pio_traffic(50, 0);
    wait_pio_idle();
    for (int i = 0; i < 10; i++) mem_read(40'(i * 32), 8'd1);
    wait_mem_idle();

    wait_cycles(20);
    if (errors == 0) begin
      $display("tb_qtm_slice_port: %0d ops, %0d drained, %0d vote-outs, %0d events", ops_seen,
               drained, voteouts, events);
      $display("TEST PASSED tb_qtm_slice_port");
    end else begin
      $display("TEST FAILED tb_qtm_slice_port: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("state: ops %0d b %0d r %0d awp %0d rdq %0d hold %0d opq %0d awv %0d wv %0d arv %0d",
               expect_ops.size(), expect_b.size(), expect_r.size(), aw_pending.size(),
               rdval_queue.size(), dut.u_pio.hold_valid_q, dut.u_pio.op_valid_q, pio_awvalid,
               pio_wvalid, pio_arvalid);
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED tb_qtm_slice_port");
      $finish;
    end
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [37:0] control_bits;

  assign control_bits = {
      op.valid,
      op.ready,
      rdval.valid,
      rdval.ready,
      memw.aw_valid,
      memw.aw_ready,
      memw.w_valid,
      memw.w_ready,
      memw.b_valid,
      memw.b_ready,
      memr.ar_valid,
      memr.ar_ready,
      memr.r_valid,
      memr.r_ready,
      voteout.halt,
      evt.evt.valid,
      check.fatal,
      pio_awvalid,
      pio_awready,
      pio_wvalid,
      pio_wready,
      pio_bvalid,
      pio_bready,
      pio_arvalid,
      pio_arready,
      pio_rvalid,
      pio_rready,
      mem_awvalid,
      mem_awready,
      mem_wvalid,
      mem_wready,
      mem_bvalid,
      mem_bready,
      mem_arvalid,
      mem_arready,
      mem_rvalid,
      mem_rready,
      halt
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end

  // Check that every valid and ready of both AXI ports is low at each edge that samples reset
  always @(posedge clk) begin
    if (!rst_n && (pio_awready || pio_wready || pio_arready || pio_bvalid ||
        pio_rvalid || mem_awvalid || mem_wvalid || mem_arvalid || mem_bready || mem_rready)) begin
      fail("AXI valid or ready high while rst_n is low");
    end
  end
endmodule
