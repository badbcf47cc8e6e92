// Slice port

module qtm_slice_port
  import qtm_pkg::*;
#(
    parameter int unsigned SliceIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the enable bit and the memory timeouts are used here
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic halt_i,
    input logic force_clear_i,
    input logic pio_awvalid,
    output logic pio_awready,
    input logic [PioIdWidth-1:0] pio_awid,
    input logic [PioAddrWidth-1:0] pio_awaddr,
    input logic [7:0] pio_awlen,
    input logic [2:0] pio_awsize,
    input logic [1:0] pio_awburst,
    input logic pio_wvalid,
    output logic pio_wready,
    input logic [PioDataWidth-1:0] pio_wdata,
    input logic [PioStrbWidth-1:0] pio_wstrb,
    input logic pio_wlast,
    output logic pio_bvalid,
    input logic pio_bready,
    output logic [PioIdWidth-1:0] pio_bid,
    output logic [1:0] pio_bresp,
    input logic pio_arvalid,
    output logic pio_arready,
    input logic [PioIdWidth-1:0] pio_arid,
    input logic [PioAddrWidth-1:0] pio_araddr,
    input logic [7:0] pio_arlen,
    input logic [2:0] pio_arsize,
    input logic [1:0] pio_arburst,
    output logic pio_rvalid,
    input logic pio_rready,
    output logic [PioIdWidth-1:0] pio_rid,
    output logic [PioDataWidth-1:0] pio_rdata,
    output logic [1:0] pio_rresp,
    output logic pio_rlast,
    output logic mem_awvalid,
    input logic mem_awready,
    output logic [MemIdWidth-1:0] mem_awid,
    output logic [MemAddrWidth-1:0] mem_awaddr,
    output logic [7:0] mem_awlen,
    output logic [2:0] mem_awsize,
    output logic [1:0] mem_awburst,
    output logic mem_wvalid,
    input logic mem_wready,
    output logic [MemDataWidth-1:0] mem_wdata,
    output logic [MemStrbWidth-1:0] mem_wstrb,
    output logic mem_wlast,
    input logic mem_bvalid,
    output logic mem_bready,
    input logic [MemIdWidth-1:0] mem_bid,
    input logic [1:0] mem_bresp,
    output logic mem_arvalid,
    input logic mem_arready,
    output logic [MemIdWidth-1:0] mem_arid,
    output logic [MemAddrWidth-1:0] mem_araddr,
    output logic [7:0] mem_arlen,
    output logic [2:0] mem_arsize,
    output logic [1:0] mem_arburst,
    input logic mem_rvalid,
    output logic mem_rready,
    input logic [MemIdWidth-1:0] mem_rid,
    input logic [MemDataWidth-1:0] mem_rdata,
    input logic [1:0] mem_rresp,
    input logic mem_rlast,
    output logic join_marker_o,
    qtm_pio_op_if.src op,
    input logic op_ready_b_i,
    input logic phase_i,
    input logic phase_n_i,
    output logic [1:0] ready_rail_o,
    qtm_rdval_if.dst rdval,
    qtm_memw_if.sub memw,
    qtm_memr_if.sub memr,
    qtm_member_if.view member,
    qtm_voteout_if.src voteout,
    qtm_slice_ctl_if.port ctl,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  typedef enum logic [1:0] {
    SrRun,
    SrDrain,
    SrClear,
    SrRelease
  } soft_state_e;

  soft_state_e state_q;
  soft_state_e state_d;
  logic in_member;
  logic usable;
  logic joinable;
  logic fence;
  logic pio_block;
  logic mem_block;
  logic clear;
  logic timers_on;
  logic busy;
  logic write_expired;
  logic read_expired;
  logic write_error;
  logic read_error;
  logic pio_parity_err;
  logic mem_fault;
  logic fault;
  logic fault_q;
  logic failure;
  logic reported_q;
  logic voteout_q;
  vo_reason_e reason_q;
  evt_t evt_q;

  // Membership and hub state seen by this slice
  assign in_member = member.live[SliceIndex] || member.joining[SliceIndex];
  assign usable = cfg_i.enable && member.live[SliceIndex] && !halt_i;
  assign joinable = cfg_i.enable && member.joining[SliceIndex] && !halt_i;

  // Sequence the soft reset
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SrRun: begin
        if (ctl.soft_reset_req && !in_member) begin
          state_d = force_clear_i ? SrClear : SrDrain;
        end
      end
      SrDrain: begin
        if (!busy || (force_clear_i && !in_member)) begin
          state_d = SrClear;
        end
      end
      SrClear: state_d = SrRelease;
      SrRelease: begin
        if (!ctl.soft_reset_req) begin
          state_d = SrRun;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SrRun;
    end else begin
      state_q <= state_d;
    end
  end

  assign clear = (state_q == SrClear);
  assign mem_block = clear;
  assign pio_block = (state_q == SrDrain) || clear;
  assign fence = !in_member || halt_i || pio_block;
  assign timers_on = in_member && !halt_i && !pio_block;

  assign ctl.soft_reset_done = clear;
  assign ctl.in_reset = pio_block;
  assign ctl.busy = busy;

  qtm_slice_pio u_pio (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .block_i      (pio_block),
      .usable_i     (usable),
      .joining_i    (joinable),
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
      .op_valid_o   (op.valid),
      .op_valid_b_o (op.valid_b),
      .op_ready_i   (op.ready),
      .op_ready_b_i (op_ready_b_i),
      .phase_i      (phase_i),
      .phase_n_i    (phase_n_i),
      .ready_rail_o (ready_rail_o),
      .op_o         (op.op),
      .op_parity_o  (op.parity),
      .rdval_valid_i(rdval.valid),
      .rdval_ready_o(rdval.ready),
      .rdval_data_i (rdval.data),
      .rdval_err_i  (rdval.err),
      .marker_o     (join_marker_o),
      .parity_err_o (pio_parity_err)
  );

  qtm_slice_mem u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .block_i        (mem_block),
      .fence_i        (fence),
      .timers_on_i    (timers_on),
      .write_timeout_i(cfg_i.mem_write_timeout),
      .read_timeout_i (cfg_i.mem_read_timeout),
      .mem_awvalid    (mem_awvalid),
      .mem_awready    (mem_awready),
      .mem_awid       (mem_awid),
      .mem_awaddr     (mem_awaddr),
      .mem_awlen      (mem_awlen),
      .mem_awsize     (mem_awsize),
      .mem_awburst    (mem_awburst),
      .mem_wvalid     (mem_wvalid),
      .mem_wready     (mem_wready),
      .mem_wdata      (mem_wdata),
      .mem_wstrb      (mem_wstrb),
      .mem_wlast      (mem_wlast),
      .mem_bvalid     (mem_bvalid),
      .mem_bready     (mem_bready),
      .mem_bid        (mem_bid),
      .mem_bresp      (mem_bresp),
      .mem_arvalid    (mem_arvalid),
      .mem_arready    (mem_arready),
      .mem_arid       (mem_arid),
      .mem_araddr     (mem_araddr),
      .mem_arlen      (mem_arlen),
      .mem_arsize     (mem_arsize),
      .mem_arburst    (mem_arburst),
      .mem_rvalid     (mem_rvalid),
      .mem_rready     (mem_rready),
      .mem_rid        (mem_rid),
      .mem_rdata      (mem_rdata),
      .mem_rresp      (mem_rresp),
      .mem_rlast      (mem_rlast),
      .memw_aw_valid_i(memw.aw_valid),
      .memw_aw_ready_o(memw.aw_ready),
      .memw_aw_addr_i (memw.aw_addr),
      .memw_aw_len_i  (memw.aw_len),
      .memw_w_valid_i (memw.w_valid),
      .memw_w_ready_o (memw.w_ready),
      .memw_w_data_i  (memw.w_data),
      .memw_w_strb_i  (memw.w_strb),
      .memw_w_last_i  (memw.w_last),
      .memw_b_valid_o (memw.b_valid),
      .memw_b_ready_i (memw.b_ready),
      .memw_b_err_o   (memw.b_err),
      .memr_ar_valid_i(memr.ar_valid),
      .memr_ar_ready_o(memr.ar_ready),
      .memr_ar_addr_i (memr.ar_addr),
      .memr_ar_len_i  (memr.ar_len),
      .memr_r_valid_o (memr.r_valid),
      .memr_r_ready_i (memr.r_ready),
      .memr_r_data_o  (memr.r_data),
      .memr_r_err_o   (memr.r_err),
      .memr_r_last_o  (memr.r_last),
      .busy_o         (busy),
      .write_expired_o(write_expired),
      .read_expired_o (read_expired),
      .write_error_o  (write_error),
      .read_error_o   (read_error),
      .fault_o        (mem_fault)
  );

  // Ask once for a vote-out on a memory timeout or error response
  assign failure = timers_on && (write_expired || read_expired || write_error || read_error);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      reported_q <= 1'b0;
      voteout_q  <= 1'b0;
      reason_q   <= VO_MEM_TIMEOUT;
    end else begin
      voteout_q <= failure && !reported_q;
      if (failure && !reported_q) begin
        reported_q <= 1'b1;
        reason_q   <= (write_error || read_error) ? VO_MEM_ERROR : VO_MEM_TIMEOUT;
      end
    end
  end

  always_comb begin
    voteout.req = '0;
    voteout.req[SliceIndex] = voteout_q;
  end
  assign voteout.reason = '{default: reason_q};
  assign voteout.halt = 1'b0;

  // Report queue parity errors and internal faults as fatal
  assign fault = pio_parity_err || mem_fault;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= fault;
    end
  end

  assign check.fatal = fault_q;
  assign check.rails = '{default: 2'b01};

  // Log one event a cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      if (fault && !fault_q) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= EVT_PARITY_FATAL;
        evt_q.info  <= 24'(SliceIndex);
      end else if (failure && !reported_q) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= (write_error || read_error) ? EVT_MEM_ERROR : EVT_MEM_TIMEOUT;
        evt_q.info  <= {21'd0, (read_expired || read_error), 2'(SliceIndex)};
      end
    end
  end

  assign evt.evt = evt_q;

endmodule
