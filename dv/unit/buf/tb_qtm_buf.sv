// Shared buffer testbench

`define QTM_BUF_MACRO(b, col, kind) \
  u_dut.g_bank[b].u_bank.u_ram.g_macros.g_row[0].g_col[col].u_tile.kind.u_macro.mem

module tb_qtm_buf;

  import qtm_pkg::*;

  localparam int unsigned NumClients = 7;
  localparam int unsigned NumFreePorts = 6;
  localparam int unsigned NumAllocPorts = 3;
  localparam int unsigned NumWords = NumSlots * WordsPerSlot;
  localparam int unsigned WatchdogCycles = 200000;
  localparam real TargetRate = 3.6;
  // The ports that write (comparators, receivers); every port may read
  localparam logic [NumClients-1:0] Writers = 7'b010_0111;
  localparam logic [NumClients-1:0] Readers = 7'b111_1111;

  typedef enum int {
    RSP_CLEAN,
    RSP_CORRECTED,
    RSP_UNCORRECTABLE
  } rsp_kind_e;

  typedef struct {
    logic [MemDataWidth-1:0] data;
    int unsigned due;
    rsp_kind_e kind;
  } rsp_t;

  typedef struct {
    logic write;
    logic [BufAddrWidth-1:0] addr;
    logic [MemDataWidth-1:0] data;
    logic bad_parity;
  } op_t;

  typedef enum int {
    ADDR_UNIFORM,
    ADDR_HOT_BANKS,
    ADDR_ONE_SLOT
  } addr_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic halt = 1'b0;

  qtm_buf_if bus[NumClients] ();
  qtm_slot_if slot[NumFreePorts] ();
  qtm_evt_if evt ();
  qtm_check_if #(.Rails(2)) check ();

  virtual qtm_buf_if vbus[NumClients];
  virtual qtm_slot_if vslot[NumFreePorts];

  always #5 clk = ~clk;

  qtm_buf u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .halt_i   (halt),
      .port_cmp0(bus[0]),
      .port_cmp1(bus[1]),
      .port_cmp2(bus[2]),
      .port_tx0 (bus[3]),
      .port_tx1 (bus[4]),
      .port_rx  (bus[5]),
      .port_repl(bus[6]),
      .slot_rx  (slot[0]),
      .slot_acc (slot[1]),
      .slot_repl(slot[2]),
      .slot_tx0 (slot[3]),
      .slot_tx1 (slot[4]),
      .slot_cmp (slot[5]),
      .lend_i   (1'b0),
      .lend_slot_i('0),
      .lend_back_o(),
      .slot_short_o(),
      .evt      (evt),
      .check    (check)
  );

  // Test state
  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic [MemDataWidth-1:0] model[NumWords];
  bit written[NumWords];
  rsp_kind_e ecc_state[NumWords];
  rsp_t expected[NumClients][$];
  op_t directed[NumClients][$];
  bit pending[NumClients];
  op_t current[NumClients];
  int unsigned handshakes = 0;
  int unsigned reads_checked = 0;
  int unsigned conflicts = 0;
  int unsigned evt_count[32];
  evt_t last_evt[32];
  int unsigned fatal_seen = 0;
  bit fatal_allowed = 1'b0;
  bit events_allowed = 1'b0;
  bit fault_move = 1'b0;
  bit fault_moved = 1'b0;

  // Traffic settings
  bit traffic = 1'b0;
  int unsigned req_percent = 60;
  int unsigned write_percent = 50;
  addr_mode_e addr_mode = ADDR_UNIFORM;

  // Bind the virtual handles before any process uses them
  initial begin
    vbus[0] = bus[0];
    vbus[1] = bus[1];
    vbus[2] = bus[2];
    vbus[3] = bus[3];
    vbus[4] = bus[4];
    vbus[5] = bus[5];
    vbus[6] = bus[6];
    vslot[0] = slot[0];
    vslot[1] = slot[1];
    vslot[2] = slot[2];
    vslot[3] = slot[3];
    vslot[4] = slot[4];
    vslot[5] = slot[5];
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED tb_qtm_buf");
      $finish;
    end
  end

  function automatic logic [MemDataWidth-1:0] random_word();
    logic [MemDataWidth-1:0] value;
    for (int i = 0; i < MemDataWidth / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [BufAddrWidth-1:0] random_addr();
    case (addr_mode)
      ADDR_HOT_BANKS:
      return {BufAddrWidth'($urandom) >> SlotWidth, $urandom_range(1) ? 3'd1 : 3'd6};
      ADDR_ONE_SLOT: return {5'd17, 4'($urandom)};
      default: return BufAddrWidth'($urandom);
    endcase
  endfunction

  // Check handshakes and responses, then drive the next requests
  always @(posedge clk) begin
    int bank_requests[NumBanks];
    int bank_grants[NumBanks];
    foreach (bank_requests[b]) begin
      bank_requests[b] = 0;
      bank_grants[b]   = 0;
    end

    for (int c = 0; c < NumClients; c++) begin
      // Responses
      // Responses are ignored while the clients are in reset
      if (vbus[c].rsp_valid && rst_n) begin
        if (expected[c].size() == 0) begin
          $error("cycle %0d: client %0d response without a read", cycle, c);
          errors++;
        end else begin
          automatic rsp_t want = expected[c].pop_front();
          if (cycle != want.due ||
              vbus[c].rsp_corrected !== (want.kind == RSP_CORRECTED) ||
              vbus[c].rsp_uncorrectable !== (want.kind == RSP_UNCORRECTABLE) ||
              (want.kind != RSP_UNCORRECTABLE && vbus[c].rsp_rdata !== want.data) ||
              vbus[c].rsp_rpar !== byte_parity256(vbus[c].rsp_rdata)) begin
            $error("cycle %0d: client %0d response (due %0d) corrected %b uncorrectable %b, kind %0d%s",
                   cycle, c, want.due, vbus[c].rsp_corrected, vbus[c].rsp_uncorrectable,
                   want.kind, (vbus[c].rsp_rdata !== want.data) ? ", data differs" : "");
            errors++;
          end
          if (want.kind == RSP_UNCORRECTABLE && !check.fatal) begin
            $error("cycle %0d: uncorrectable response without fatal", cycle);
            errors++;
          end
          reads_checked++;
        end
      end

      // Requests and handshakes
      if (vbus[c].req_valid && rst_n && !halt) begin
        bank_requests[vbus[c].req_addr[2:0]]++;
      end
      if (vbus[c].req_valid && vbus[c].req_ready) begin
        if (!rst_n || halt) begin
          $error("cycle %0d: client %0d granted in reset or halt", cycle, c);
          errors++;
        end
        bank_grants[vbus[c].req_addr[2:0]]++;
        handshakes++;
        if (vbus[c].req_write) begin
          model[vbus[c].req_addr] = vbus[c].req_wdata;
          written[vbus[c].req_addr] = 1'b1;
          ecc_state[vbus[c].req_addr] = RSP_CLEAN;
        end else begin
          rsp_t item;
          item.data = model[vbus[c].req_addr];
          item.due  = cycle + BufReadLatency;
          item.kind = ecc_state[vbus[c].req_addr];
          expected[c].push_back(item);
        end
        pending[c] = 1'b0;
      end
    end

    // No bank may idle while a client asks for it
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_grants[b] != ((bank_requests[b] != 0) ? 1 : 0)) begin
        $error("cycle %0d: bank %0d had %0d requests and %0d grants", cycle, b,
               bank_requests[b], bank_grants[b]);
        errors++;
      end
      if (bank_requests[b] > 1) conflicts++;
    end

    // Drop responses lost to reset
    if (!rst_n) begin
      for (int c = 0; c < NumClients; c++) expected[c].delete();
    end

    // Events and fatal
    if (rst_n && evt.evt.valid) begin
      evt_count[evt.evt.code]++;
      last_evt[evt.evt.code] = evt.evt;
      if (!events_allowed) begin
        $error("cycle %0d: unexpected event %0d info %06x", cycle, evt.evt.code, evt.evt.info);
        errors++;
      end
    end
    if (rst_n && check.fatal) begin
      fatal_seen++;
      if (!fatal_allowed) begin
        $error("cycle %0d: unexpected fatal", cycle);
        errors++;
      end
    end
    if (rst_n && check.rails[0] != 2'b01 && check.rails[0] != 2'b10) begin
      $error("cycle %0d: rails %b not a good code", cycle, check.rails);
      errors++;
    end

    // Move one waiting request to another word of its bank
    if (fault_move && !fault_moved) begin
      for (int c = 0; c < NumClients; c++) begin
        if (!fault_moved && pending[c] && vbus[c].req_valid && !vbus[c].req_ready) begin
          current[c].addr = current[c].addr + BufAddrWidth'(NumBanks);
          fault_moved = 1'b1;
          $display("cycle %0d: client %0d moves its waiting request to word %0d", cycle, c,
                   current[c].addr);
        end
      end
    end

    // Next requests
    for (int c = 0; c < NumClients; c++) begin
      if (!pending[c]) begin
        if (directed[c].size() != 0) begin
          current[c] = directed[c].pop_front();
          pending[c] = 1'b1;
        end else if (traffic && $urandom_range(99) < req_percent) begin
          current[c].write = Writers[c] && (!Readers[c] || $urandom_range(99) < write_percent);
          current[c].addr = random_addr();
          current[c].data = random_word();
          current[c].bad_parity = 1'b0;
          pending[c] = 1'b1;
        end
      end
      vbus[c].req_valid <= pending[c];
      vbus[c].req_write <= current[c].write;
      vbus[c].req_addr  <= current[c].addr;
      vbus[c].req_wdata <= current[c].data;
      vbus[c].req_wpar  <= byte_parity256(current[c].data) ^ (current[c].bad_parity ? 32'h4 : 32'h0);
    end
  end

  // Wait until every client is idle and every read has returned
  task automatic drain();
    bit busy;
    traffic = 1'b0;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int c = 0; c < NumClients; c++) begin
        if (pending[c] || directed[c].size() != 0 || expected[c].size() != 0) busy = 1'b1;
      end
    end while (busy);
    repeat (5) @(posedge clk);
  endtask

  // Pick a port that writes or one that reads
  function automatic int random_client(input logic [NumClients-1:0] role);
    int client;
    do client = $urandom_range(NumClients - 1); while (!role[client]);
    return client;
  endfunction

  task automatic access(input int client, input logic write, input logic [BufAddrWidth-1:0] addr,
                        input logic [MemDataWidth-1:0] data, input bit bad_parity);
    op_t op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.bad_parity = bad_parity;
    directed[client].push_back(op);
  endtask

  // Flip one stored bit of a word in the behavioral macros; bits 256 and up are check bits
  task automatic flip_bit(input logic [BufAddrWidth-1:0] addr, input int unsigned bit_index);
    logic [5:0] row;
    row = addr[8:3];
    if (bit_index < MemDataWidth) begin
      case (addr[2:0])
        0: `QTM_BUF_MACRO(0, 0, g_64x256)[row][bit_index] ^= 1'b1;
        1: `QTM_BUF_MACRO(1, 0, g_64x256)[row][bit_index] ^= 1'b1;
        2: `QTM_BUF_MACRO(2, 0, g_64x256)[row][bit_index] ^= 1'b1;
        3: `QTM_BUF_MACRO(3, 0, g_64x256)[row][bit_index] ^= 1'b1;
        4: `QTM_BUF_MACRO(4, 0, g_64x256)[row][bit_index] ^= 1'b1;
        5: `QTM_BUF_MACRO(5, 0, g_64x256)[row][bit_index] ^= 1'b1;
        6: `QTM_BUF_MACRO(6, 0, g_64x256)[row][bit_index] ^= 1'b1;
        default: `QTM_BUF_MACRO(7, 0, g_64x256)[row][bit_index] ^= 1'b1;
      endcase
    end else begin
      case (addr[2:0])
        0: `QTM_BUF_MACRO(0, 1, g_64x21)[row][bit_index-MemDataWidth] ^= 1'b1;
        1: `QTM_BUF_MACRO(1, 1, g_64x21)[row][bit_index-MemDataWidth] ^= 1'b1;
        2: `QTM_BUF_MACRO(2, 1, g_64x21)[row][bit_index-MemDataWidth] ^= 1'b1;
        3: `QTM_BUF_MACRO(3, 1, g_64x21)[row][bit_index-MemDataWidth] ^= 1'b1;
        4: `QTM_BUF_MACRO(4, 1, g_64x21)[row][bit_index-MemDataWidth] ^= 1'b1;
        5: `QTM_BUF_MACRO(5, 1, g_64x21)[row][bit_index-MemDataWidth] ^= 1'b1;
        6: `QTM_BUF_MACRO(6, 1, g_64x21)[row][bit_index-MemDataWidth] ^= 1'b1;
        default: `QTM_BUF_MACRO(7, 1, g_64x21)[row][bit_index-MemDataWidth] ^= 1'b1;
      endcase
    end
  endtask

  // Copy a whole stored word to another row of the same bank, as a stuck address line would
  task automatic copy_row(input logic [BufAddrWidth-1:0] from, input logic [BufAddrWidth-1:0] to);
    case (from[2:0])
      0: begin
        `QTM_BUF_MACRO(0, 0, g_64x256)[to[8:3]] = `QTM_BUF_MACRO(0, 0, g_64x256)[from[8:3]];
        `QTM_BUF_MACRO(0, 1, g_64x21)[to[8:3]] = `QTM_BUF_MACRO(0, 1, g_64x21)[from[8:3]];
      end
      3: begin
        `QTM_BUF_MACRO(3, 0, g_64x256)[to[8:3]] = `QTM_BUF_MACRO(3, 0, g_64x256)[from[8:3]];
        `QTM_BUF_MACRO(3, 1, g_64x21)[to[8:3]] = `QTM_BUF_MACRO(3, 1, g_64x21)[from[8:3]];
      end
      default: begin
        `QTM_BUF_MACRO(5, 0, g_64x256)[to[8:3]] = `QTM_BUF_MACRO(5, 0, g_64x256)[from[8:3]];
        `QTM_BUF_MACRO(5, 1, g_64x21)[to[8:3]] = `QTM_BUF_MACRO(5, 1, g_64x21)[from[8:3]];
      end
    endcase
  endtask

  task automatic check_event(input evt_code_e code, input int unsigned prior,
                             input logic [BufAddrWidth-1:0] addr, input int client);
    if (evt_count[code] != prior + 1 || last_evt[code].info[8:0] != addr ||
        last_evt[code].info[11:9] != 3'(client)) begin
      $error("event %0d: %0d seen (expected %0d), info %06x, expected address %0d client %0d",
             code, evt_count[code], prior + 1, last_evt[code].info, addr, client);
      errors++;
    end
  endtask

  // Buffer phases
  task automatic run_traffic(input string name, input int unsigned cycles);
    int unsigned start = handshakes;
    int unsigned start_reads = reads_checked;
    traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    drain();
    $display("tb_qtm_buf: %s: %0d accesses, %0d reads checked, %0d bank conflicts so far", name,
             handshakes - start, reads_checked - start_reads, conflicts);
  endtask

  task automatic fill_buffer();
    for (int a = 0; a < NumWords; a++) begin
      access(random_client(Writers), 1'b1, BufAddrWidth'(a), random_word(), 1'b0);
    end
    drain();
  endtask

  task automatic ecc_phase();
    logic [BufAddrWidth-1:0] addr;
    logic [BufAddrWidth-1:0] other;
    int client;
    int unsigned prior;
    int unsigned first_bit;
    int unsigned second_bit;
    events_allowed = 1'b1;

    $display("tb_qtm_buf: single-bit errors in data and check bits");
    for (int n = 0; n < 64; n++) begin
      addr = BufAddrWidth'($urandom);
      client = random_client(Readers);
      first_bit = (n < 16) ? MemDataWidth + (n % BufCheckWidth) : $urandom_range(MemDataWidth - 1);
      flip_bit(addr, first_bit);
      ecc_state[addr] = RSP_CORRECTED;
      prior = evt_count[EVT_ECC_CORRECTED];
      access(client, 1'b0, addr, '0, 1'b0);
      drain();
      check_event(EVT_ECC_CORRECTED, prior, addr, client);
      // Rewrite the word to clear the flipped bit
      access(random_client(Writers), 1'b1, addr, random_word(), 1'b0);
      drain();
    end

    $display("tb_qtm_buf: double-bit errors");
    fatal_allowed = 1'b1;
    for (int n = 0; n < 32; n++) begin
      addr = BufAddrWidth'($urandom);
      client = random_client(Readers);
      first_bit = $urandom_range(MemDataWidth + BufCheckWidth - 1);
      do second_bit = $urandom_range(MemDataWidth + BufCheckWidth - 1);
      while (second_bit == first_bit);
      flip_bit(addr, first_bit);
      flip_bit(addr, second_bit);
      ecc_state[addr] = RSP_UNCORRECTABLE;
      prior = evt_count[EVT_ECC_FATAL];
      fatal_seen = 0;
      access(client, 1'b0, addr, '0, 1'b0);
      drain();
      check_event(EVT_ECC_FATAL, prior, addr, client);
      if (fatal_seen != 1) begin
        $error("double-bit error at %0d: fatal seen %0d times", addr, fatal_seen);
        errors++;
      end
      access(random_client(Writers), 1'b1, addr, random_word(), 1'b0);
      drain();
    end

    $display("tb_qtm_buf: words stored in the wrong row");
    for (int n = 0; n < 16; n++) begin
      addr = {6'($urandom), (n % 2 == 0) ? 3'd3 : 3'd5};
      do other = {6'($urandom), addr[2:0]}; while (other == addr);
      copy_row(other, addr);
      ecc_state[addr] = RSP_UNCORRECTABLE;
      client = random_client(Readers);
      prior = evt_count[EVT_ECC_FATAL];
      access(client, 1'b0, addr, '0, 1'b0);
      drain();
      check_event(EVT_ECC_FATAL, prior, addr, client);
      access(random_client(Writers), 1'b1, addr, random_word(), 1'b0);
      drain();
    end

    $display("tb_qtm_buf: write data with a parity error");
    for (int n = 0; n < 8; n++) begin
      addr = BufAddrWidth'($urandom);
      client = random_client(Writers);
      prior = evt_count[EVT_PARITY_FATAL];
      fatal_seen = 0;
      access(client, 1'b1, addr, random_word(), 1'b1);
      drain();
      check_event(EVT_PARITY_FATAL, prior, addr, client);
      if (fatal_seen != 1) begin
        $error("write parity error at %0d: fatal seen %0d times", addr, fatal_seen);
        errors++;
      end
      access(random_client(Writers), 1'b1, addr, random_word(), 1'b0);
      drain();
    end
    fatal_allowed  = 1'b0;
    events_allowed = 1'b0;
  endtask

  task automatic throughput_phase();
    int unsigned start;
    real rate;
    req_percent = 100;
    write_percent = 30;
    addr_mode = ADDR_UNIFORM;
    traffic = 1'b1;
    repeat (20) @(posedge clk);
    start = handshakes;
    repeat (2000) @(posedge clk);
    rate = real'(handshakes - start) / 2000.0;
    drain();
    $display("tb_qtm_buf: saturated, %0.2f accesses per cycle over 2000 cycles (need %0.1f)", rate,
             TargetRate);
    if (rate < TargetRate) begin
      $error("throughput %0.2f below %0.1f", rate, TargetRate);
      errors++;
    end
  endtask

  // Allocator phases: slot ports 0 (receive), 1 (acceptance) and 5 (comparator) allocate
  int unsigned alloc_port[NumAllocPorts] = '{0, 1, 5};
  bit held[NumSlots];
  int unsigned taken = 0;
  int unsigned taken_by[NumAllocPorts];
  bit offer_pending[NumAllocPorts];
  logic [SlotWidth-1:0] offer_last[NumAllocPorts];

  function automatic bit is_alloc_port(input int unsigned p);
    foreach (alloc_port[a]) if (alloc_port[a] == p) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (held[s]) held[s] = 1'b0;
      foreach (offer_pending[a]) offer_pending[a] = 1'b0;
    end else begin
      for (int a = 0; a < NumAllocPorts; a++) begin
        int unsigned p;
        // Assign apart from the declaration, which a static block initializes only once
        p = alloc_port[a];
        // An offer stays until taken, unless the buffer halts. Receive staging and the
        // comparator are offered a slot only while they ask, so theirs may go.
        if (offer_pending[a] && !halt && (p == 1) &&
            (vslot[p].alloc_valid !== 1'b1 || vslot[p].alloc_slot !== offer_last[a])) begin
          $error("cycle %0d: port %0d withdrew its offer of slot %0d", cycle, p, offer_last[a]);
          errors++;
        end
        offer_pending[a] = vslot[p].alloc_valid && !vslot[p].alloc_ready;
        offer_last[a] = vslot[p].alloc_slot;
        if (vslot[p].alloc_valid && vslot[p].alloc_ready) begin
          if (held[vslot[p].alloc_slot]) begin
            $error("cycle %0d: slot %0d allocated twice", cycle, vslot[p].alloc_slot);
            errors++;
          end
          held[vslot[p].alloc_slot] = 1'b1;
          taken++;
          taken_by[a]++;
        end
      end
      for (int p = 0; p < NumFreePorts; p++) begin
        if (vslot[p].free_valid) held[vslot[p].free_slot] = 1'b0;
      end
    end
    for (int p = 0; p < NumFreePorts; p++) begin
      if (!is_alloc_port(p) && vslot[p].alloc_valid !== 1'b0) begin
        $error("cycle %0d: free-only port %0d offers a slot", cycle, p);
        errors++;
      end
    end
  end

  // Drive a time step after the edge, so the design samples the frees at the next edge
  task automatic free_slots(input int unsigned slots[$], input int unsigned ports[$]);
    #1;
    for (int i = 0; i < slots.size(); i++) begin
      held[slots[i]] = 1'b0;
      vslot[ports[i]].free_valid = 1'b1;
      vslot[ports[i]].free_slot  = SlotWidth'(slots[i]);
    end
    @(posedge clk);
    #1;
    for (int p = 0; p < NumFreePorts; p++) vslot[p].free_valid = 1'b0;
  endtask

  function automatic int unsigned count_held();
    int unsigned count = 0;
    foreach (held[s]) count += held[s];
    return count;
  endfunction

  function automatic bit any_offer();
    foreach (alloc_port[a]) if (vslot[alloc_port[a]].alloc_valid !== 1'b0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic set_ready(input bit [NumAllocPorts-1:0] ready);
    for (int a = 0; a < NumAllocPorts; a++) vslot[alloc_port[a]].alloc_ready = ready[a];
  endtask

  // Take slots on the given allocation ports until count more are held
  task automatic take_slots(input int unsigned count, input bit [NumAllocPorts-1:0] ports = '1);
    int unsigned start = taken;
    int unsigned waited = 0;
    #1;
    set_ready(ports);
    while (taken < start + count && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    #1;
    set_ready('0);
    @(posedge clk);
  endtask

  task automatic alloc_phase();
    int unsigned slots[$];
    int unsigned ports[$];
    int unsigned prior;
    int unsigned taken_start[NumAllocPorts];

    $display("tb_qtm_buf: allocate all %0d slots on three ports", NumSlots);
    take_slots(NumSlots);
    repeat (3) @(posedge clk);
    if (count_held() != NumSlots || any_offer()) begin
      $error("after exhaustion %0d slots held, offer %b", count_held(), any_offer());
      errors++;
    end

    $display("tb_qtm_buf: six frees in one cycle");
    slots = '{3, 17, 30, 8, 21, 12};
    ports = '{0, 1, 2, 3, 4, 5};
    free_slots(slots, ports);
    repeat (4) @(posedge clk);
    if (count_held() != NumSlots - 6) begin
      $error("after six frees %0d held", count_held());
      errors++;
    end
    // Receive staging gets only spare slots, and is asked for them back when few are free
    $display("tb_qtm_buf: receive staging offered only spare slots");
    take_slots(4, 3'b001);
    repeat (4) @(posedge clk);
    if (count_held() != NumSlots - 6 || vslot[0].alloc_valid !== 1'b0) begin
      $error("receive port took %0d of six free slots", NumSlots - 6 - count_held());
      errors++;
    end
    if (u_dut.slot_short_o !== 1'b0) begin
      $error("short raised with six slots free");
      errors++;
    end
    take_slots(3, 3'b010);
    repeat (4) @(posedge clk);
    if (u_dut.slot_short_o !== 1'b1) begin
      $error("short not raised with %0d slots free", NumSlots - count_held());
      errors++;
    end
    take_slots(3, 3'b010);
    repeat (4) @(posedge clk);
    if (count_held() != NumSlots || any_offer()) begin
      $error("acceptance did not get every slot: %0d held", count_held());
      errors++;
    end

    // A waiting replay gets the freed slots ahead of acceptance
    $display("tb_qtm_buf: replays served ahead of acceptance");
    foreach (taken_start[a]) taken_start[a] = taken_by[a];
    #1;
    set_ready(3'b110);
    free_slots('{4, 9}, '{1, 2});
    repeat (8) @(posedge clk);
    #1;
    set_ready('0);
    repeat (4) @(posedge clk);
    if (taken_by[2] - taken_start[2] != 2 || taken_by[1] != taken_start[1]) begin
      $error("replay took %0d and acceptance %0d of two freed slots",
             taken_by[2] - taken_start[2], taken_by[1] - taken_start[1]);
      errors++;
    end

    $display("tb_qtm_buf: random frees and allocations on three ports");
    for (int n = 0; n < 400; n++) begin
      int unsigned candidates[$];
      slots.delete();
      ports.delete();
      foreach (held[s]) if (held[s]) candidates.push_back(s);
      candidates.shuffle();
      for (int p = 0; p < NumFreePorts && p < candidates.size(); p++) begin
        if ($urandom_range(2) == 0) begin
          slots.push_back(candidates[p]);
          ports.push_back(p);
        end
      end
      #1;
      set_ready(NumAllocPorts'($urandom));
      free_slots(slots, ports);
    end
    #1;
    set_ready('0);
    repeat (2) @(posedge clk);

    $display("tb_qtm_buf: illegal frees");
    events_allowed = 1'b1;
    fatal_allowed = 1'b1;
    slots.delete();
    ports.delete();
    foreach (held[s]) if (!held[s]) slots.push_back(s);
    if (slots.size() == 0) begin
      free_slots('{5}, '{1});
      repeat (2) @(posedge clk);
      slots.push_back(5);
    end
    repeat (2) @(posedge clk);
    prior = evt_count[EVT_PARITY_FATAL];
    fatal_seen = 0;
    ports.delete();
    ports.push_back(2);
    slots = '{slots[$]};
    // Free a slot nobody holds
    held[slots[0]] = 1'b1;
    free_slots(slots, ports);
    repeat (3) @(posedge clk);
    if (fatal_seen == 0 || evt_count[EVT_PARITY_FATAL] != prior + 1 ||
        last_evt[EVT_PARITY_FATAL].info[11:9] != 3'd7) begin
      $error("free of an unallocated slot: fatal %0d, events %0d", fatal_seen,
             evt_count[EVT_PARITY_FATAL] - prior);
      errors++;
    end

    // Free one held slot from two ports in the same cycle
    take_slots(1);
    slots.delete();
    foreach (held[s]) if (held[s]) slots.push_back(s);
    slots = '{slots[0], slots[0]};
    ports = '{3, 4};
    prior = evt_count[EVT_PARITY_FATAL];
    fatal_seen = 0;
    free_slots(slots, ports);
    repeat (3) @(posedge clk);
    if (fatal_seen == 0 || evt_count[EVT_PARITY_FATAL] != prior + 1) begin
      $error("double free in one cycle not flagged");
      errors++;
    end

    $display("tb_qtm_buf: corrupt the free mask, then reset");
    prior = evt_count[EVT_PARITY_FATAL];
    fatal_seen = 0;
    u_dut.u_alloc.free_q[9] = ~u_dut.u_alloc.free_q[9];
    repeat (4) @(posedge clk);
    if (fatal_seen < 2 || evt_count[EVT_PARITY_FATAL] < prior + 2 ||
        last_evt[EVT_PARITY_FATAL].info[5] != 1'b1) begin
      $error("free mask corruption: fatal %0d, events %0d, info %06x", fatal_seen,
             evt_count[EVT_PARITY_FATAL] - prior, last_evt[EVT_PARITY_FATAL].info);
      errors++;
    end
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    repeat (4) @(posedge clk);

    // Flip the parity bit of an offer register, which leaves the offer itself in place so the
    // handshake assertions stay quiet
    for (int a = 0; a < NumAllocPorts; a++) begin
      $display("tb_qtm_buf: corrupt the offer of port %0d, then reset", alloc_port[a]);
      prior = evt_count[EVT_PARITY_FATAL];
      fatal_seen = 0;
      u_dut.u_alloc.offer_parity_q[a] = ~u_dut.u_alloc.offer_parity_q[a];
      repeat (4) @(posedge clk);
      if (fatal_seen < 2 || evt_count[EVT_PARITY_FATAL] < prior + 1 ||
          last_evt[EVT_PARITY_FATAL].info[5] != 1'b1) begin
        $error("offer corruption on port %0d: fatal %0d, events %0d", alloc_port[a], fatal_seen,
               evt_count[EVT_PARITY_FATAL] - prior);
        errors++;
      end
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      repeat (4) @(posedge clk);
    end

    fatal_seen = 0;
    take_slots(NumSlots);
    repeat (3) @(posedge clk);
    if (fatal_seen != 0 || count_held() != NumSlots) begin
      $error("after reset %0d slots taken, fatal %0d", count_held(), fatal_seen);
      errors++;
    end
    events_allowed = 1'b0;
    fatal_allowed = 1'b0;
  endtask

  // Change a request before its grant, which the port checker must catch
  task automatic inject_moved_request();
    $display("tb_qtm_buf: fault injection, a waiting write changes its address");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    fault_move = 1'b1;

    // Three writes to bank 0 at once, so that two of them wait
    access(0, 1'b1, BufAddrWidth'(8), random_word(), 1'b0);
    access(1, 1'b1, BufAddrWidth'(40), random_word(), 1'b0);
    access(2, 1'b1, BufAddrWidth'(72), random_word(), 1'b0);
    drain();

    // Read the words back from where they were written
    for (int a = 8; a <= 80; a += 8) begin
      // Track written words apart from the model, which a two-state build never leaves unknown
      if (ecc_state[a] == RSP_CLEAN && written[a]) begin
        access(3, 1'b0, BufAddrWidth'(a), '0, 1'b0);
      end
    end
    drain();
    if (!fault_moved) begin
      $error("no request waited, so none was moved");
      errors++;
    end
    if (errors == 0 && reads_checked == 3) $display("TEST PASSED tb_qtm_buf");
    else $display("TEST FAILED tb_qtm_buf: %0d errors, %0d reads checked", errors, reads_checked);
  endtask

  initial begin
    string fault;
    #1;
    for (int c = 0; c < NumClients; c++) pending[c] = 1'b0;
    foreach (evt_count[i]) evt_count[i] = 0;
    foreach (ecc_state[i]) ecc_state[i] = RSP_CLEAN;
    for (int p = 0; p < NumFreePorts; p++) begin
      vslot[p].alloc_ready = 1'b0;
      vslot[p].free_valid  = 1'b0;
      vslot[p].free_slot   = '0;
    end

    // Fault injection runs alone
    if ($value$plusargs("fault=%s", fault)) begin
      if (fault == "moved_request") inject_moved_request();
      else $display("TEST FAILED tb_qtm_buf: unknown fault %s", fault);
      $finish;
    end

    $display("tb_qtm_buf: reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    $display("tb_qtm_buf: fill all %0d words", NumWords);
    fill_buffer();

    req_percent = 60;
    run_traffic("uniform traffic", 4000);
    addr_mode = ADDR_HOT_BANKS;
    req_percent = 80;
    run_traffic("two hot banks", 3000);
    addr_mode = ADDR_ONE_SLOT;
    run_traffic("one slot", 2000);

    addr_mode = ADDR_UNIFORM;
    req_percent = 70;
    $display("tb_qtm_buf: reset in mid-traffic");
    traffic = 1'b1;
    repeat (500) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_traffic("traffic after reset", 1000);

    $display("tb_qtm_buf: halt in mid-traffic");
    traffic = 1'b1;
    repeat (300) @(posedge clk);
    halt <= 1'b1;
    repeat (20) @(posedge clk);
    halt <= 1'b0;
    run_traffic("traffic after halt", 500);

    throughput_phase();
    ecc_phase();
    run_traffic("traffic after errors", 1000);
    alloc_phase();

    repeat (5) @(posedge clk);
    if (errors == 0 && reads_checked > 5000) begin
      $display("tb_qtm_buf: %0d accesses, %0d reads checked, %0d conflicts, %0d slots taken",
               handshakes, reads_checked, conflicts, taken);
      $display("TEST PASSED tb_qtm_buf");
    end else begin
      $error("%0d errors, %0d reads checked", errors, reads_checked);
      $display("TEST FAILED tb_qtm_buf");
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [41:0] control_bits;

  assign control_bits = {
      bus[0].req_valid,
      bus[0].req_ready,
      bus[0].rsp_valid,
      bus[1].req_valid,
      bus[1].req_ready,
      bus[1].rsp_valid,
      bus[2].req_valid,
      bus[2].req_ready,
      bus[2].rsp_valid,
      bus[3].req_valid,
      bus[3].req_ready,
      bus[3].rsp_valid,
      bus[4].req_valid,
      bus[4].req_ready,
      bus[4].rsp_valid,
      bus[5].req_valid,
      bus[5].req_ready,
      bus[5].rsp_valid,
      bus[6].req_valid,
      bus[6].req_ready,
      bus[6].rsp_valid,
      slot[0].alloc_valid,
      slot[0].alloc_ready,
      slot[0].free_valid,
      slot[1].alloc_valid,
      slot[1].alloc_ready,
      slot[1].free_valid,
      slot[2].alloc_valid,
      slot[2].alloc_ready,
      slot[2].free_valid,
      slot[3].alloc_valid,
      slot[3].alloc_ready,
      slot[3].free_valid,
      slot[4].alloc_valid,
      slot[4].alloc_ready,
      slot[4].free_valid,
      slot[5].alloc_valid,
      slot[5].alloc_ready,
      slot[5].free_valid,
      evt.evt.valid,
      check.fatal,
      halt
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      $error("unknown valid, ready, flag or halt: %b", control_bits);
      errors++;
    end
  end
endmodule
