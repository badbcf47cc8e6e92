// Slice memory manager

module qtm_slice_mem
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic block_i,
    input logic fence_i,
    input logic timers_on_i,
    input logic [TimerWidth-1:0] write_timeout_i,
    input logic [TimerWidth-1:0] read_timeout_i,

    output logic                    mem_awvalid,
    input  logic                    mem_awready,
    output logic [  MemIdWidth-1:0] mem_awid,
    output logic [MemAddrWidth-1:0] mem_awaddr,
    output logic [             7:0] mem_awlen,
    output logic [             2:0] mem_awsize,
    output logic [             1:0] mem_awburst,
    output logic                    mem_wvalid,
    input  logic                    mem_wready,
    output logic [MemDataWidth-1:0] mem_wdata,
    output logic [MemStrbWidth-1:0] mem_wstrb,
    output logic                    mem_wlast,
    input  logic                    mem_bvalid,
    output logic                    mem_bready,
    input  logic [  MemIdWidth-1:0] mem_bid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the error bit of a response is used
    input  logic [             1:0] mem_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    mem_arvalid,
    input  logic                    mem_arready,
    output logic [  MemIdWidth-1:0] mem_arid,
    output logic [MemAddrWidth-1:0] mem_araddr,
    output logic [             7:0] mem_arlen,
    output logic [             2:0] mem_arsize,
    output logic [             1:0] mem_arburst,
    input  logic                    mem_rvalid,
    output logic                    mem_rready,
    input  logic [  MemIdWidth-1:0] mem_rid,
    input  logic [MemDataWidth-1:0] mem_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the error bit of a response is used
    input  logic [             1:0] mem_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    mem_rlast,

    input  logic                    memw_aw_valid_i,
    output logic                    memw_aw_ready_o,
    input  logic [MemAddrWidth-1:0] memw_aw_addr_i,
    input  logic [             7:0] memw_aw_len_i,
    input  logic                    memw_w_valid_i,
    output logic                    memw_w_ready_o,
    input  logic [MemDataWidth-1:0] memw_w_data_i,
    input  logic [MemStrbWidth-1:0] memw_w_strb_i,
    input  logic                    memw_w_last_i,
    output logic                    memw_b_valid_o,
    input  logic                    memw_b_ready_i,
    output logic                    memw_b_err_o,

    input  logic                    memr_ar_valid_i,
    output logic                    memr_ar_ready_o,
    input  logic [MemAddrWidth-1:0] memr_ar_addr_i,
    input  logic [             7:0] memr_ar_len_i,
    output logic                    memr_r_valid_o,
    input  logic                    memr_r_ready_i,
    output logic [MemDataWidth-1:0] memr_r_data_o,
    output logic                    memr_r_err_o,
    output logic                    memr_r_last_o,

    output logic busy_o,
    output logic write_expired_o,
    output logic read_expired_o,
    output logic write_error_o,
    output logic read_error_o,
    output logic fault_o
);

  localparam int unsigned AxLenWidth = 8;
  localparam int unsigned WritesOutstanding = 64;
  localparam int unsigned WriteCountWidth = $clog2(WritesOutstanding + 1);
  localparam int unsigned ReadCountWidth = $clog2(MemReadsOutstanding + 1);
  localparam int unsigned LenQueueDepth = 4;
  localparam logic [MemIdWidth-1:0] WriteId = MemIdWidth'(0);
  localparam logic [MemIdWidth-1:0] ReadId = MemIdWidth'(1);
  localparam logic [2:0] BeatSize = 3'($clog2(MemStrbWidth));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [WriteCountWidth-1:0] WriteLimit = WriteCountWidth'(WritesOutstanding);
  localparam logic [ReadCountWidth-1:0] ReadLimit = ReadCountWidth'(MemReadsOutstanding);

  typedef struct packed {
    logic [MemAddrWidth-1:0] addr;
    logic [AxLenWidth-1:0]   len;
  } addr_t;

  typedef struct packed {
    logic [MemDataWidth-1:0] data;
    logic [MemStrbWidth-1:0] strb;
    logic last;
  } wbeat_t;

  typedef struct packed {
    logic [MemDataWidth-1:0] data;
    logic err;
    logic last;
  } rbeat_t;

  logic skid_rst_n;
  assign skid_rst_n = rst_ni && !clear_i;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  logic [WriteCountWidth-1:0] writes_accepted_q;
  logic [WriteCountWidth-1:0] aw_sent_q;
  logic [WriteCountWidth-1:0] w_done_q;
  logic write_room;
  logic aw_accept;
  logic aw_skid_in_ready;
  logic aw_skid_out_valid;
  addr_t aw_skid_out;
  logic aw_fire;

  logic lenq_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fill level is not needed, readiness says enough
  (* maybe_unused *) logic [$clog2(LenQueueDepth+1)-1:0] lenq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lenq_out_valid;
  logic lenq_pop;
  logic [AxLenWidth-1:0] lenq_head;
  logic lenq_parity_err;

  logic w_skid_in_ready;
  logic w_skid_out_valid;
  logic w_skid_out_ready;
  wbeat_t w_skid_out;
  logic wout_valid_q;
  wbeat_t wout_q;
  logic wout_free;
  logic wout_load;
  logic [AxLenWidth-1:0] wbeat_q;
  logic w_final;
  logic w_last_fire;
  logic w_last_mismatch;

  logic b_fire;
  logic b_unexpected;
  logic b_bad;
  logic b_skid_in_ready;
  logic b_skid_out_valid;
  logic b_skid_err;

  logic aw_waiting;
  logic w_waiting;
  logic b_owed;
  logic write_progress;

  // Accept a burst while there is room, or sink it while fenced
  assign write_room = (writes_accepted_q != WriteLimit) && lenq_in_ready && aw_skid_in_ready;
  assign memw_aw_ready_o = rst_ni && !block_i && (fence_i || write_room);
  assign aw_accept = memw_aw_valid_i && memw_aw_ready_o && !fence_i;

  qtm_reg_slice #(
      .Width($bits(addr_t))
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (skid_rst_n),
      .in_valid_i (aw_accept),
      .in_ready_o (aw_skid_in_ready),
      .in_data_i  ({memw_aw_addr_i, memw_aw_len_i}),
      .out_valid_o(aw_skid_out_valid),
      .out_ready_i(mem_awready && !block_i),
      .out_data_o (aw_skid_out)
  );

  // Gate each registered valid with the reset, which the registers only see at the next edge
  assign mem_awvalid = aw_skid_out_valid && !block_i && rst_ni;
  assign mem_awid = WriteId;
  assign mem_awaddr = aw_skid_out.addr;
  assign mem_awlen = aw_skid_out.len;
  assign mem_awsize = BeatSize;
  assign mem_awburst = BurstIncr;
  assign aw_fire = mem_awvalid && mem_awready;

  // Lengths of accepted bursts whose data is not yet sent. A full queue only holds back the
  // next address, so four bursts ahead of the data are enough.
  qtm_fifo #(
      .Width(AxLenWidth),
      .Depth(LenQueueDepth)
  ) u_lenq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .in_valid_i  (aw_accept),
      .in_ready_o  (lenq_in_ready),
      .in_data_i   (memw_aw_len_i),
      .out_valid_o (lenq_out_valid),
      .out_ready_i (lenq_pop),
      .out_data_o  (lenq_head),
      .count_o     (lenq_count),
      .parity_err_o(lenq_parity_err)
  );

  assign memw_w_ready_o = rst_ni && !block_i && (fence_i || w_skid_in_ready);

  qtm_reg_slice #(
      .Width($bits(wbeat_t))
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (skid_rst_n),
      .in_valid_i (memw_w_valid_i && !fence_i && !block_i),
      .in_ready_o (w_skid_in_ready),
      .in_data_i  ({memw_w_data_i, memw_w_strb_i, memw_w_last_i}),
      .out_valid_o(w_skid_out_valid),
      .out_ready_i(w_skid_out_ready),
      .out_data_o (w_skid_out)
  );

  // Send data beats, and empty beats for owed data once fenced
  assign wout_free = !wout_valid_q || (mem_wready && !block_i);
  assign wout_load = lenq_out_valid && wout_free && (fence_i || w_skid_out_valid);
  assign w_skid_out_ready = fence_i || (lenq_out_valid && wout_free);
  assign w_final = (wbeat_q == lenq_head);
  assign lenq_pop = wout_load && w_final;

  // A beat whose last flag disagrees with its burst length is an internal fault
  assign w_last_mismatch = wout_load && !fence_i && (w_skid_out.last != w_final);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      wout_valid_q <= 1'b0;
      wbeat_q <= '0;
    end else begin
      if (wout_free) begin
        wout_valid_q <= wout_load;
      end
      if (wout_load) begin
        wbeat_q <= w_final ? '0 : wbeat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wout_load) begin
      wout_q.data <= fence_i ? '0 : w_skid_out.data;
      wout_q.strb <= fence_i ? '0 : w_skid_out.strb;
      wout_q.last <= w_final;
    end
  end

  assign mem_wvalid = wout_valid_q && !block_i && rst_ni;
  assign mem_wdata = wout_q.data;
  assign mem_wstrb = wout_q.strb;
  assign mem_wlast = wout_q.last;
  assign w_last_fire = mem_wvalid && mem_wready && mem_wlast;

  // Write responses
  assign mem_bready = b_skid_in_ready && !block_i;
  assign b_fire = mem_bvalid && mem_bready;
  assign b_unexpected = (aw_sent_q == '0) || (w_done_q == '0);
  assign b_bad = mem_bresp[1] || (mem_bid != WriteId);
  assign write_error_o = b_fire && (b_bad || b_unexpected);

  qtm_reg_slice #(
      .Width(1)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (skid_rst_n),
      .in_valid_i (b_fire),
      .in_ready_o (b_skid_in_ready),
      .in_data_i  (b_bad),
      .out_valid_o(b_skid_out_valid),
      .out_ready_i(fence_i || memw_b_ready_i),
      .out_data_o (b_skid_err)
  );

  // Drop responses once fenced
  assign memw_b_valid_o = b_skid_out_valid && !fence_i;
  assign memw_b_err_o   = b_skid_err;

  // Count writes in flight
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      writes_accepted_q <= '0;
      aw_sent_q <= '0;
      w_done_q <= '0;
    end else begin
      writes_accepted_q <= writes_accepted_q + WriteCountWidth'(aw_accept) -
          WriteCountWidth'(b_fire && (writes_accepted_q != '0));
      aw_sent_q <= aw_sent_q + WriteCountWidth'(aw_fire) -
          WriteCountWidth'(b_fire && (aw_sent_q != '0));
      w_done_q <= w_done_q + WriteCountWidth'(w_last_fire) -
          WriteCountWidth'(b_fire && (w_done_q != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  logic [ReadCountWidth-1:0] reads_accepted_q;
  logic [ReadCountWidth-1:0] reads_owed_q;
  logic ar_accept;
  logic ar_skid_in_ready;
  logic ar_skid_out_valid;
  addr_t ar_skid_out;
  logic ar_fire;
  logic r_fire;
  logic r_last_fire;
  logic r_unexpected;
  logic r_bad;
  logic r_skid_in_ready;
  logic r_skid_out_valid;
  rbeat_t r_skid_out;

  assign memr_ar_ready_o = rst_ni && !block_i &&
      (fence_i || ((reads_accepted_q != ReadLimit) && ar_skid_in_ready));
  assign ar_accept = memr_ar_valid_i && memr_ar_ready_o && !fence_i;

  qtm_reg_slice #(
      .Width($bits(addr_t))
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (skid_rst_n),
      .in_valid_i (ar_accept),
      .in_ready_o (ar_skid_in_ready),
      .in_data_i  ({memr_ar_addr_i, memr_ar_len_i}),
      .out_valid_o(ar_skid_out_valid),
      .out_ready_i(mem_arready && !block_i),
      .out_data_o (ar_skid_out)
  );

  assign mem_arvalid = ar_skid_out_valid && !block_i && rst_ni;
  assign mem_arid = ReadId;
  assign mem_araddr = ar_skid_out.addr;
  assign mem_arlen = ar_skid_out.len;
  assign mem_arsize = BeatSize;
  assign mem_arburst = BurstIncr;
  assign ar_fire = mem_arvalid && mem_arready;

  // Read data
  assign mem_rready = r_skid_in_ready && !block_i;
  assign r_fire = mem_rvalid && mem_rready;
  assign r_last_fire = r_fire && mem_rlast;
  assign r_unexpected = (reads_owed_q == '0);
  assign r_bad = mem_rresp[1] || (mem_rid != ReadId);
  assign read_error_o = r_fire && (r_bad || r_unexpected);

  qtm_reg_slice #(
      .Width($bits(rbeat_t))
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (skid_rst_n),
      .in_valid_i (r_fire),
      .in_ready_o (r_skid_in_ready),
      .in_data_i  ({mem_rdata, r_bad, mem_rlast}),
      .out_valid_o(r_skid_out_valid),
      .out_ready_i(fence_i || memr_r_ready_i),
      .out_data_o (r_skid_out)
  );

  assign memr_r_valid_o = r_skid_out_valid && !fence_i;
  assign memr_r_data_o  = r_skid_out.data;
  assign memr_r_err_o   = r_skid_out.err;
  assign memr_r_last_o  = r_skid_out.last;

  // Count reads in flight
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      reads_accepted_q <= '0;
      reads_owed_q <= '0;
    end else begin
      reads_accepted_q <= reads_accepted_q + ReadCountWidth'(ar_accept) -
          ReadCountWidth'(r_last_fire && (reads_accepted_q != '0));
      reads_owed_q <= reads_owed_q + ReadCountWidth'(ar_fire) -
          ReadCountWidth'(r_last_fire && (reads_owed_q != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Timers
  // ---------------------------------------------------------------------------

  // Run the write timer while AW or W waits for the slice, or a sent write waits for its B. A slice
  // that never takes a write must time out as one that never answers it.
  assign aw_waiting = mem_awvalid && !mem_awready;
  assign w_waiting = mem_wvalid && !mem_wready;
  assign b_owed = (aw_sent_q != '0) && (w_done_q != '0);
  assign write_progress = aw_fire || (mem_wvalid && mem_wready) || b_fire;

  qtm_slice_timer u_write_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .run_i    (timers_on_i && (aw_waiting || w_waiting || b_owed)),
      .hold_i   (mem_bvalid && !mem_bready),
      .restart_i(write_progress),
      .limit_i  (write_timeout_i),
      .expired_o(write_expired_o)
  );

  // The read timer restarts at every R beat and pauses while R is held back
  qtm_slice_timer u_read_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .run_i    (timers_on_i && (reads_owed_q != '0)),
      .hold_i   (mem_rvalid && !mem_rready),
      .restart_i(r_fire),
      .limit_i  (read_timeout_i),
      .expired_o(read_expired_o)
  );

  assign busy_o  = (writes_accepted_q != '0) || wout_valid_q || (reads_accepted_q != '0);
  assign fault_o = lenq_parity_err || w_last_mismatch;

endmodule
