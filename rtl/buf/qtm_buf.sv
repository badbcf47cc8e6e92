// Shared packet buffer

module qtm_buf
  import qtm_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              halt_i,
           qtm_buf_if.server                  port_cmp0,
           qtm_buf_if.server                  port_cmp1,
           qtm_buf_if.server                  port_cmp2,
           qtm_buf_if.server                  port_tx0,
           qtm_buf_if.server                  port_tx1,
           qtm_buf_if.server                  port_rx,
           qtm_buf_if.server                  port_repl,
           qtm_slot_if.server                 slot_rx,
           qtm_slot_if.server                 slot_acc,
           qtm_slot_if.server                 slot_repl,
           qtm_slot_if.server                 slot_tx0,
           qtm_slot_if.server                 slot_tx1,
           qtm_slot_if.server                 slot_cmp,
    input  logic                              lend_i,
    input  logic              [SlotWidth-1:0] lend_slot_i,
    output logic                              lend_back_o,
    output logic                              slot_short_o,
           qtm_evt_if.src                     evt,
           qtm_check_if.src                   check
);

  localparam int unsigned NumClients = 7;
  localparam int unsigned ClientWidth = $clog2(NumClients);
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned NumAlloc = 3;
  localparam int unsigned NumFree = 6;
  localparam int unsigned CountWidth = 4;
  localparam logic [ClientWidth-1:0] AllocClient = '1;
  localparam int unsigned CmpClients = NumSlices;
  localparam logic [NumClients-1:0] DrainClients = 7'b001_1000;
  localparam logic [NumClients-1:0] WriteClients = 7'b010_0111;
  localparam int unsigned RxClient = 5;
  localparam int unsigned ReplClient = 6;

  typedef struct packed {
    logic read;
    logic [BankWidth-1:0] bank;
  } rsp_route_t;

  // Client requests
  logic [NumClients-1:0] req_valid;
  logic [NumClients-1:0] req_ready;
  logic [NumClients-1:0] req_write;
  logic [NumClients-1:0][BufAddrWidth-1:0] req_addr;
  logic [NumClients-1:0][MemDataWidth-1:0] req_wdata;
  logic [NumClients-1:0][MemStrbWidth-1:0] req_wpar;
  logic [NumClients-1:0][BufCheckWidth-1:0] req_check;
  logic [NumClients-1:0] rsp_valid;
  logic [NumClients-1:0][MemDataWidth-1:0] rsp_rdata;
  logic [NumClients-1:0][MemStrbWidth-1:0] rsp_rpar;
  logic [NumClients-1:0] rsp_corrected;
  logic [NumClients-1:0] rsp_uncorrectable;

  // Bank side
  logic accept;
  logic [NumBanks-1:0][NumClients-1:0] bank_req;
  logic [NumBanks-1:0][NumClients-1:0] bank_gnt;
  logic [NumBanks-1:0] bank_valid;
  logic [NumBanks-1:0] bank_write;
  logic [NumBanks-1:0][BufAddrWidth-1:0] bank_addr;
  logic [NumBanks-1:0][MemDataWidth-1:0] bank_wdata;
  logic [NumBanks-1:0][MemStrbWidth-1:0] bank_wpar;
  logic [NumBanks-1:0][BufCheckWidth-1:0] bank_check;
  logic [NumBanks-1:0] bank_rsp_valid;
  logic [NumBanks-1:0][MemDataWidth-1:0] bank_rdata;
  logic [NumBanks-1:0] bank_corrected;
  logic [NumBanks-1:0] bank_uncorrectable;
  logic [NumBanks-1:0][BufAddrWidth-1:0] bank_rsp_addr;
  logic [NumBanks-1:0] bank_wpar_err;
  logic [NumBanks-1:0][BufAddrWidth-1:0] bank_wpar_addr;

  // Owner of each bank access, for error reports
  logic [NumBanks-1:0][BufReadLatency-1:0][ClientWidth-1:0] bank_owner_q;
  rsp_route_t [NumClients-1:0][BufReadLatency-1:0] route_q;

  // Allocator
  logic alloc_fatal;
  logic alloc_fatal_parity;
  logic [SlotWidth-1:0] alloc_fatal_slot;
  logic [NumFree-1:0] free_valid;
  logic [NumFree-1:0][SlotWidth-1:0] free_slot;

  // Unpack the client ports
  assign req_valid = {
    port_repl.req_valid,
    port_rx.req_valid,
    port_tx1.req_valid,
    port_tx0.req_valid,
    port_cmp2.req_valid,
    port_cmp1.req_valid,
    port_cmp0.req_valid
  };
  assign req_write = {
    port_repl.req_write,
    port_rx.req_write,
    port_tx1.req_write,
    port_tx0.req_write,
    port_cmp2.req_write,
    port_cmp1.req_write,
    port_cmp0.req_write
  };
  assign req_addr = {
    port_repl.req_addr,
    port_rx.req_addr,
    port_tx1.req_addr,
    port_tx0.req_addr,
    port_cmp2.req_addr,
    port_cmp1.req_addr,
    port_cmp0.req_addr
  };
  assign req_wdata = {
    port_repl.req_wdata,
    port_rx.req_wdata,
    port_tx1.req_wdata,
    port_tx0.req_wdata,
    port_cmp2.req_wdata,
    port_cmp1.req_wdata,
    port_cmp0.req_wdata
  };
  assign req_wpar = {
    port_repl.req_wpar,
    port_rx.req_wpar,
    port_tx1.req_wpar,
    port_tx0.req_wpar,
    port_cmp2.req_wpar,
    port_cmp1.req_wpar,
    port_cmp0.req_wpar
  };

  assign port_cmp0.req_ready = req_ready[0];
  assign port_cmp1.req_ready = req_ready[1];
  assign port_cmp2.req_ready = req_ready[2];
  assign port_tx0.req_ready = req_ready[3];
  assign port_tx1.req_ready = req_ready[4];
  assign port_rx.req_ready = req_ready[5];
  assign port_repl.req_ready = req_ready[6];

  assign port_cmp0.rsp_valid = rsp_valid[0];
  assign port_cmp1.rsp_valid = rsp_valid[1];
  assign port_cmp2.rsp_valid = rsp_valid[2];
  assign port_tx0.rsp_valid = rsp_valid[3];
  assign port_tx1.rsp_valid = rsp_valid[4];
  assign port_rx.rsp_valid = rsp_valid[5];
  assign port_repl.rsp_valid = rsp_valid[6];

  assign port_cmp0.rsp_rdata = rsp_rdata[0];
  assign port_cmp1.rsp_rdata = rsp_rdata[1];
  assign port_cmp2.rsp_rdata = rsp_rdata[2];
  assign port_tx0.rsp_rdata = rsp_rdata[3];
  assign port_tx1.rsp_rdata = rsp_rdata[4];
  assign port_rx.rsp_rdata = rsp_rdata[5];
  assign port_repl.rsp_rdata = rsp_rdata[6];

  assign port_cmp0.rsp_rpar = rsp_rpar[0];
  assign port_cmp1.rsp_rpar = rsp_rpar[1];
  assign port_cmp2.rsp_rpar = rsp_rpar[2];
  assign port_tx0.rsp_rpar = rsp_rpar[3];
  assign port_tx1.rsp_rpar = rsp_rpar[4];
  assign port_rx.rsp_rpar = rsp_rpar[5];
  assign port_repl.rsp_rpar = rsp_rpar[6];

  assign port_cmp0.rsp_corrected = rsp_corrected[0];
  assign port_cmp1.rsp_corrected = rsp_corrected[1];
  assign port_cmp2.rsp_corrected = rsp_corrected[2];
  assign port_tx0.rsp_corrected = rsp_corrected[3];
  assign port_tx1.rsp_corrected = rsp_corrected[4];
  assign port_rx.rsp_corrected = rsp_corrected[5];
  assign port_repl.rsp_corrected = rsp_corrected[6];

  assign port_cmp0.rsp_uncorrectable = rsp_uncorrectable[0];
  assign port_cmp1.rsp_uncorrectable = rsp_uncorrectable[1];
  assign port_cmp2.rsp_uncorrectable = rsp_uncorrectable[2];
  assign port_tx0.rsp_uncorrectable = rsp_uncorrectable[3];
  assign port_tx1.rsp_uncorrectable = rsp_uncorrectable[4];
  assign port_rx.rsp_uncorrectable = rsp_uncorrectable[5];
  assign port_repl.rsp_uncorrectable = rsp_uncorrectable[6];

  // Grant nothing while halted or in reset
  assign accept = rst_ni && !halt_i;

  // Encode at the ports that write, with the word address folded in. Only the comparator and
  // receiver ports write, so four encoders serve the eight banks.
  for (genvar c = 0; c < NumClients; c++) begin : g_encode
    if (WriteClients[c]) begin : g_writer
      qtm_secded_enc u_enc (
          .data_i (req_wdata[c]),
          .addr_i (req_addr[c]),
          .check_o(req_check[c])
      );
    end else begin : g_reader
      assign req_check[c] = '0;
    end
  end

  // Arbitrate each bank. A drain steps aside for one cycle when a comparator port wants its bank,
  // because a refused comparator word stalls the R channel of every slice, and then competes in
  // the round robin again, so that a packet on the link does not run dry.
  //
  // Receive staging likewise steps aside for one cycle when the replicator wants its bank. A
  // replicator writer holds only as many words as the read latency covers, so every refused
  // fetch leaves an idle W beat at each slice, and with both links full of writes the writers
  // then fall behind the links. Staging absorbs the cycle in its word queues.
  logic [NumBanks-1:0][NumClients-1:0] bank_want;
  logic [NumBanks-1:0] bank_cmp;
  logic [NumBanks-1:0] bank_repl;
  logic [NumClients-1:0] refused_q;
  logic [NumClients-1:0] yield_mask;
  logic [NumClients-1:0] rx_yield_mask;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      refused_q <= req_valid & ~req_ready;
    end
  end

  assign yield_mask = DrainClients & ~refused_q;
  assign rx_yield_mask = refused_q[RxClient] ? '0 : NumClients'(1 << RxClient);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar c = 0; c < NumClients; c++) begin : g_req
      assign bank_want[b][c] = accept && req_valid[c] &&
          (req_addr[c][BankWidth-1:0] == BankWidth'(b));
    end

    assign bank_cmp[b] = |bank_want[b][CmpClients-1:0];
    assign bank_repl[b] = bank_want[b][ReplClient];
    assign bank_req[b] = bank_want[b] & ~(bank_cmp[b] ? yield_mask : '0) &
        ~(bank_repl[b] ? rx_yield_mask : '0);

    qtm_rr_arb #(
        .Num(NumClients)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (bank_req[b]),
        .advance_i(1'b1),
        .gnt_o    (bank_gnt[b])
    );

    // Select the granted request
    always_comb begin
      bank_write[b] = 1'b0;
      bank_addr[b]  = '0;
      bank_wdata[b] = '0;
      bank_wpar[b]  = '0;
      bank_check[b] = '0;
      for (int c = 0; c < NumClients; c++) begin
        bank_write[b] = bank_write[b] | (bank_gnt[b][c] & req_write[c]);
        bank_addr[b]  = bank_addr[b] | ({BufAddrWidth{bank_gnt[b][c]}} & req_addr[c]);
        bank_wdata[b] = bank_wdata[b] | ({MemDataWidth{bank_gnt[b][c]}} & req_wdata[c]);
        bank_wpar[b]  = bank_wpar[b] | ({MemStrbWidth{bank_gnt[b][c]}} & req_wpar[c]);
        bank_check[b] = bank_check[b] | ({BufCheckWidth{bank_gnt[b][c]}} & req_check[c]);
      end
    end

    assign bank_valid[b] = (bank_gnt[b] != '0);

    qtm_buf_bank #(
        .Bank(b)
    ) u_bank (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .req_valid_i        (bank_valid[b]),
        .req_write_i        (bank_write[b]),
        .req_addr_i         (bank_addr[b]),
        .req_wdata_i        (bank_wdata[b]),
        .req_wpar_i         (bank_wpar[b]),
        .req_check_i        (bank_check[b]),
        .rsp_valid_o        (bank_rsp_valid[b]),
        .rsp_rdata_o        (bank_rdata[b]),
        .rsp_corrected_o    (bank_corrected[b]),
        .rsp_uncorrectable_o(bank_uncorrectable[b]),
        .rsp_addr_o         (bank_rsp_addr[b]),
        .wpar_err_o         (bank_wpar_err[b]),
        .wpar_addr_o        (bank_wpar_addr[b])
    );

    // Remember which client owns each access
    always_ff @(posedge clk_i) begin
      bank_owner_q[b][0] <= '0;
      for (int c = 0; c < NumClients; c++) begin
        if (bank_gnt[b][c]) begin
          bank_owner_q[b][0] <= ClientWidth'(c);
        end
      end
      for (int s = 1; s < BufReadLatency; s++) begin
        bank_owner_q[b][s] <= bank_owner_q[b][s-1];
      end
    end
  end

  // Route read data back to each client
  for (genvar c = 0; c < NumClients; c++) begin : g_client
    // Take the grant from any bank, because a client is granted only in the bank of its
    // address. Selecting by the address would make an idle client's ready unknown in a
    // four-state simulation.
    always_comb begin
      req_ready[c] = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        req_ready[c] = req_ready[c] | bank_gnt[b][c];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        route_q[c] <= '0;
      end else begin
        route_q[c][0].read <= req_valid[c] && req_ready[c] && !req_write[c];
        route_q[c][0].bank <= req_addr[c][BankWidth-1:0];
        for (int s = 1; s < BufReadLatency; s++) begin
          route_q[c][s] <= route_q[c][s-1];
        end
      end
    end

    assign rsp_valid[c] = route_q[c][BufReadLatency-1].read;
    assign rsp_rdata[c] = bank_rdata[route_q[c][BufReadLatency-1].bank];
    assign rsp_corrected[c] = rsp_valid[c] && bank_corrected[route_q[c][BufReadLatency-1].bank];
    assign rsp_uncorrectable[c] = rsp_valid[c] &&
        bank_uncorrectable[route_q[c][BufReadLatency-1].bank];
    assign rsp_rpar[c] = byte_parity256(rsp_rdata[c]);
  end

  // Allocate to receive staging, acceptance and the comparator, free from every port
  logic [NumAlloc-1:0] alloc_valid;
  logic [NumAlloc-1:0] alloc_ready;
  logic [NumAlloc-1:0][SlotWidth-1:0] alloc_slot;

  assign slot_rx.alloc_valid = alloc_valid[0];
  assign slot_rx.alloc_slot = alloc_slot[0];
  assign slot_acc.alloc_valid = alloc_valid[1];
  assign slot_acc.alloc_slot = alloc_slot[1];
  assign slot_cmp.alloc_valid = alloc_valid[2];
  assign slot_cmp.alloc_slot = alloc_slot[2];
  assign alloc_ready = {slot_cmp.alloc_ready, slot_acc.alloc_ready, slot_rx.alloc_ready};

  assign slot_repl.alloc_valid = 1'b0;
  assign slot_repl.alloc_slot = '0;
  assign slot_tx0.alloc_valid = 1'b0;
  assign slot_tx0.alloc_slot = '0;
  assign slot_tx1.alloc_valid = 1'b0;
  assign slot_tx1.alloc_slot = '0;

  assign free_valid = {
    slot_cmp.free_valid,
    slot_tx1.free_valid,
    slot_tx0.free_valid,
    slot_repl.free_valid,
    slot_acc.free_valid,
    slot_rx.free_valid
  };
  assign free_slot = {
    slot_cmp.free_slot,
    slot_tx1.free_slot,
    slot_tx0.free_slot,
    slot_repl.free_slot,
    slot_acc.free_slot,
    slot_rx.free_slot
  };

  // Offer receive staging only spare slots, and the comparator only while a replay waits
  qtm_buf_alloc #(
      .NumAlloc  (NumAlloc),
      .NumFree   (NumFree),
      .OnDemand  (3'b101),
      .SparePort (0),
      .SpareSlots(6),
      .ShortSlots(3)
  ) u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .halt_i        (halt_i),
      .alloc_valid_o (alloc_valid),
      .alloc_ready_i (alloc_ready),
      .alloc_slot_o  (alloc_slot),
      .free_valid_i  (free_valid),
      .free_slot_i   (free_slot),
      .lend_i        (lend_i),
      .lend_slot_i   (lend_slot_i),
      .lend_back_o   (lend_back_o),
      .short_o       (slot_short_o),
      .fatal_o       (alloc_fatal),
      .fatal_parity_o(alloc_fatal_parity),
      .fatal_slot_o  (alloc_fatal_slot)
  );

  // Report one event a cycle: info [8:0] word address or slot, [11:9] client (7 for the
  // allocator), [15:12] how many banks reported the same code in that cycle.
  logic [CountWidth-1:0] fatal_count;
  logic [CountWidth-1:0] wpar_count;
  logic [CountWidth-1:0] corrected_count;
  logic [NumBanks-1:0] bank_fatal;
  logic [NumBanks-1:0] bank_fixed;
  evt_t evt_d;
  evt_t evt_q;

  assign bank_fatal = bank_rsp_valid & bank_uncorrectable;
  assign bank_fixed = bank_rsp_valid & bank_corrected;

  always_comb begin
    fatal_count = '0;
    wpar_count = '0;
    corrected_count = '0;
    for (int b = 0; b < NumBanks; b++) begin
      fatal_count += CountWidth'(bank_fatal[b]);
      wpar_count += CountWidth'(bank_wpar_err[b]);
      corrected_count += CountWidth'(bank_fixed[b]);
    end
  end

  always_comb begin
    evt_d = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (bank_fixed[b]) begin
        evt_d.valid = 1'b1;
        evt_d.code  = EVT_ECC_CORRECTED;
        evt_d.info  = {8'h00, corrected_count, bank_owner_q[b][BufReadLatency-1], bank_rsp_addr[b]};
      end
    end
    if (alloc_fatal) begin
      evt_d.valid = 1'b1;
      evt_d.code = EVT_PARITY_FATAL;
      evt_d.info = {
        8'h00, CountWidth'(1), AllocClient, 3'b000, alloc_fatal_parity, alloc_fatal_slot
      };
    end
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (bank_wpar_err[b]) begin
        evt_d.valid = 1'b1;
        evt_d.code  = EVT_PARITY_FATAL;
        evt_d.info  = {8'h00, wpar_count, bank_owner_q[b][1], bank_wpar_addr[b]};
      end
    end
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (bank_fatal[b]) begin
        evt_d.valid = 1'b1;
        evt_d.code  = EVT_ECC_FATAL;
        evt_d.info  = {8'h00, fatal_count, bank_owner_q[b][BufReadLatency-1], bank_rsp_addr[b]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt.evt = evt_q;

  // Raise fatal in the cycle the error reaches the client
  logic rail_phase_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rail_phase_q <= 1'b0;
    end else begin
      rail_phase_q <= !rail_phase_q;
    end
  end

  assign check.fatal = (bank_fatal != '0) || (bank_wpar_err != '0) || alloc_fatal;

  // The buffer has no duplicated logic; its rails carry an alternating good code so that the
  // checker tree above sees both values.
  assign check.rails = {check.Rails{rail_phase_q, !rail_phase_q}};

endmodule
