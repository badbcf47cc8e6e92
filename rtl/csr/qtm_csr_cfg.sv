// Parity-protected configuration registers

module qtm_csr_cfg
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    qtm_csr_bus_if.regs bus,

    // Configuration
    output cfg_t cfg_o,
    output cfg_parity_t cfg_parity_o,
    output logic [ApbDataWidth-1:0] first_err_mask_o,
    qtm_rdv_regs_if.csr rdv_regs,

    // Parity check
    qtm_evt_if.src   evt,
    qtm_check_if.src check
);

  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned LimitWidth = LimitValueWidth;
  localparam int unsigned RetryWidth = RetryLimitsSameWidth;

  typedef logic [DataWidth-1:0] word_t;
  typedef logic [ApbAddrWidth-1:0] addr_t;

  // Parity-protected configuration registers
  typedef enum int unsigned {
    CFG_CTRL,
    CFG_NODE_ID,
    CFG_INC_BASE,
    CFG_SKEW_LIMIT,
    CFG_MEM_READ_TIMEOUT,
    CFG_MEM_WRITE_TIMEOUT,
    CFG_PIO_READ_TIMEOUT,
    CFG_ACK_TIMEOUT,
    CFG_RETRY_LIMITS,
    CFG_LINK_STALL_LIMIT,
    CFG_FIRST_ERR_MASK,
    CFG_RING_BASE_LO,
    CFG_RING_BASE_HI,
    CFG_RING_SIZE,
    CFG_RDV_BASE_LO,
    CFG_RDV_BASE_HI
  } cfg_reg_e;

  localparam int unsigned NumCfgRegs = int'(CFG_RDV_BASE_HI) + 1;

  if (LimitWidth != TimerWidth || RetryWidth != unsigned'($bits(
          cfg_o.same_port_retries
      ))) begin : gen_width_check
    $error("register fields do not match the configuration widths");
  end

  // Register access
  function automatic logic hit(input addr_t address, input int unsigned offset);
    return 32'(address) == offset;
  endfunction

  logic  do_write;
  word_t merged;

  assign do_write = bus.write;
  assign merged   = bus.merged;

  // Registers and their stored parity
  logic enable_q;
  logic allow_simplex_q;
  logic [NodeWidth-1:0] node_id_q;
  logic [IncWidth-1:0] inc_base_q;
  logic [LimitWidth-1:0] skew_limit_q;
  logic [LimitWidth-1:0] mem_read_timeout_q;
  logic [LimitWidth-1:0] mem_write_timeout_q;
  logic [LimitWidth-1:0] pio_read_timeout_q;
  logic [LimitWidth-1:0] ack_timeout_q;
  logic [LimitWidth-1:0] link_stall_limit_q;
  logic [RetryWidth-1:0] same_retries_q;
  logic [RetryWidth-1:0] other_retries_q;
  word_t first_err_mask_q;
  logic [RingBaseLoBaseWidth-1:0] ring_base_lo_q;
  logic [RingBaseHiBaseWidth-1:0] ring_base_hi_q;
  logic [RingSizeEntriesWidth-1:0] ring_size_q;
  logic [RdvBaseLoBaseWidth-1:0] rdv_base_lo_q;
  logic [RdvBaseHiBaseWidth-1:0] rdv_base_hi_q;
  logic parity_inject_q;
  logic [NumCfgRegs-1:0] parity_q;
  logic [NumCfgRegs-1:0] mismatch_q;
  logic [NumCfgRegs-1:0] mismatch_d;

  // Read mux
  always_comb begin
    bus.rdata = '0;
    bus.hit   = 1'b1;
    case (bus.addr)
      addr_t'(RegCtrl): begin
        bus.rdata[CtrlEnableLsb] = enable_q;
        bus.rdata[CtrlAllowSimplexLsb] = allow_simplex_q;
      end
      addr_t'(RegNodeId): bus.rdata[NodeIdNodeLsb+:NodeIdNodeWidth] = node_id_q;
      addr_t'(RegIncBase): bus.rdata[IncBaseIncLsb+:IncBaseIncWidth] = inc_base_q;
      addr_t'(RegSkewLimit): bus.rdata[LimitValueLsb+:LimitWidth] = skew_limit_q;
      addr_t'(RegMemReadTimeout): bus.rdata[LimitValueLsb+:LimitWidth] = mem_read_timeout_q;
      addr_t'(RegMemWriteTimeout): bus.rdata[LimitValueLsb+:LimitWidth] = mem_write_timeout_q;
      addr_t'(RegPioReadTimeout): bus.rdata[LimitValueLsb+:LimitWidth] = pio_read_timeout_q;
      addr_t'(RegAckTimeout): bus.rdata[LimitValueLsb+:LimitWidth] = ack_timeout_q;
      addr_t'(RegRetryLimits): begin
        bus.rdata[RetryLimitsSameLsb+:RetryLimitsSameWidth]   = same_retries_q;
        bus.rdata[RetryLimitsOtherLsb+:RetryLimitsOtherWidth] = other_retries_q;
      end
      addr_t'(RegLinkStallLimit): bus.rdata[LimitValueLsb+:LimitWidth] = link_stall_limit_q;
      addr_t'(RegTest): bus.rdata[TestCfgParityInjectLsb] = parity_inject_q;
      addr_t'(RegFirstErrMask): bus.rdata = first_err_mask_q;
      addr_t'(RegRingBaseLo): bus.rdata[RingBaseLoBaseLsb+:RingBaseLoBaseWidth] = ring_base_lo_q;
      addr_t'(RegRingBaseHi): bus.rdata[RingBaseHiBaseLsb+:RingBaseHiBaseWidth] = ring_base_hi_q;
      addr_t'(RegRingSize): bus.rdata[RingSizeEntriesLsb+:RingSizeEntriesWidth] = ring_size_q;
      addr_t'(RegRdvBaseLo): bus.rdata[RdvBaseLoBaseLsb+:RdvBaseLoBaseWidth] = rdv_base_lo_q;
      addr_t'(RegRdvBaseHi): bus.rdata[RdvBaseHiBaseLsb+:RdvBaseHiBaseWidth] = rdv_base_hi_q;
      default: bus.hit = 1'b0;
    endcase
  end

  // Field values of a write
  logic [LimitWidth-1:0] limit_value;
  logic limit_nonzero;

  assign limit_value   = merged[LimitValueLsb+:LimitWidth];
  assign limit_nonzero = limit_value != '0;

  // A ring size other than a power of two from the minimum to the maximum is ignored
  logic [RingSizeEntriesWidth-1:0] size_value;
  logic size_valid;

  assign size_value = merged[RingSizeEntriesLsb+:RingSizeEntriesWidth];
  assign size_valid = $onehot(
      size_value
  ) && (32'(size_value) >= RingSizeMin) && (32'(size_value) <= RingSizeMax);

  // Write the configuration registers
  logic [NumCfgRegs-1:0] cfg_write;

  always_comb begin
    cfg_write = '0;
    if (do_write) begin
      cfg_write[CFG_CTRL] = hit(bus.addr, RegCtrl);
      cfg_write[CFG_NODE_ID] = hit(bus.addr, RegNodeId) && !enable_q;
      cfg_write[CFG_INC_BASE] = hit(bus.addr, RegIncBase) && !enable_q;
      cfg_write[CFG_SKEW_LIMIT] = hit(bus.addr, RegSkewLimit) && limit_nonzero;
      cfg_write[CFG_MEM_READ_TIMEOUT] = hit(bus.addr, RegMemReadTimeout) && limit_nonzero;
      cfg_write[CFG_MEM_WRITE_TIMEOUT] = hit(bus.addr, RegMemWriteTimeout) && limit_nonzero;
      cfg_write[CFG_PIO_READ_TIMEOUT] = hit(bus.addr, RegPioReadTimeout) && limit_nonzero;
      cfg_write[CFG_ACK_TIMEOUT] = hit(bus.addr, RegAckTimeout) && limit_nonzero;
      cfg_write[CFG_RETRY_LIMITS] = hit(bus.addr, RegRetryLimits);
      cfg_write[CFG_LINK_STALL_LIMIT] = hit(bus.addr, RegLinkStallLimit) && limit_nonzero;
      cfg_write[CFG_FIRST_ERR_MASK] = hit(bus.addr, RegFirstErrMask);
      cfg_write[CFG_RING_BASE_LO] = hit(bus.addr, RegRingBaseLo) && !enable_q;
      cfg_write[CFG_RING_BASE_HI] = hit(bus.addr, RegRingBaseHi) && !enable_q;
      cfg_write[CFG_RING_SIZE] = hit(bus.addr, RegRingSize) && !enable_q && size_valid;
      cfg_write[CFG_RDV_BASE_LO] = hit(bus.addr, RegRdvBaseLo) && !enable_q;
      cfg_write[CFG_RDV_BASE_HI] = hit(bus.addr, RegRdvBaseHi) && !enable_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q            <= CtrlReset[CtrlEnableLsb];
      allow_simplex_q     <= CtrlReset[CtrlAllowSimplexLsb];
      node_id_q           <= NodeIdNodeWidth'(NodeIdReset);
      inc_base_q          <= IncWidth'(IncBaseReset);
      skew_limit_q        <= LimitWidth'(SkewLimitReset);
      mem_read_timeout_q  <= LimitWidth'(MemReadTimeoutReset);
      mem_write_timeout_q <= LimitWidth'(MemWriteTimeoutReset);
      pio_read_timeout_q  <= LimitWidth'(PioReadTimeoutReset);
      ack_timeout_q       <= LimitWidth'(AckTimeoutReset);
      link_stall_limit_q  <= LimitWidth'(LinkStallLimitReset);
      same_retries_q      <= RetryWidth'(RetryLimitsReset >> RetryLimitsSameLsb);
      other_retries_q     <= RetryWidth'(RetryLimitsReset >> RetryLimitsOtherLsb);
      first_err_mask_q    <= word_t'(FirstErrMaskReset);
      ring_base_lo_q      <= '0;
      ring_base_hi_q      <= '0;
      ring_size_q         <= RingSizeEntriesWidth'(RingSizeReset);
      rdv_base_lo_q       <= '0;
      rdv_base_hi_q       <= '0;
    end else begin
      if (cfg_write[CFG_CTRL]) begin
        enable_q        <= merged[CtrlEnableLsb];
        allow_simplex_q <= merged[CtrlAllowSimplexLsb];
      end
      if (cfg_write[CFG_NODE_ID]) begin
        node_id_q <= merged[NodeIdNodeLsb+:NodeIdNodeWidth];
      end
      if (cfg_write[CFG_INC_BASE]) begin
        inc_base_q <= merged[IncBaseIncLsb+:IncBaseIncWidth];
      end
      if (cfg_write[CFG_SKEW_LIMIT]) begin
        skew_limit_q <= limit_value;
      end
      if (cfg_write[CFG_MEM_READ_TIMEOUT]) begin
        mem_read_timeout_q <= limit_value;
      end
      if (cfg_write[CFG_MEM_WRITE_TIMEOUT]) begin
        mem_write_timeout_q <= limit_value;
      end
      if (cfg_write[CFG_PIO_READ_TIMEOUT]) begin
        pio_read_timeout_q <= limit_value;
      end
      if (cfg_write[CFG_ACK_TIMEOUT]) begin
        ack_timeout_q <= limit_value;
      end
      if (cfg_write[CFG_RETRY_LIMITS]) begin
        same_retries_q  <= merged[RetryLimitsSameLsb+:RetryLimitsSameWidth];
        other_retries_q <= merged[RetryLimitsOtherLsb+:RetryLimitsOtherWidth];
      end
      if (cfg_write[CFG_LINK_STALL_LIMIT]) begin
        link_stall_limit_q <= limit_value;
      end
      if (cfg_write[CFG_FIRST_ERR_MASK]) begin
        first_err_mask_q <= merged;
      end
      if (cfg_write[CFG_RING_BASE_LO]) begin
        ring_base_lo_q <= merged[RingBaseLoBaseLsb+:RingBaseLoBaseWidth];
      end
      if (cfg_write[CFG_RING_BASE_HI]) begin
        ring_base_hi_q <= merged[RingBaseHiBaseLsb+:RingBaseHiBaseWidth];
      end
      if (cfg_write[CFG_RING_SIZE]) begin
        ring_size_q <= size_value;
      end
      if (cfg_write[CFG_RDV_BASE_LO]) begin
        rdv_base_lo_q <= merged[RdvBaseLoBaseLsb+:RdvBaseLoBaseWidth];
      end
      if (cfg_write[CFG_RDV_BASE_HI]) begin
        rdv_base_hi_q <= merged[RdvBaseHiBaseLsb+:RdvBaseHiBaseWidth];
      end
    end
  end

  // Stored contents of each protected register
  logic [NumCfgRegs-1:0][DataWidth-1:0] cfg_contents;

  always_comb begin
    cfg_contents = '0;
    cfg_contents[CFG_CTRL] = word_t'({allow_simplex_q, enable_q});
    cfg_contents[CFG_NODE_ID] = word_t'(node_id_q);
    cfg_contents[CFG_INC_BASE] = word_t'(inc_base_q);
    cfg_contents[CFG_SKEW_LIMIT] = word_t'(skew_limit_q);
    cfg_contents[CFG_MEM_READ_TIMEOUT] = word_t'(mem_read_timeout_q);
    cfg_contents[CFG_MEM_WRITE_TIMEOUT] = word_t'(mem_write_timeout_q);
    cfg_contents[CFG_PIO_READ_TIMEOUT] = word_t'(pio_read_timeout_q);
    cfg_contents[CFG_ACK_TIMEOUT] = word_t'(ack_timeout_q);
    cfg_contents[CFG_RETRY_LIMITS] = word_t'({other_retries_q, same_retries_q});
    cfg_contents[CFG_LINK_STALL_LIMIT] = word_t'(link_stall_limit_q);
    cfg_contents[CFG_FIRST_ERR_MASK] = first_err_mask_q;
    cfg_contents[CFG_RING_BASE_LO] = word_t'(ring_base_lo_q);
    cfg_contents[CFG_RING_BASE_HI] = word_t'(ring_base_hi_q);
    cfg_contents[CFG_RING_SIZE] = word_t'(ring_size_q);
    cfg_contents[CFG_RDV_BASE_LO] = word_t'(rdv_base_lo_q);
    cfg_contents[CFG_RDV_BASE_HI] = word_t'(rdv_base_hi_q);
  end

  // Parity of the value being written, in the same packing as cfg_contents
  logic [NumCfgRegs-1:0] write_parity;
  logic [NumCfgRegs-1:0] reset_parity;

  always_comb begin
    write_parity = '0;
    write_parity[CFG_CTRL] = ^{merged[CtrlAllowSimplexLsb], merged[CtrlEnableLsb]};
    write_parity[CFG_NODE_ID] = ^merged[NodeIdNodeLsb+:NodeIdNodeWidth];
    write_parity[CFG_INC_BASE] = ^merged[IncBaseIncLsb+:IncBaseIncWidth];
    write_parity[CFG_SKEW_LIMIT] = ^limit_value;
    write_parity[CFG_MEM_READ_TIMEOUT] = ^limit_value;
    write_parity[CFG_MEM_WRITE_TIMEOUT] = ^limit_value;
    write_parity[CFG_PIO_READ_TIMEOUT] = ^limit_value;
    write_parity[CFG_ACK_TIMEOUT] = ^limit_value;
    write_parity[CFG_RETRY_LIMITS] = ^{merged[RetryLimitsOtherLsb+:RetryLimitsOtherWidth],
                                       merged[RetryLimitsSameLsb+:RetryLimitsSameWidth]};
    write_parity[CFG_LINK_STALL_LIMIT] = ^limit_value;
    write_parity[CFG_FIRST_ERR_MASK] = ^merged;
    write_parity[CFG_RING_BASE_LO] = ^merged[RingBaseLoBaseLsb+:RingBaseLoBaseWidth];
    write_parity[CFG_RING_BASE_HI] = ^merged[RingBaseHiBaseLsb+:RingBaseHiBaseWidth];
    write_parity[CFG_RING_SIZE] = ^size_value;
    write_parity[CFG_RDV_BASE_LO] = ^merged[RdvBaseLoBaseLsb+:RdvBaseLoBaseWidth];
    write_parity[CFG_RDV_BASE_HI] = ^merged[RdvBaseHiBaseLsb+:RdvBaseHiBaseWidth];
  end

  always_comb begin
    reset_parity = '0;
    reset_parity[CFG_CTRL] = ^{CtrlReset[CtrlAllowSimplexLsb], CtrlReset[CtrlEnableLsb]};
    reset_parity[CFG_NODE_ID] = ^NodeIdNodeWidth'(NodeIdReset);
    reset_parity[CFG_INC_BASE] = ^IncWidth'(IncBaseReset);
    reset_parity[CFG_SKEW_LIMIT] = ^LimitWidth'(SkewLimitReset);
    reset_parity[CFG_MEM_READ_TIMEOUT] = ^LimitWidth'(MemReadTimeoutReset);
    reset_parity[CFG_MEM_WRITE_TIMEOUT] = ^LimitWidth'(MemWriteTimeoutReset);
    reset_parity[CFG_PIO_READ_TIMEOUT] = ^LimitWidth'(PioReadTimeoutReset);
    reset_parity[CFG_ACK_TIMEOUT] = ^LimitWidth'(AckTimeoutReset);
    reset_parity[CFG_RETRY_LIMITS] = ^{RetryWidth'(RetryLimitsReset >> RetryLimitsOtherLsb),
                                       RetryWidth'(RetryLimitsReset >> RetryLimitsSameLsb)};
    reset_parity[CFG_LINK_STALL_LIMIT] = ^LimitWidth'(LinkStallLimitReset);
    reset_parity[CFG_FIRST_ERR_MASK] = ^word_t'(FirstErrMaskReset);
    reset_parity[CFG_RING_SIZE] = ^RingSizeEntriesWidth'(RingSizeReset);
  end

  // Store parity, inverted once when injection is armed
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      parity_q        <= reset_parity;
      parity_inject_q <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < NumCfgRegs; index++) begin
        if (cfg_write[index]) begin
          parity_q[index] <= write_parity[index] ^ parity_inject_q;
        end
      end
      if (|cfg_write) begin
        parity_inject_q <= 1'b0;
      end else if (do_write && hit(bus.addr, RegTest)) begin
        parity_inject_q <= merged[TestCfgParityInjectLsb];
      end
    end
  end

  // Check parity every cycle
  always_comb begin
    for (int unsigned index = 0; index < NumCfgRegs; index++) begin
      mismatch_d[index] = ^cfg_contents[index] ^ parity_q[index];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mismatch_q <= '0;
    end else begin
      mismatch_q <= mismatch_d;
    end
  end

  assign check.fatal = |mismatch_q;

  // The register block has no duplicated logic, so its rails are held at a good pair.
  always_comb begin
    for (int unsigned rail = 0; rail < check.Rails; rail++) begin
      check.rails[rail] = 2'b01;
    end
  end

  // Report a new parity mismatch once
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt.evt <= '0;
    end else begin
      evt.evt.valid <= |(mismatch_d & ~mismatch_q);
      evt.evt.code  <= EVT_PARITY_FATAL;
      evt.evt.info  <= FirstErrInfoInfoWidth'(mismatch_d);
    end
  end

  // Configuration output
  always_comb begin
    cfg_o = '0;
    cfg_o.enable = enable_q;
    cfg_o.allow_simplex = allow_simplex_q;
    cfg_o.node_id = node_id_q;
    cfg_o.inc_base = inc_base_q;
    cfg_o.skew_limit = skew_limit_q;
    cfg_o.mem_read_timeout = mem_read_timeout_q;
    cfg_o.mem_write_timeout = mem_write_timeout_q;
    cfg_o.pio_read_timeout = pio_read_timeout_q;
    cfg_o.ack_timeout = ack_timeout_q;
    cfg_o.same_port_retries = same_retries_q;
    cfg_o.other_port_retries = other_retries_q;
    cfg_o.link_stall_limit = link_stall_limit_q;
  end

  // Hand the voter the stored parity of the fields it reads
  assign cfg_parity_o.ctrl             = parity_q[CFG_CTRL];
  assign cfg_parity_o.skew_limit       = parity_q[CFG_SKEW_LIMIT];
  assign cfg_parity_o.pio_read_timeout = parity_q[CFG_PIO_READ_TIMEOUT];

  // Ring and rendezvous block placement
  assign rdv_regs.ring_base            = {ring_base_hi_q, ring_base_lo_q, RingBaseLoBaseLsb'(0)};
  assign rdv_regs.ring_mask            = ring_size_q - 1'b1;
  assign rdv_regs.block_base           = {rdv_base_hi_q, rdv_base_lo_q, RdvBaseLoBaseLsb'(0)};

  assign first_err_mask_o              = first_err_mask_q;

endmodule
