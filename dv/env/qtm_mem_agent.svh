// Slice memory model: 256-bit AXI4 subordinate that logs every write

class qtm_mem_write;
  int order;
  longint cycle;
  longint b_cycle = -1;
  bit [MemIdWidth-1:0] id;
  bit [MemAddrWidth-1:0] awaddr;
  int beats;
  bit [MemAddrWidth-1:0] addr[$];
  byte unsigned data[$];
endclass

// Where a slice's read data differs from its memory
typedef enum int {
  DIVERGE_NONE,
  DIVERGE_WHOLE,
  DIVERGE_FIRST,
  DIVERGE_LAST,
  DIVERGE_MID
} diverge_e;

// One read burst as the memory answered it
class qtm_mem_read;
  int order;
  longint ar_cycle;
  longint first_cycle = -1;
  longint last_cycle = -1;
  bit [MemAddrWidth-1:0] addr;
  int beats;
  int beats_done;
  int writes_before;
  bit error;
  diverge_e diverge = DIVERGE_NONE;
  int diverge_lane;
  byte unsigned data[$];
  byte unsigned clean[$];
endclass

class qtm_mem_burst;
  bit [MemIdWidth-1:0] id;
  bit [MemAddrWidth-1:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  longint ready_cycle;
  qtm_mem_read record;
endclass

class qtm_mem_agent;
  int slice;
  virtual qtm_tb_mem_if vif;
  qtm_env_cfg cfg;
  qtm_coverage cov;

  byte unsigned mem[bit [MemAddrWidth-1:0]];
  qtm_mem_write log[$];
  int order;
  int b_log;
  int errors;

  qtm_mem_burst aw_q[$];
  qtm_mem_burst b_q[$];
  qtm_mem_burst ar_q[$];
  qtm_mem_write current;
  int w_beat;

  // Knobs: a slice whose read data diverges, and a slice that holds its B responses or its AW and W channels
  bit corrupt_reads;
  bit hold_b;
  bit hold_w;
  bit hold_r;
  int error_b;
  int unsigned stall_percent;
  int unsigned latency;

  // Read side: burst log, issue order of W and R bursts, and fault knobs
  qtm_mem_read reads[$];
  string events[$];
  bit check_order = 1;
  int read_latency = -1;
  int unsigned r_gap;
  longint r_gap_until;
  int error_r;
  diverge_e diverge_mode = DIVERGE_NONE;
  bit diverge_any;
  bit [MemAddrWidth-1:0] diverge_addr;
  int diverge_count;
  int diverge_lane;
  bit [MemAddrWidth-1:0] stall_addr;
  int stall_beat = -1;
  longint stalled_cycle = -1;
  longint r_wait;
  longint r_wait_max;

  function new(int slice, virtual qtm_tb_mem_if vif, qtm_env_cfg cfg, qtm_coverage cov);
    this.slice = slice;
    this.vif = vif;
    this.cfg = cfg;
    this.cov = cov;
    latency = cfg.mem_latency;
    stall_percent = cfg.mem_stall_percent;
  endfunction

  function void idle();
    vif.awready <= 0;
    vif.wready <= 0;
    vif.bvalid <= 0;
    vif.bid <= 0;
    vif.bresp <= 0;
    vif.arready <= 0;
    vif.rvalid <= 0;
    vif.rid <= 0;
    vif.rdata <= 0;
    vif.rresp <= 0;
    vif.rlast <= 0;
  endfunction

  function void flush();
    events.delete();
    aw_q.delete();
    b_q.delete();
    ar_q.delete();
    b_log = log.size();
    current = null;
    w_beat = 0;
  endfunction

  // Initial memory content is a function of the address
  function byte unsigned peek(bit [MemAddrWidth-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'(addr[7:0] ^ addr[15:8] ^ 8'h5a);
  endfunction

  function bit stall();
    return $urandom_range(99) < stall_percent;
  endfunction

  function longint due();
    return cycle + latency + (cfg.mem_latency_jitter == 0 ? 0 : $urandom_range(cfg.mem_latency_jitter));
  endfunction

  function void check_burst(string channel, qtm_mem_burst burst);
    bit [MemAddrWidth-1:0] last = burst.addr + ((burst.len + 1) << burst.size) - 1;
    if (burst.burst != 2'b01) report($sformatf("%s burst type %0d", channel, burst.burst));
    if (burst.size != 5) report($sformatf("%s size %0d", channel, burst.size));
    if (burst.addr[4:0] != 0) report($sformatf("%s address %010h not 32-byte aligned", channel, burst.addr));
    if (last[MemAddrWidth-1:12] != burst.addr[MemAddrWidth-1:12])
      report($sformatf("%s %010h len %0d crosses 4 KB", channel, burst.addr, burst.len));
  endfunction

  function void report(string text);
    $error("slice %0d memory: %s", slice, text);
    errors++;
  endfunction

  task automatic run();
    forever begin
      @(posedge vif.clk_i);
      if (!vif_reset()) begin
        sample_handshakes();
        drive();
      end else begin
        flush();
        idle();
      end
    end
  endtask

  function bit vif_reset();
    return !rst_n;
  endfunction

  function void sample_handshakes();
    // Fail on an unknown handshake, which the checks below would take as low
    if ($isunknown({vif.awvalid, vif.wvalid, vif.arvalid, vif.bready, vif.rready})) begin
      report($sformatf("unknown awvalid %b, wvalid %b, arvalid %b, bready %b or rready %b",
                       vif.awvalid, vif.wvalid, vif.arvalid, vif.bready, vif.rready));
    end
    watch_reads();

    // Address channels
    if (vif.awvalid && vif.awready) begin
      qtm_mem_burst burst = new();
      burst.id = vif.awid;
      burst.addr = vif.awaddr;
      burst.len = vif.awlen;
      burst.size = vif.awsize;
      burst.burst = vif.awburst;
      check_burst("AW", burst);
      if (vif.awid != 0) report($sformatf("write ID %0d", vif.awid));
      aw_q.push_back(burst);
      events.push_back($sformatf("W %010h %0d", burst.addr, burst.len + 1));
    end
    if (vif.arvalid && vif.arready) begin
      qtm_mem_burst burst = new();
      burst.id = vif.arid;
      burst.addr = vif.araddr;
      burst.len = vif.arlen;
      burst.size = vif.arsize;
      burst.burst = vif.arburst;
      burst.ready_cycle = due();
      check_burst("AR", burst);
      if (vif.arid != 1) report($sformatf("read ID %0d", vif.arid));
      ar_q.push_back(burst);
      note_read(burst);
    end

    // Write data
    if (vif.wvalid && vif.wready) begin
      qtm_mem_burst burst;
      bit [MemAddrWidth-1:0] beat_addr;
      if (aw_q.size() == 0) begin
        report("W beat before its AW");
      end else begin
        burst = aw_q[0];
        if (current == null) begin
          current = new();
          current.id = burst.id;
          current.awaddr = burst.addr;
          w_beat = 0;
        end
        beat_addr = (burst.addr >> burst.size << burst.size) + (w_beat << burst.size);
        for (int i = 0; i < MemStrbWidth; i++) begin
          bit [MemAddrWidth-1:0] byte_addr = {beat_addr[MemAddrWidth-1:5], 5'(i)};
          if (vif.wstrb[i]) begin
            if (byte_addr < beat_addr || byte_addr >= beat_addr + (1 << burst.size) ||
                (w_beat == 0 && byte_addr < burst.addr))
              report($sformatf("strobe on byte %010h outside beat %010h", byte_addr, beat_addr));
            mem[byte_addr] = vif.wdata[8*i+:8];
            current.addr.push_back(byte_addr);
            current.data.push_back(vif.wdata[8*i+:8]);
          end
        end
        if (vif.wlast != (w_beat == burst.len))
          report($sformatf("WLAST %0d on beat %0d of %0d", vif.wlast, w_beat, burst.len + 1));
        w_beat++;
        if (vif.wlast || w_beat > burst.len) begin
          current.beats = w_beat;
          current.order = order++;
          current.cycle = cycle;
          log.push_back(current);
          current = null;
          void'(aw_q.pop_front());
          burst.ready_cycle = due();
          b_q.push_back(burst);
        end
      end
    end

    // Responses
    if (vif.bvalid && vif.bready) begin
      void'(b_q.pop_front());
      if (b_log < log.size()) log[b_log++].b_cycle = cycle;
    end
    if (vif.rvalid && vif.rready) begin
      note_read_beat();
      ar_q[0].len--;
      ar_q[0].addr = (ar_q[0].addr >> ar_q[0].size << ar_q[0].size) + (1 << ar_q[0].size);
      if (vif.rlast) void'(ar_q.pop_front());
    end
    if (cov != null) begin
      cov.sample_stall(slice, "mem_aw", vif.awvalid, vif.awready);
      cov.sample_stall(slice, "mem_w", vif.wvalid, vif.wready);
      cov.sample_stall(slice, "mem_ar", vif.arvalid, vif.arready);
    end
  endfunction

  function void drive();
    vif.awready <= !stall() && !hold_w;
    vif.wready <= !stall() && aw_q.size() != 0 && !hold_w;
    vif.arready <= !stall() && ar_q.size() < 40;
    if (b_q.size() != 0 && b_q[0].ready_cycle <= cycle && !hold_b && !(vif.bvalid && !vif.bready)) begin
      vif.bvalid <= !stall();
      vif.bid <= b_q[0].id;
      vif.bresp <= error_b != 0 ? 2'b10 : 2'b00;
      if (error_b != 0) error_b--;
    end else if (!(vif.bvalid && !vif.bready) || b_q.size() == 0) begin
      vif.bvalid <= 0;
    end
    if (ar_q.size() != 0 && ar_q[0].ready_cycle <= cycle && read_may_go() && !(vif.rvalid && !vif.rready)) begin
      bit [MemDataWidth-1:0] word;
      bit [1:0] resp;
      bit [MemAddrWidth-1:0] base = {ar_q[0].addr[MemAddrWidth-1:5], 5'd0};
      for (int i = 0; i < MemStrbWidth; i++) word[8*i+:8] = peek(base + i);
      if (corrupt_reads) word[7:0] = ~word[7:0];
      shape_read(word, resp);
      vif.rvalid <= !stall();
      vif.rid <= ar_q[0].id;
      vif.rdata <= word;
      vif.rresp <= resp;
      vif.rlast <= ar_q[0].len == 0;
    end else if (!(vif.rvalid && !vif.rready) || ar_q.size() == 0) begin
      vif.rvalid <= 0;
    end
  endfunction

  // Read side ----------------------------------------------------------------

  // Reads and writes to one slice never overlap: each waits for the other's last response.
  // Also measure the longest time a beat waited with RREADY low.
  function void watch_reads();
    int writes_open = aw_q.size() + b_q.size() - ((vif.bvalid && vif.bready) ? 1 : 0);
    int reads_open = ar_q.size() - ((vif.rvalid && vif.rready && vif.rlast) ? 1 : 0);
    bit ar_taken = vif.arvalid && vif.arready;
    bit aw_taken = vif.awvalid && vif.awready;
    if (vif.rvalid && !vif.rready) r_wait++;
    else r_wait = 0;
    if (r_wait > r_wait_max) r_wait_max = r_wait;
    if (ar_taken && reads_open >= MemReadsOutstanding)
      report($sformatf("AR %010h issued with %0d reads outstanding", vif.araddr, reads_open));
    if (!check_order) return;
    if (ar_taken && aw_taken) report("AW and AR issued in one cycle");
    else if (ar_taken && writes_open > 0)
      report($sformatf("AR %010h issued with %0d writes still owing their B", vif.araddr, writes_open));
    else if (aw_taken && reads_open > 0)
      report($sformatf("AW %010h issued with %0d reads still owing their last R", vif.awaddr, reads_open));
  endfunction

  // Open a log record for a new read burst and arm the fault knobs on it
  function void note_read(qtm_mem_burst burst);
    qtm_mem_read record = new();
    record.order = reads.size();
    record.ar_cycle = cycle;
    record.addr = burst.addr;
    record.beats = burst.len + 1;
    record.writes_before = log.size();
    if (read_latency >= 0) burst.ready_cycle = cycle + read_latency;
    if (diverge_mode != DIVERGE_NONE && diverge_count != 0 && (diverge_any || burst.addr == diverge_addr)) begin
      record.diverge = diverge_mode;
      record.diverge_lane = diverge_lane;
      diverge_count--;
      $display("[%0d] slice %0d memory: read %010h of %0d beats diverges (%s)", cycle, slice, burst.addr,
               record.beats, diverge_mode.name());
    end
    burst.record = record;
    reads.push_back(record);
    events.push_back($sformatf("R %010h %0d", burst.addr, burst.len + 1));
  endfunction

  // Record one R beat as it was taken, with the memory bytes it should have carried
  function void note_read_beat();
    qtm_mem_read record = ar_q[0].record;
    bit [MemAddrWidth-1:0] base = {ar_q[0].addr[MemAddrWidth-1:5], 5'd0};
    if (record == null) return;
    for (int i = 0; i < MemStrbWidth; i++) begin
      record.data.push_back(vif.rdata[8*i+:8]);
      record.clean.push_back(peek(base + i));
    end
    if (vif.rresp != 0) begin
      record.error = 1;
      if (error_r != 0) error_r--;
    end
    if (record.beats_done == 0) record.first_cycle = cycle;
    record.beats_done++;
    if (vif.rlast) record.last_cycle = cycle;
    r_gap_until = r_gap == 0 ? 0 : cycle + r_gap;
  endfunction

  // Whether the head read may present its next beat this cycle
  function bit read_may_go();
    qtm_mem_read record = ar_q[0].record;
    if (hold_r || cycle < r_gap_until) return 0;
    if (stall_beat >= 0 && record != null && record.addr == stall_addr && record.beats_done == stall_beat) begin
      hold_r = 1;
      stall_beat = -1;
      stalled_cycle = cycle;
      $display("[%0d] slice %0d memory: R channel stalls before beat %0d of read %010h", cycle, slice,
               record.beats_done, record.addr);
      return 0;
    end
    return 1;
  endfunction

  // Apply divergence and error injection to the beat about to be presented
  function void shape_read(ref bit [MemDataWidth-1:0] word, output bit [1:0] resp);
    qtm_mem_read record = ar_q[0].record;
    resp = error_r != 0 ? 2'b10 : 2'b00;
    if (record == null) return;
    case (record.diverge)
      DIVERGE_WHOLE: word = ~word;
      DIVERGE_FIRST: if (record.beats_done == 0) word[8*record.diverge_lane+:8] ^= 8'hff;
      DIVERGE_LAST: if (record.beats_done == record.beats - 1) word[8*record.diverge_lane+:8] ^= 8'hff;
      DIVERGE_MID: if (record.beats_done == record.beats / 2) word[8*record.diverge_lane+:8] ^= 8'hff;
      default: ;
    endcase
  endfunction

  // Arm a divergence on the next count reads of the burst at addr, or of any burst
  function void diverge(diverge_e mode, bit [MemAddrWidth-1:0] addr, int lane, int count = 1, bit any = 0);
    diverge_mode = mode;
    diverge_addr = addr;
    diverge_lane = lane;
    diverge_count = count;
    diverge_any = any;
  endfunction
endclass
