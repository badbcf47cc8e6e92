// Acceptance testbench

module tb_rx_accept;
  import qtm_pkg::*;

  localparam int unsigned CommitDelay = 4;
  localparam int unsigned WatchdogCycles = 200000;
  localparam logic [NodeWidth-1:0] OwnNode = 8'h42;

  // Expected outcome named by a directed step
  typedef enum int {
    X_ANY,
    X_DELIVER,
    X_DUPLICATE,
    X_RESYNC,
    X_DENY,
    X_DENIED,
    X_WINDOW,
    X_PARITY,
    X_NORES,
    X_OFF
  } expect_e;

  typedef struct {
    logic port;
    pkt_hdr_t hdr;
    logic has_slot;
    logic [SlotWidth-1:0] slot;
    logic [127:0] data;
    expect_e expect_outcome;
  } pkt_t;

  typedef struct {
    pkt_t pkt;
    int take;
    logic allowed;
    logic parity_err;
    logic [MemAddrWidth-1:0] addr;
  } taken_t;

  typedef struct packed {
    logic valid;
    logic rsp;
    logic [NodeWidth-1:0] node;
    logic [FabAddrWidth-1:0] addr;
    logic [LenWidth-1:0] len;
    logic [63:0] data;
    logic free;
    logic [SlotWidth-1:0] slot;
    logic evt;
    evt_code_e code;
    logic [23:0] info;
  } late_t;

  // Clock, reset and configuration
  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic halt;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  qtm_rx_hdr_if hdr0 ();
  qtm_rx_hdr_if hdr1 ();
  qtm_acc_lookup_if lookup ();
  qtm_ack_req_if ack0 ();
  qtm_ack_req_if ack1 ();
  qtm_inb_op_if op ();
  qtm_rdrsp_if rsp ();
  qtm_slot_if slot ();
  qtm_rd_credit_if credit0 ();
  qtm_rd_credit_if credit1 ();
  qtm_rd_open_if rd_open ();
  logic [NumNodes-1:0] bound;
  qtm_evt_if acc_evt ();
  qtm_evt_if tbl_evt ();
  qtm_check_if acc_check ();
  qtm_check_if tbl_check ();
  qtm_acc_prog_if prog ();

  qtm_rx_accept u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cfg_i  (cfg),
      .halt_i (halt),
      .bound_i(bound),
      .hdr0   (hdr0),
      .hdr1   (hdr1),
      .lookup (lookup),
      .ack0   (ack0),
      .ack1   (ack1),
      .op     (op),
      .rsp    (rsp),
      .slot   (slot),
      .credit0(credit0),
      .credit1(credit1),
      .rd_open(rd_open),
      .evt    (acc_evt),
      .check  (acc_check)
  );

  qtm_access_table u_table (
      .clk_i (clk),
      .rst_ni(rst_n),
      .prog  (prog),
      .lookup(lookup),
      .evt   (tbl_evt),
      .check (tbl_check)
  );

  // Slot offer and response entries: an offer stays until it is taken
  logic slot_offer;
  logic [SlotWidth-1:0] slot_number;
  logic slot_supply;
  logic credit_avail[2];

  assign slot.alloc_valid = slot_offer;
  assign slot.alloc_slot = slot_number;
  assign credit0.avail = credit_avail[0];
  assign credit1.avail = credit_avail[1];

  // Reference state
  typedef enum int {
    M_UNSYNC,
    M_SYNC,
    M_ERROR
  } mstate_e;

  mstate_e m_state[NumNodes];
  logic [IncWidth-1:0] m_inc[NumNodes];
  logic [SeqWidth-1:0] m_expected[NumNodes];
  acc_window_t m_window[NumWindows];
  logic m_window_bad[NumWindows];

  int cycle;
  int errors;
  pkt_t send_queue[2][$];
  pkt_t ordered_queue[$];
  logic ordered;
  taken_t taken_queue[$];
  late_t late_now;
  late_t late_next;
  logic ack_ready[2];
  logic op_ready;
  int random_ready;
  int seen[10];
  int opened;
  int irqs;

  // Pending table updates become visible to packets taken after the commit cycle
  typedef struct {
    int cycle;
    int index;
    acc_window_t entry;
    logic bad;
  } win_update_t;
  win_update_t win_updates[$];

  function automatic void fail(string text);
    $error("%0d: %s", cycle, text);
    errors++;
  endfunction

  // Access check from the window copy
  function automatic void access (input pkt_hdr_t hdr_in, output logic allowed, output logic bad,
                                  output logic [MemAddrWidth-1:0] addr);
    acc_window_t window;
    int index;
    int offset;
    logic right;
    index = int'(hdr_in.addr[31:23]);
    offset = int'(hdr_in.addr[22:0]);
    window = m_window[index];
    bad = m_window_bad[index];
    right = (hdr_in.ptype == PKT_READ_REQ) ? window.rd : window.wr;
    allowed = !bad && window.valid && right &&
        (((hdr_in.src ^ window.src_node) & window.src_mask) == 8'h00) &&
        ((hdr_in.ptype == PKT_INTERRUPT) || (offset + int'(hdr_in.len) <= int'(window.size)));
    addr = window.base + MemAddrWidth'(offset);
  endfunction

  // Outcome of one packet against the reference state, as the protocol states it
  function automatic expect_e outcome(input taken_t item);
    int src;
    logic newer;
    logic starts;
    logic same;
    int distance;
    pkt_hdr_t hdr_in;
    hdr_in = item.pkt.hdr;
    src = int'(hdr_in.src);
    newer = (m_state[src] != M_UNSYNC) && (hdr_in.inc != m_inc[src]) &&
        (int'(8'(hdr_in.inc - m_inc[src])) < 128);
    starts = hdr_in.sync && ((m_state[src] == M_UNSYNC) || newer);
    same = (m_state[src] != M_UNSYNC) && (hdr_in.inc == m_inc[src]);
    distance = int'(16'(m_expected[src] - hdr_in.seq));
    if (!starts && !same) return X_RESYNC;
    if (!starts && m_state[src] == M_ERROR) return X_DENIED;
    if (!starts && distance >= 1 && distance <= 32768) return X_DUPLICATE;
    if (!starts && distance != 0) return X_WINDOW;
    if (hdr_in.ptype == PKT_READ_RSP) return X_DELIVER;
    if (!(hdr_in.ptype inside {PKT_WRITE, PKT_READ_REQ, PKT_INTERRUPT})) return X_NORES;
    if (item.parity_err) return X_PARITY;
    if (!item.allowed) return X_DENY;
    return X_DELIVER;
  endfunction

  // Compare one commit cycle against the reference
  task automatic check_commit(input taken_t item);
    expect_e result;
    logic off;
    logic need_ack;
    logic need_op;
    logic is_read;
    logic read_port;
    logic ready;
    logic go;
    ack_status_e status;
    int src;
    pkt_t pkt;
    pkt = item.pkt;
    src = int'(pkt.hdr.src);
    off = !cfg.enable || halt;
    result = outcome(item);
    if ($test$plusargs("trace"))
      $display(
          "%0d: commit src %h seq %0d port %0d -> %s (state %0d exp %0d)",
          cycle,
          src,
          pkt.hdr.seq,
          pkt.port,
          result.name(),
          m_state[src],
          m_expected[src]
      );
    need_ack = result inside {X_DELIVER, X_DUPLICATE, X_RESYNC, X_DENY, X_DENIED};
    is_read = (result == X_DELIVER) && (pkt.hdr.ptype == PKT_READ_REQ);
    need_op = (result == X_DELIVER) &&
        (pkt.hdr.ptype inside {PKT_WRITE, PKT_READ_REQ, PKT_INTERRUPT});
    read_port = bound[src];
    ready = ack_ready[pkt.port];
    go = !off && (!need_ack || ready) &&
        (!(need_op || (result == X_DELIVER && pkt.hdr.ptype == PKT_READ_RSP)) || op_ready) &&
        (!is_read || (slot_offer && credit_avail[read_port]));
    status = (result == X_RESYNC) ? ACK_RESYNC : ((result inside {X_DENY, X_DENIED}) ? ACK_DENIED :
                                                  ACK_OK);
    if (off) begin
      result = X_OFF;
    end else if (need_ack && !go) begin
      result = X_NORES;
    end
    if (pkt.expect_outcome != X_ANY && pkt.expect_outcome != result) begin
      fail($sformatf(
           "src %0h seq %0d: outcome %s, step expects %s",
           src,
           pkt.hdr.seq,
           result.name(),
           pkt.expect_outcome.name()
           ));
    end
    seen[int'(result)]++;

    // ACK and op in this cycle
    if (ack0.valid !== (go && need_ack && !pkt.port) || ack1.valid !== (go && need_ack && pkt.port))
    begin
      fail($sformatf(
           "src %0h seq %0d: ACK valid %b%b, expected %b on port %0d (%s)",
           src,
           pkt.hdr.seq,
           ack1.valid,
           ack0.valid,
           go && need_ack,
           pkt.port,
           result.name()
           ));
    end
    if (go && need_ack) begin
      if (pkt.port) begin
        if (ack1.node !== pkt.hdr.src || ack1.seq !== pkt.hdr.seq || ack1.inc !== pkt.hdr.inc ||
            ack1.tag !== pkt.hdr.tag || ack1.status !== status) begin
          fail("ACK fields on port 1");
        end
      end else begin
        if (ack0.node !== pkt.hdr.src || ack0.seq !== pkt.hdr.seq || ack0.inc !== pkt.hdr.inc ||
            ack0.tag !== pkt.hdr.tag || ack0.status !== status) begin
          fail("ACK fields on port 0");
        end
      end
    end
    if (op.valid !== (go && need_op)) begin
      fail($sformatf(
           "src %0h seq %0d: op valid %b, expected %b", src, pkt.hdr.seq, op.valid, go && need_op));
    end
    if (go && is_read) begin
      if (op.op.kind !== INB_READ || op.op.addr !== item.addr || op.op.len !== pkt.hdr.len ||
          op.op.has_slot !== 1'b1 || op.op.slot !== slot_number || op.op.data !== '0 ||
          op.op.err !== 1'b0) begin
        fail($sformatf("src %0h seq %0d: read op fields", src, pkt.hdr.seq));
      end
      if (rd_open.slot !== slot_number || rd_open.node !== pkt.hdr.src ||
          rd_open.seq !== pkt.hdr.seq || rd_open.tag !== pkt.hdr.tag ||
          rd_open.len !== pkt.hdr.len || rd_open.addr !== item.addr ||
          rd_open.port !== read_port) begin
        fail($sformatf("src %0h seq %0d: read open fields", src, pkt.hdr.seq));
      end
      opened++;
    end
    if (rd_open.valid !== (go && is_read) || slot.alloc_ready !== (go && is_read) ||
        credit0.take !== (go && is_read && !read_port) ||
        credit1.take !== (go && is_read && read_port)) begin
      fail($sformatf(
           "src %0h seq %0d: open %b slot take %b credit take %b%b, expected %b on port %0d",
           src,
           pkt.hdr.seq,
           rd_open.valid,
           slot.alloc_ready,
           credit1.take,
           credit0.take,
           go && is_read,
           read_port
           ));
    end
    if (go && need_op && pkt.hdr.ptype == PKT_INTERRUPT) begin
      logic [127:0] entry;
      entry = '0;
      for (int b = 0; b < 8; b++)
      entry[8*b+:8] = (b < int'(pkt.hdr.len)) ? pkt.data[8*b+:8] : 8'h00;
      entry[64+:8]  = 8'd1;
      entry[72+:8]  = 8'(pkt.hdr.len);
      entry[80+:16] = 16'(pkt.hdr.addr[31:23]);
      entry[96+:8]  = pkt.hdr.src;
      if (op.op.kind !== INB_IRQ || op.op.addr !== '0 || op.op.len !== 10'd16 ||
          op.op.has_slot !== 1'b0 || op.op.data !== entry || op.op.err !== 1'b0) begin
        fail($sformatf(
             "src %0h seq %0d: interrupt entry %h, expected %h", src, pkt.hdr.seq, op.op.data, entry
             ));
      end
      irqs++;
    end else if (go && need_op && !is_read) begin
      if (op.op.kind !== INB_WRITE || op.op.addr !== item.addr || op.op.len !== pkt.hdr.len ||
          op.op.has_slot !== pkt.has_slot || (pkt.has_slot && op.op.slot !== pkt.slot) ||
          (!pkt.has_slot && op.op.data !== pkt.data) || op.op.err !== 1'b0) begin
        fail($sformatf(
             "src %0h seq %0d: op fields addr %h expected %h",
             src,
             pkt.hdr.seq,
             op.op.addr,
             item.addr
             ));
      end
    end

    // Update the reference on a committed state change
    if (go && (result inside {X_DELIVER, X_DENY})) begin
      m_state[src] = (result == X_DENY) ? M_ERROR : M_SYNC;
      m_inc[src] = pkt.hdr.inc;
      m_expected[src] = pkt.hdr.seq + 1'b1;
    end

    // Response, slot release and event in the next cycle
    late_next.valid = 1'b1;
    late_next.rsp   = go && (result == X_DELIVER) && (pkt.hdr.ptype == PKT_READ_RSP);
    late_next.node  = pkt.hdr.src;
    late_next.addr  = pkt.hdr.addr;
    late_next.len   = pkt.hdr.len;
    late_next.data  = pkt.data[63:0];
    late_next.free  = pkt.has_slot && !(go && need_op && !is_read);
    late_next.slot  = pkt.slot;
    late_next.evt   = 1'b1;
    late_next.info  = {3'd0, pkt.hdr.ptype, pkt.port, pkt.hdr.src, pkt.hdr.addr[31:23]};
    case (result)
      X_DUPLICATE: late_next.code = EVT_DUPLICATE;
      X_RESYNC: late_next.code = EVT_RESYNC_SENT;
      X_DENY, X_DENIED: late_next.code = EVT_DENIED_SENT;
      X_WINDOW: late_next.code = EVT_OUT_OF_WINDOW;
      X_PARITY: late_next.code = EVT_ACC_PARITY;
      X_NORES: late_next.code = EVT_NO_RESOURCE;
      default: late_next.evt = 1'b0;
    endcase
  endtask

  task automatic check_late();
    logic rsp_expected;
    logic free_expected;
    logic evt_expected;
    rsp_expected  = late_now.valid && late_now.rsp;
    free_expected = late_now.valid && late_now.free;
    evt_expected  = late_now.valid && late_now.evt;
    if (rsp.valid !== rsp_expected) begin
      fail($sformatf("response valid %b, expected %b", rsp.valid, rsp_expected));
    end else if (rsp_expected) begin
      if (rsp.node !== late_now.node || rsp.seq !== late_now.addr[15:0] ||
          rsp.tag !== late_now.addr[21:16] || rsp.err !== late_now.addr[31] ||
          rsp.len !== late_now.len || rsp.data !== late_now.data) begin
        fail("response fields");
      end
    end
    if (slot.free_valid !== free_expected) begin
      fail($sformatf("slot release %b, expected %b", slot.free_valid, free_expected));
    end else if (free_expected && slot.free_slot !== late_now.slot) begin
      fail("released slot number");
    end
    if (acc_evt.evt.valid !== evt_expected) begin
      fail($sformatf(
           "event valid %b (%s), expected %b (%s)",
           acc_evt.evt.valid,
           acc_evt.evt.code.name(),
           evt_expected,
           late_now.code.name()
           ));
    end else if (evt_expected && (acc_evt.evt.code !== late_now.code ||
                                  acc_evt.evt.info !== late_now.info)) begin
      fail($sformatf(
           "event %s info %h, expected %s info %h",
           acc_evt.evt.code.name(),
           acc_evt.evt.info,
           late_now.code.name(),
           late_now.info
           ));
    end
  endtask

  // Present headers, check every cycle
  pkt_t head[2];
  logic head_valid[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_queue.delete();
      late_now  = '0;
      late_next = '0;
    end else begin
      cycle++;

      // Window updates committed before this cycle
      while (win_updates.size() != 0 && win_updates[0].cycle < cycle) begin
        m_window[win_updates[0].index] = win_updates[0].entry;
        m_window_bad[win_updates[0].index] = win_updates[0].bad;
        void'(win_updates.pop_front());
      end

      // Commit stage
      late_now  = late_next;
      late_next = '0;
      if (taken_queue.size() != 0 && taken_queue[0].take + CommitDelay == cycle) begin
        check_commit(taken_queue.pop_front());
      end else if (ack0.valid !== 1'b0 || ack1.valid !== 1'b0 || op.valid !== 1'b0 ||
                   rd_open.valid !== 1'b0 || slot.alloc_ready !== 1'b0 ||
                   credit0.take !== 1'b0 || credit1.take !== 1'b0) begin
        fail("ACK, op or read open without a packet");
      end

      // Offer the next slot once one is taken
      if (slot_offer && slot.alloc_ready) begin
        slot_offer  <= slot_supply;
        slot_number <= slot_number + SlotWidth'($urandom_range(1, 7));
      end else if (!slot_offer) begin
        slot_offer <= slot_supply;
      end
      check_late();
      if (acc_check.fatal !== 1'b0) begin
        fail("fatal check raised");
      end

      // Record the headers taken this cycle
      for (int p = 0; p < 2; p++) begin
        logic taken_now;
        taken_now = (p == 0) ? (hdr0.valid && hdr0.ready) : (hdr1.valid && hdr1.ready);
        if (taken_now) begin
          taken_t item;
          item.pkt  = head[p];
          item.take = cycle;
          access (head[p].hdr, item.allowed, item.parity_err, item.addr);
          taken_queue.push_back(item);
          if (ordered) begin
            void'(ordered_queue.pop_front());
          end else begin
            void'(send_queue[p].pop_front());
          end
        end
      end
      if (hdr0.valid && hdr0.ready && hdr1.valid && hdr1.ready) begin
        fail("two headers taken in one cycle");
      end

      // Table commits seen at this edge
      if (prog.commit) begin
        win_updates.push_back('{cycle, int'(prog.index), prog.staged, prog.inject_parity});
      end
    end

    // Drive the next headers and the readies
    // Directed steps present one header at a time, in order, on its own port
    for (int p = 0; p < 2; p++) begin
      if (ordered) begin
        head_valid[p] <= (ordered_queue.size() != 0) && (ordered_queue[0].port == p[0]);
        if (ordered_queue.size() != 0) head[p] <= ordered_queue[0];
      end else begin
        head_valid[p] <= send_queue[p].size() != 0;
        if (send_queue[p].size() != 0) head[p] <= send_queue[p][0];
      end
    end
    if (random_ready != 0) begin
      ack_ready[0] <= ($urandom_range(99) >= random_ready);
      ack_ready[1] <= ($urandom_range(99) >= random_ready);
      op_ready <= ($urandom_range(99) >= random_ready);
      slot_supply <= ($urandom_range(99) >= random_ready);
      credit_avail[0] <= ($urandom_range(99) >= random_ready);
      credit_avail[1] <= ($urandom_range(99) >= random_ready);
    end
  end

  always_comb begin
    hdr0.valid = head_valid[0];
    hdr0.hdr = head[0].hdr;
    hdr0.has_slot = head[0].has_slot;
    hdr0.slot = head[0].slot;
    hdr0.data = head[0].data;
    hdr0.data_par = byte_parity128(head[0].data);
    hdr1.valid = head_valid[1];
    hdr1.hdr = head[1].hdr;
    hdr1.has_slot = head[1].has_slot;
    hdr1.slot = head[1].slot;
    hdr1.data = head[1].data;
    hdr1.data_par = byte_parity128(head[1].data);
    ack0.ready = ack_ready[0];
    ack1.ready = ack_ready[1];
    op.ready = op_ready;
  end

  // Build and queue one packet
  task automatic send(input int port, input int src, input pkt_type_e ptype, input logic sync,
                      input int inc, input int seq, input int window, input int offset,
                      input int len, input expect_e expect_outcome = X_ANY);
    pkt_t pkt;
    pkt.port = port[0];
    pkt.hdr = '0;
    pkt.hdr.dst = OwnNode;
    pkt.hdr.src = src[7:0];
    pkt.hdr.ptype = ptype;
    pkt.hdr.sync = sync;
    pkt.hdr.inc = inc[7:0];
    pkt.hdr.seq = seq[15:0];
    pkt.hdr.tag = 6'($urandom);
    pkt.hdr.len = len[9:0];
    pkt.hdr.addr = {window[8:0], offset[22:0]};
    if (ptype == PKT_READ_RSP) begin
      pkt.hdr.addr = $urandom;
    end
    pkt.has_slot = len > 16;
    pkt.slot = 5'($urandom);
    pkt.data = {$urandom, $urandom, $urandom, $urandom};
    pkt.expect_outcome = expect_outcome;
    if (ordered) begin
      ordered_queue.push_back(pkt);
    end else begin
      send_queue[port].push_back(pkt);
    end
  endtask

  task automatic drain();
    while (send_queue[0].size() != 0 || send_queue[1].size() != 0 || ordered_queue.size() != 0 ||
           taken_queue.size() != 0) begin
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
  endtask

  // Program one window through the register interface
  task automatic program_window(input int index, input acc_window_t entry,
                                input logic inject = 1'b0);
    while (prog.busy) @(posedge clk);
    prog.commit <= 1'b1;
    prog.index <= index[8:0];
    prog.staged <= entry;
    prog.inject_parity <= inject;
    @(posedge clk);
    prog.commit <= 1'b0;
    prog.inject_parity <= 1'b0;
    @(posedge clk);
  endtask

  function automatic acc_window_t window_entry(input logic rd, input logic wr, input int node,
                                               input int mask, input longint base, input int size);
    acc_window_t entry;
    entry.valid = 1'b1;
    entry.rd = rd;
    entry.wr = wr;
    entry.src_node = node[7:0];
    entry.src_mask = mask[7:0];
    entry.base = base[39:0];
    entry.size = size[23:0];
    return entry;
  endfunction

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: %0d cycles", WatchdogCycles);
    $display("TEST FAILED tb_rx_accept");
    $finish;
  end

  int seq_a;
  int seq_b;

  initial begin
    errors = 0;
    cycle = 0;
    ordered = 1'b1;
    random_ready = 0;
    ack_ready[0] = 1'b1;
    ack_ready[1] = 1'b1;
    op_ready = 1'b1;
    slot_offer = 1'b0;
    slot_supply = 1'b1;
    slot_number = '0;
    credit_avail[0] = 1'b1;
    credit_avail[1] = 1'b1;
    opened = 0;
    irqs = 0;
    for (int i = 0; i < NumNodes; i++) bound[i] = i[0];
    halt = 1'b0;
    cfg = '0;
    cfg.node_id = OwnNode;
    cfg.enable = 1'b1;
    prog.commit = 1'b0;
    prog.index = '0;
    prog.staged = '0;
    prog.rd_req = 1'b0;
    prog.inject_parity = 1'b0;
    for (int i = 0; i < NumNodes; i++) begin
      m_state[i] = M_UNSYNC;
      m_inc[i] = '0;
      m_expected[i] = '0;
    end
    for (int i = 0; i < NumWindows; i++) begin
      m_window[i] = '0;
      m_window_bad[i] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_rx_accept: reset released, waiting for the table sweeps");
    while (!lookup.ready) @(posedge clk);
    repeat (2) @(posedge clk);

    // Program the windows
    $display("tb_rx_accept: programming windows");
    program_window(1, window_entry(1'b1, 1'b1, 8'h10, 8'hF0, 40'h10_0000_0000, 4096));
    program_window(2, window_entry(1'b1, 1'b0, 8'h00, 8'h00, 40'h20_0000_0000, 4096));
    program_window(5, window_entry(1'b1, 1'b1, 8'h00, 8'h00, 40'h00_FFFF_FF00, 24'h80_0000));
    program_window(300, window_entry(1'b0, 1'b1, 8'h20, 8'hFF, 40'h30_0000_0000, 1024));
    program_window(7, window_entry(1'b1, 1'b1, 8'h00, 8'h00, 40'h70_0000_0000, 4096));

    // Unsynchronized source, then the sync packet
    $display("tb_rx_accept: sync rules");
    send(0, 8'h11, PKT_WRITE, 1'b0, 5, 100, 1, 0, 8, X_RESYNC);
    send(0, 8'h11, PKT_WRITE, 1'b1, 5, 100, 1, 0, 8, X_DELIVER);
    drain();

    // Back-to-back headers from one source on both ports
    $display("tb_rx_accept: back-to-back headers from one source on both ports");
    for (int i = 0; i < 16; i++) begin
      send(i % 2, 8'h11, PKT_WRITE, 1'b0, 5, 101 + i, 1, 64 * i, 1 + i * 30, X_DELIVER);
    end
    drain();

    // Duplicates and out of window
    $display("tb_rx_accept: duplicates and out of window");
    send(0, 8'h11, PKT_WRITE, 1'b0, 5, 116, 1, 0, 32, X_DUPLICATE);
    send(1, 8'h11, PKT_WRITE, 1'b0, 5, 117, 1, 0, 32, X_DELIVER);
    send(0, 8'h11, PKT_WRITE, 1'b0, 5, 117, 1, 0, 32, X_DUPLICATE);
    send(1, 8'h11, PKT_WRITE, 1'b0, 5, 120, 1, 0, 32, X_WINDOW);
    send(0, 8'h11, PKT_WRITE, 1'b0, 5, 118 - 32768, 1, 0, 4, X_DUPLICATE);
    send(1, 8'h11, PKT_WRITE, 1'b0, 5, 118 - 32769, 1, 0, 4, X_WINDOW);
    send(0, 8'h11, PKT_WRITE, 1'b0, 5, 118 + 32767, 1, 0, 4, X_WINDOW);
    send(1, 8'h11, PKT_WRITE, 1'b0, 5, 118, 1, 0, 4, X_DELIVER);
    drain();

    // Incarnation rules
    $display("tb_rx_accept: incarnation rules");
    send(0, 8'h11, PKT_WRITE, 1'b1, 5, 119, 1, 0, 4, X_DELIVER);
    send(0, 8'h11, PKT_WRITE, 1'b1, 4, 120, 1, 0, 4, X_RESYNC);
    send(1, 8'h11, PKT_WRITE, 1'b0, 6, 120, 1, 0, 4, X_RESYNC);
    send(1, 8'h11, PKT_WRITE, 1'b1, 5 + 128, 9, 1, 0, 4, X_RESYNC);
    send(0, 8'h11, PKT_WRITE, 1'b1, 5 + 127, 9, 1, 0, 4, X_DELIVER);
    send(1, 8'h11, PKT_WRITE, 1'b0, 5 + 127, 10, 1, 0, 4, X_DELIVER);
    send(0, 8'h11, PKT_WRITE, 1'b0, 5, 120, 1, 0, 4, X_RESYNC);
    send(1, 8'h11, PKT_WRITE, 1'b1, 133, 0, 1, 0, 4, X_DELIVER);
    send(0, 8'h11, PKT_WRITE, 1'b1, 133, 0, 1, 0, 4, X_DUPLICATE);
    send(1, 8'h11, PKT_WRITE, 1'b0, 133, 1, 1, 0, 4, X_DELIVER);
    drain();

    // Access checks at the range edges
    $display("tb_rx_accept: range edges and source mask");
    send(0, 8'h12, PKT_WRITE, 1'b1, 1, 0, 1, 4096 - 16, 16, X_DELIVER);
    send(0, 8'h12, PKT_WRITE, 1'b0, 1, 1, 1, 4096 - 512, 512, X_DELIVER);
    send(1, 8'h12, PKT_WRITE, 1'b0, 1, 2, 1, 4096 - 15, 16, X_DENY);
    send(1, 8'h13, PKT_WRITE, 1'b1, 1, 0, 5, 23'h7F_FFF0, 16, X_DELIVER);
    send(1, 8'h13, PKT_WRITE, 1'b0, 1, 1, 5, 23'h00_0100, 16, X_DELIVER);
    send(0, 8'h20, PKT_WRITE, 1'b1, 1, 0, 300, 1000, 24, X_DELIVER);
    send(0, 8'h21, PKT_WRITE, 1'b1, 1, 0, 300, 0, 4, X_DENY);
    send(1, 8'h30, PKT_WRITE, 1'b1, 1, 0, 2, 0, 4, X_DENY);
    send(1, 8'h31, PKT_WRITE, 1'b1, 1, 0, 9, 0, 4, X_DENY);
    drain();

    // Denial puts the source in the error state until a newer incarnation
    $display("tb_rx_accept: denial and the error state");
    send(0, 8'h12, PKT_WRITE, 1'b0, 1, 2, 1, 0, 4, X_DENIED);
    send(1, 8'h12, PKT_WRITE, 1'b0, 1, 1, 1, 0, 4, X_DENIED);
    send(0, 8'h12, PKT_WRITE, 1'b0, 1, 3, 1, 0, 4, X_DENIED);
    send(1, 8'h12, PKT_WRITE, 1'b1, 1, 3, 1, 0, 4, X_DENIED);
    send(0, 8'h12, PKT_WRITE, 1'b0, 2, 0, 1, 0, 4, X_RESYNC);
    send(1, 8'h12, PKT_WRITE, 1'b1, 2, 0, 1, 0, 4, X_DELIVER);
    send(0, 8'h12, PKT_WRITE, 1'b0, 2, 1, 1, 0, 4, X_DELIVER);
    drain();

    // Parity error in a window, then the window rewritten
    $display("tb_rx_accept: access table parity error");
    program_window(7, window_entry(1'b1, 1'b1, 8'h00, 8'h00, 40'h70_0000_0000, 4096), 1'b1);
    send(0, 8'h14, PKT_WRITE, 1'b1, 3, 50, 7, 0, 64, X_PARITY);
    send(1, 8'h14, PKT_WRITE, 1'b1, 3, 50, 7, 0, 64, X_PARITY);
    send(0, 8'h14, PKT_WRITE, 1'b0, 3, 51, 1, 0, 64, X_RESYNC);
    drain();
    program_window(7, window_entry(1'b1, 1'b1, 8'h00, 8'h00, 40'h70_0000_0000, 4096));
    send(1, 8'h14, PKT_WRITE, 1'b1, 3, 50, 7, 0, 64, X_DELIVER);
    send(0, 8'h14, PKT_WRITE, 1'b0, 3, 51, 7, 64, 64, X_DELIVER);
    drain();

    // Full op queue and full ACK queue
    $display("tb_rx_accept: full op queue, full ACK queue");
    op_ready <= 1'b0;
    send(0, 8'h11, PKT_WRITE, 1'b0, 133, 2, 1, 0, 4, X_NORES);
    send(1, 8'h11, PKT_WRITE, 1'b0, 133, 1, 1, 0, 4, X_DUPLICATE);
    send(0, 8'h11, PKT_READ_RSP, 1'b0, 133, 2, 0, 0, 8, X_NORES);
    drain();
    op_ready <= 1'b1;
    send(0, 8'h11, PKT_READ_RSP, 1'b0, 133, 2, 0, 0, 8, X_DELIVER);
    drain();
    ack_ready[1] <= 1'b0;
    send(1, 8'h11, PKT_WRITE, 1'b0, 133, 3, 1, 0, 4, X_NORES);
    send(1, 8'h11, PKT_WRITE, 1'b0, 133, 2, 1, 0, 4, X_NORES);
    send(0, 8'h11, PKT_WRITE, 1'b0, 133, 3, 1, 0, 40, X_DELIVER);
    drain();
    ack_ready[1] <= 1'b1;

    // Interrupts become ring entries, whatever their offset; they need the write right
    $display("tb_rx_accept: INTERRUPT accepted, denied and refused");
    send(1, 8'h11, PKT_INTERRUPT, 1'b0, 133, 4, 1, 23'h7F_FFFF, 3, X_DELIVER);
    send(0, 8'h11, PKT_INTERRUPT, 1'b0, 133, 5, 1, 0, 8, X_DELIVER);
    send(0, 8'h1C, PKT_INTERRUPT, 1'b1, 2, 0, 5, 0, 1, X_DELIVER);
    send(1, 8'h1C, PKT_INTERRUPT, 1'b0, 2, 1, 5, 0, 7, X_DELIVER);
    drain();
    op_ready <= 1'b0;
    send(0, 8'h1C, PKT_INTERRUPT, 1'b0, 2, 2, 5, 0, 4, X_NORES);
    drain();
    op_ready <= 1'b1;
    send(0, 8'h1C, PKT_INTERRUPT, 1'b0, 2, 2, 5, 0, 4, X_DELIVER);
    send(1, 8'h1D, PKT_INTERRUPT, 1'b1, 2, 0, 2, 0, 4, X_DENY);
    drain();
    if (irqs != 5) fail($sformatf("%0d interrupt entries, expected 5", irqs));
    send(0, 8'h11, PKT_WRITE, 1'b0, 133, 6, 1, 0, 8, X_DELIVER);
    drain();

    // Reads open a slot and a response entry in the transmitter bound to the requester
    $display("tb_rx_accept: READ_REQ accepted, denied and refused for each resource");
    send(0, 8'h1B, PKT_READ_REQ, 1'b1, 1, 0, 1, 0, 512, X_DELIVER);
    send(1, 8'h1B, PKT_READ_REQ, 1'b0, 1, 1, 1, 4000, 96, X_DELIVER);
    send(0, 8'h20, PKT_READ_REQ, 1'b1, 3, 0, 300, 0, 8, X_DENY);
    send(1, 8'h1A, PKT_READ_REQ, 1'b1, 1, 0, 1, 4000, 97, X_DENY);
    drain();
    send(0, 8'h16, PKT_READ_REQ, 1'b1, 1, 0, 2, 0, 64, X_DELIVER);
    drain();
    // The slot on offer is the last one: the next read finds none
    slot_supply <= 1'b0;
    send(0, 8'h16, PKT_READ_REQ, 1'b0, 1, 1, 2, 0, 64, X_DELIVER);
    send(0, 8'h16, PKT_READ_REQ, 1'b0, 1, 2, 2, 0, 64, X_NORES);
    send(1, 8'h16, PKT_WRITE, 1'b0, 1, 2, 2, 0, 64, X_DENY);
    send(1, 8'h17, PKT_WRITE, 1'b1, 1, 0, 5, 0, 64, X_DELIVER);
    drain();
    slot_supply <= 1'b1;
    repeat (2) @(posedge clk);
    // Node 0x18 is bound to port 0: port 1's entry does not help it
    credit_avail[0] <= 1'b0;
    send(1, 8'h18, PKT_READ_REQ, 1'b1, 1, 0, 5, 0, 64, X_NORES);
    send(0, 8'h19, PKT_READ_REQ, 1'b1, 1, 0, 5, 0, 64, X_DELIVER);
    drain();
    credit_avail[0] <= 1'b1;
    credit_avail[1] <= 1'b0;
    send(1, 8'h18, PKT_READ_REQ, 1'b1, 1, 0, 5, 0, 64, X_DELIVER);
    send(1, 8'h19, PKT_READ_REQ, 1'b0, 1, 1, 5, 0, 64, X_NORES);
    drain();
    credit_avail[1] <= 1'b1;
    // Rebind node 0x19 to port 0 while idle
    bound[8'h19] <= 1'b0;
    credit_avail[1] <= 1'b0;
    send(0, 8'h19, PKT_READ_REQ, 1'b0, 1, 1, 5, 0, 64, X_DELIVER);
    drain();
    credit_avail[1] <= 1'b1;
    op_ready <= 1'b0;
    send(0, 8'h19, PKT_READ_REQ, 1'b0, 1, 2, 5, 0, 64, X_NORES);
    drain();
    op_ready <= 1'b1;
    ack_ready[1] <= 1'b0;
    send(1, 8'h19, PKT_READ_REQ, 1'b0, 1, 2, 5, 0, 64, X_NORES);
    send(0, 8'h19, PKT_READ_REQ, 1'b0, 1, 2, 5, 0, 64, X_DELIVER);
    send(1, 8'h19, PKT_READ_REQ, 1'b0, 1, 2, 5, 0, 64, X_NORES);
    drain();
    ack_ready[1] <= 1'b1;
    send(1, 8'h19, PKT_READ_REQ, 1'b0, 1, 2, 5, 0, 64, X_DUPLICATE);
    drain();

    // A read taken back to back with others from the same source, on both ports
    $display("tb_rx_accept: back-to-back READ_REQs from one source");
    for (int i = 0; i < 20; i++) begin
      send(i % 2, 8'h19, (i % 5 == 4) ? PKT_WRITE : PKT_READ_REQ, 1'b0, 1, 3 + i, 5, 32 * i,
           1 + 25 * i, X_DELIVER);
    end
    drain();
    if (opened != 24) begin
      fail($sformatf("%0d reads opened in the directed steps, expected 24", opened));
    end

    // Disabled and halted
    $display("tb_rx_accept: disabled and halted");
    cfg.enable <= 1'b0;
    send(0, 8'h11, PKT_WRITE, 1'b0, 133, 7, 1, 0, 100, X_OFF);
    drain();
    cfg.enable <= 1'b1;
    halt <= 1'b1;
    send(1, 8'h11, PKT_WRITE, 1'b0, 133, 7, 1, 0, 100, X_OFF);
    drain();
    halt <= 1'b0;
    send(1, 8'h11, PKT_WRITE, 1'b0, 133, 7, 1, 0, 100, X_DELIVER);
    drain();

    // A commit racing lookups of the same window
    $display("tb_rx_accept: commit racing lookups of the same window");
    fork
      begin
        for (int i = 0; i < 12; i++) begin
          send(i % 2, 8'h15, PKT_WRITE, (i == 0), 1, i, 7, 2000, 100, X_ANY);
        end
        drain();
      end
      begin
        repeat (5) @(posedge clk);
        program_window(7, window_entry(1'b1, 1'b1, 8'h00, 8'h00, 40'h70_0000_0000, 2048));
      end
    join

    // A retransmission of a stream's first packet one to six cycles behind it
    $display("tb_rx_accept: same source one to six cycles apart");
    for (int gap = 0; gap < 6; gap++) begin
      send(gap % 2, 8'h40 + gap, PKT_WRITE, 1'b1, 1, 0, 5, 0, 8, X_DELIVER);
      while (ordered_queue.size() != 0) @(posedge clk);
      repeat (gap) @(posedge clk);
      send((gap + 1) % 2, 8'h40 + gap, PKT_WRITE, 1'b1, 1, 0, 5, 0, 8, X_DUPLICATE);
      drain();
      send(gap % 2, 8'h50 + gap, PKT_WRITE, 1'b1, 1, 0, 2, 0, 8, X_DENY);
      while (ordered_queue.size() != 0) @(posedge clk);
      repeat (gap) @(posedge clk);
      send((gap + 1) % 2, 8'h50 + gap, PKT_WRITE, 1'b1, 1, 0, 2, 0, 8, X_DENIED);
      drain();
    end

    // Random traffic from a few sources with random resources
    $display("tb_rx_accept: random traffic");
    ordered = 1'b0;
    random_ready <= 15;
    seq_a = 0;
    seq_b = 0;
    send(0, 8'h21, PKT_WRITE, 1'b1, 9, 0, 5, 0, 4);
    send(1, 8'h22, PKT_WRITE, 1'b1, 9, 0, 5, 0, 4);
    for (int i = 0; i < 3000; i++) begin
      int src;
      int pick;
      int seq;
      int inc;
      logic sync;
      pkt_type_e ptype;
      src = 8'h21 + $urandom_range(3);
      pick = $urandom_range(99);
      seq = int'(m_expected[src]) +
          ((pick < 70) ? 0 : ((pick < 85) ? -$urandom_range(3) : $urandom_range(3)));
      inc = (pick < 97) ? m_inc[src] : m_inc[src] + $urandom_range(2);
      pick = $urandom_range(19);
      ptype = (pick == 0) ? PKT_READ_RSP : ((pick < 8) ? PKT_READ_REQ :
                                            ((pick < 11) ? PKT_INTERRUPT : PKT_WRITE));
      sync = ($urandom_range(29) == 0);

      // A sender that was denied or told to resync starts a newer incarnation
      if (m_state[src] != M_SYNC && $urandom_range(1) == 0) begin
        sync = 1'b1;
        inc  = m_inc[src] + 1;
      end
      send($urandom_range(1), src, ptype, sync, inc, seq, ($urandom_range(29) == 0) ? 2 : 5,
           $urandom_range(4095), (ptype == PKT_INTERRUPT) ? $urandom_range(1, 8) : $urandom_range(
           1, 512));
      if ($urandom_range(3) == 0) begin
        while (send_queue[0].size() + send_queue[1].size() > 2) @(posedge clk);
      end else begin
        drain();
      end
    end
    random_ready <= 0;
    repeat (2) @(posedge clk);
    ack_ready[0] <= 1'b1;
    ack_ready[1] <= 1'b1;
    op_ready <= 1'b1;
    slot_supply <= 1'b1;
    credit_avail[0] <= 1'b1;
    credit_avail[1] <= 1'b1;

    // Reset in mid-traffic; every source is unsynchronized and every window invalid after it
    $display("tb_rx_accept: reset in mid-traffic");
    ordered = 1'b1;
    for (int i = 0; i < 20; i++) begin
      send(i % 2, 8'h21 + i % 3, PKT_WRITE, 1'b0, m_inc[8'h21+i%3], m_expected[8'h21+i%3] + i / 3,
           5, 0, 8);
    end
    repeat (6) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    ordered_queue.delete();
    send_queue[0].delete();
    send_queue[1].delete();
    win_updates.delete();
    for (int i = 0; i < NumNodes; i++) begin
      m_state[i] = M_UNSYNC;
      m_inc[i] = '0;
      m_expected[i] = '0;
    end
    for (int i = 0; i < NumWindows; i++) begin
      m_window[i] = '0;
      m_window_bad[i] = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    send(0, 8'h21, PKT_WRITE, 1'b0, 9, 7, 5, 0, 8, X_RESYNC);
    send(1, 8'h21, PKT_WRITE, 1'b1, 9, 7, 5, 0, 8, X_DENY);
    drain();
    program_window(5, window_entry(1'b1, 1'b1, 8'h00, 8'h00, 40'h00_FFFF_FF00, 24'h80_0000));
    send(0, 8'h22, PKT_WRITE, 1'b1, 9, 7, 5, 0, 8, X_DELIVER);
    send(1, 8'h22, PKT_WRITE, 1'b0, 9, 8, 5, 8, 8, X_DELIVER);
    drain();

    $display("tb_rx_accept: outcomes deliver %0d duplicate %0d resync %0d deny %0d denied %0d",
             seen[int'(X_DELIVER)], seen[int'(X_DUPLICATE)], seen[int'(X_RESYNC)],
             seen[int'(X_DENY)], seen[int'(X_DENIED)]);
    $display("tb_rx_accept: outcomes window %0d parity %0d no-resource %0d off %0d",
             seen[int'(X_WINDOW)], seen[int'(X_PARITY)], seen[int'(X_NORES)], seen[int'(X_OFF)]);
    $display("tb_rx_accept: %0d reads opened", opened);
    if (seen[int'(X_DELIVER)] < 100 || seen[int'(X_DUPLICATE)] < 10 || seen[int'(X_NORES)] < 10) begin
      fail("random traffic reached too few outcomes");
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_rx_accept");
    end else begin
      $display("TEST FAILED tb_rx_accept: %0d errors", errors);
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [22:0] control_bits;

  assign control_bits = {
      hdr0.valid,
      hdr0.ready,
      hdr1.valid,
      hdr1.ready,
      lookup.req_valid,
      lookup.ready,
      lookup.rsp_valid,
      ack0.valid,
      ack0.ready,
      ack1.valid,
      ack1.ready,
      op.valid,
      op.ready,
      rsp.valid,
      slot.alloc_valid,
      slot.alloc_ready,
      slot.free_valid,
      rd_open.valid,
      acc_evt.evt.valid,
      tbl_evt.evt.valid,
      acc_check.fatal,
      tbl_check.fatal,
      prog.rd_valid
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
