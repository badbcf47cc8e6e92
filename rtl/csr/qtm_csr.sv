// Register block

module qtm_csr
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
#(
    parameter int unsigned NumEvents = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 subordinate
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ApbAddrWidth-1:0] apb_paddr,
    input logic [ApbDataWidth-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    // Every access is served alike, so the protection type is unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic apb_pslverr,

    // Configuration and membership
    output cfg_t cfg_o,
    qtm_member_ctl_if.ctl member_ctl,
    qtm_member_if.view member,
    qtm_voteout_if.src sw_voteout,
    output logic [NumSlices-1:0] join_set_o,
    input logic [NumSlices-1:0] join_started_i,

    // Slice ports
    qtm_slice_ctl_if.ctl slice0_ctl,
    qtm_slice_ctl_if.ctl slice1_ctl,
    qtm_slice_ctl_if.ctl slice2_ctl,
    output logic [NumSlices-1:0] force_clear_o,

    // Access table and destination table
    qtm_acc_prog_if.ctl acc_prog,
    qtm_node_upd_if.src node_upd,

    // Slice-visible registers, interrupt ring and rendezvous
    qtm_local_if.sub local_regs,
    qtm_rdv_regs_if.csr rdv_regs,

    // Fabric port state
    qtm_port_ctl_if.ctl port0_ctl,
    qtm_port_ctl_if.ctl port1_ctl,

    // Events, halt and checks
    input evt_t [NumEvents-1:0] evt_i,
    input logic halt_i,
    qtm_evt_if.src evt,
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

  // APB access with one wait state
  logic  access;
  logic  ready_q;
  logic  error_q;
  word_t read_data_q;
  word_t current;
  logic  mapped;
  logic  do_write;
  word_t byte_mask;
  word_t written;
  word_t merged;

  assign access = apb_psel && apb_penable;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      error_q     <= 1'b0;
      read_data_q <= '0;
    end else begin
      ready_q <= access && !ready_q;
      if (access && !ready_q) begin
        error_q     <= !mapped;
        read_data_q <= (apb_pwrite || !mapped) ? '0 : current;
      end
    end
  end

  assign apb_pready = ready_q;
  assign apb_prdata = read_data_q;
  assign apb_pslverr = ready_q && error_q;
  assign do_write = access && ready_q && apb_pwrite && !error_q;

  always_comb begin
    for (int unsigned lane = 0; lane < DataWidth / 8; lane++) begin
      byte_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign written = apb_pwdata & byte_mask;
  assign merged  = (current & ~byte_mask) | written;

  // Write decode
  function automatic logic hit(input addr_t address, input int unsigned offset);
    return 32'(address) == offset;
  endfunction

  logic counts_hit;
  logic [$clog2(EvtCountsEntries)-1:0] counts_index;

  assign counts_hit = apb_paddr >= addr_t'(RegEvtCounts) &&
      apb_paddr < addr_t'(RegEvtCounts + ApbRegBytes * EvtCountsEntries) && apb_paddr[1:0] == '0;
  assign counts_index = apb_paddr[2+:$clog2(EvtCountsEntries)];

  // Registers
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
  logic [PortCmdUpWidth-1:0] port_up_q;
  logic parity_inject_q;
  logic [NumCfgRegs-1:0] parity_q;

  logic [NumSlices-1:0] soft_reset_q;
  logic [NumSlices-1:0] force_clear_q;
  logic [NumSlices-1:0] vote_out_q;
  logic [NumSlices-1:0] soft_reset_done;
  logic [NumSlices-1:0] slice_in_reset;
  logic [NumSlices-1:0] slice_busy;
  logic [NumSlices-1:0] slice_fenced;

  logic live_we_q;
  logic [NumSlices-1:0] live_wdata_q;
  logic probation_we_q;
  logic [NumSlices-1:0] probation_wdata_q;

  logic dest_busy_q;
  logic [NodeWidth-1:0] dest_node_q;
  logic dest_port_q;
  logic dest_reset_q;

  logic [WindowWidth-1:0] acc_index_q;
  acc_window_t window_q;
  logic acc_commit_q;
  logic acc_read_q;
  logic acc_read_pending_q;
  logic acc_inject_q;
  logic acc_parity_err_q;
  logic acc_busy;

  logic [EvtIndexIndexWidth-1:0] evt_index_q;
  logic [EvtCountsEntries-1:0] count_clear;
  logic first_clear;
  logic [EvtCountsEntries-1:0][EvtCountCountWidth-1:0] counts;
  logic first_valid;
  logic first_more;
  logic [FirstErrCodeWidth-1:0] first_code;
  logic [FirstErrSourceWidth-1:0] first_source;
  logic [FirstErrInfoInfoWidth-1:0] first_info;
  logic halt_member;
  logic halt_fatal;
  logic halt_cfg_parity;
  logic [HaltCauseCodeWidth-1:0] halt_code;
  logic [HaltCauseSourceWidth-1:0] halt_source;
  logic [HaltInfoInfoWidth-1:0] halt_info;

  logic [NumCfgRegs-1:0] mismatch_q;
  logic [NumCfgRegs-1:0] mismatch_d;

  // Gather slice port status
  assign soft_reset_done = {
    slice2_ctl.soft_reset_done, slice1_ctl.soft_reset_done, slice0_ctl.soft_reset_done
  };
  assign slice_in_reset = {slice2_ctl.in_reset, slice1_ctl.in_reset, slice0_ctl.in_reset};
  assign slice_busy = {slice2_ctl.busy, slice1_ctl.busy, slice0_ctl.busy};
  assign slice_fenced = ~(member.live | member.joining);
  assign acc_busy = acc_commit_q || acc_read_q || acc_read_pending_q || acc_prog.busy;

  // Count live slices
  logic [StatusModeWidth-1:0] live_count;

  always_comb begin
    live_count = '0;
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      live_count = live_count + StatusModeWidth'(member.live[slice]);
    end
  end

  // Read mux
  always_comb begin
    current = '0;
    mapped  = 1'b1;
    if (counts_hit) begin
      current[EvtCountCountLsb+:EvtCountCountWidth] = counts[counts_index];
    end else begin
      case (apb_paddr)
        addr_t'(RegId): current = word_t'(IdValue);
        addr_t'(RegCtrl): begin
          current[CtrlEnableLsb] = enable_q;
          current[CtrlAllowSimplexLsb] = allow_simplex_q;
        end
        addr_t'(RegNodeId): current[NodeIdNodeLsb+:NodeIdNodeWidth] = node_id_q;
        addr_t'(RegIncBase): current[IncBaseIncLsb+:IncBaseIncWidth] = inc_base_q;
        addr_t'(RegLive): current[LiveMaskLsb+:LiveMaskWidth] = member.live;
        addr_t'(RegProbation): current[ProbationMaskLsb+:ProbationMaskWidth] = member.probation;
        addr_t'(RegJoining): begin
          current[JoiningMaskLsb+:JoiningMaskWidth] = member.joining;
          current[JoiningStartedLsb+:JoiningStartedWidth] = member.joining & join_started_i;
        end
        addr_t'(RegStatus): begin
          current[StatusLiveLsb+:StatusLiveWidth] = member.live;
          current[StatusJoiningLsb+:StatusJoiningWidth] = member.joining;
          current[StatusProbationLsb+:StatusProbationWidth] = member.probation;
          current[StatusModeLsb+:StatusModeWidth] = live_count;
          current[StatusEnableLsb] = enable_q;
          current[StatusHaltLsb] = halt_i;
        end
        addr_t'(RegSkewLimit): current[LimitValueLsb+:LimitWidth] = skew_limit_q;
        addr_t'(RegMemReadTimeout): current[LimitValueLsb+:LimitWidth] = mem_read_timeout_q;
        addr_t'(RegMemWriteTimeout): current[LimitValueLsb+:LimitWidth] = mem_write_timeout_q;
        addr_t'(RegPioReadTimeout): current[LimitValueLsb+:LimitWidth] = pio_read_timeout_q;
        addr_t'(RegAckTimeout): current[LimitValueLsb+:LimitWidth] = ack_timeout_q;
        addr_t'(RegRetryLimits): begin
          current[RetryLimitsSameLsb+:RetryLimitsSameWidth]   = same_retries_q;
          current[RetryLimitsOtherLsb+:RetryLimitsOtherWidth] = other_retries_q;
        end
        addr_t'(RegLinkStallLimit): current[LimitValueLsb+:LimitWidth] = link_stall_limit_q;
        addr_t'(RegHaltCause): begin
          current[HaltCauseHaltedLsb] = halt_i;
          current[HaltCauseMemberLsb] = halt_member;
          current[HaltCauseFatalLsb] = halt_fatal;
          current[HaltCauseCfgParityLsb] = halt_cfg_parity;
          current[HaltCauseCodeLsb+:HaltCauseCodeWidth] = halt_code;
          current[HaltCauseSourceLsb+:HaltCauseSourceWidth] = halt_source;
        end
        addr_t'(RegHaltInfo): current[HaltInfoInfoLsb+:HaltInfoInfoWidth] = halt_info;
        addr_t'(RegSliceCtl): begin
          for (int unsigned slice = 0; slice < NumSlices; slice++) begin
            current[SliceCtlStride*slice+SliceCtlSoftResetLsb] = soft_reset_q[slice];
            current[SliceCtlStride*slice+SliceCtlInResetLsb] = slice_in_reset[slice];
            current[SliceCtlStride*slice+SliceCtlBusyLsb] = slice_busy[slice];
          end
        end
        addr_t'(RegDestCmd): begin
          current[DestCmdNodeLsb+:DestCmdNodeWidth] = dest_node_q;
          current[DestCmdPortLsb] = dest_port_q;
          current[DestCmdResetLsb] = dest_reset_q;
          current[DestCmdBusyLsb] = dest_busy_q;
        end
        addr_t'(RegTest): current[TestCfgParityInjectLsb] = parity_inject_q;
        addr_t'(RegAccIndex): current[AccIndexIndexLsb+:AccIndexIndexWidth] = acc_index_q;
        addr_t'(RegAccFlags): begin
          current[AccFlagsValidLsb] = window_q.valid;
          current[AccFlagsReadLsb] = window_q.rd;
          current[AccFlagsWriteLsb] = window_q.wr;
          current[AccFlagsSrcNodeLsb+:AccFlagsSrcNodeWidth] = window_q.src_node;
          current[AccFlagsSrcMaskLsb+:AccFlagsSrcMaskWidth] = window_q.src_mask;
        end
        addr_t'(RegAccBaseLo):
        current[AccBaseLoBaseLsb+:AccBaseLoBaseWidth] = window_q.base[AccBaseLoBaseWidth-1:0];
        addr_t'(RegAccBaseHi):
        current[AccBaseHiBaseLsb+:AccBaseHiBaseWidth] =
            window_q.base[AccBaseLoBaseWidth+:AccBaseHiBaseWidth];
        addr_t'(RegAccSize): current[AccSizeSizeLsb+:AccSizeSizeWidth] = window_q.size;
        addr_t'(RegAccCmd): begin
          current[AccCmdInjectParityLsb] = acc_inject_q;
          current[AccCmdBusyLsb] = acc_busy;
          current[AccCmdParityErrLsb] = acc_parity_err_q;
        end
        addr_t'(RegFirstErr): begin
          current[FirstErrCodeLsb+:FirstErrCodeWidth] = first_code;
          current[FirstErrSourceLsb+:FirstErrSourceWidth] = first_source;
          current[FirstErrMoreLsb] = first_more;
          current[FirstErrValidLsb] = first_valid;
        end
        addr_t'(RegFirstErrInfo): current[FirstErrInfoInfoLsb+:FirstErrInfoInfoWidth] = first_info;
        addr_t'(RegFirstErrMask): current = first_err_mask_q;
        addr_t'(RegEvtIndex): current[EvtIndexIndexLsb+:EvtIndexIndexWidth] = evt_index_q;
        addr_t'(RegEvtCount): current[EvtCountCountLsb+:EvtCountCountWidth] = counts[evt_index_q];
        addr_t'(RegEvtClear): current = '0;
        addr_t'(RegPortCmd):
        current[PortCmdDownLsb+:PortCmdDownWidth] = {port1_ctl.down, port0_ctl.down};
        addr_t'(RegRingBaseLo): current[RingBaseLoBaseLsb+:RingBaseLoBaseWidth] = ring_base_lo_q;
        addr_t'(RegRingBaseHi): current[RingBaseHiBaseLsb+:RingBaseHiBaseWidth] = ring_base_hi_q;
        addr_t'(RegRingSize): current[RingSizeEntriesLsb+:RingSizeEntriesWidth] = ring_size_q;
        addr_t'(RegRdvBaseLo): current[RdvBaseLoBaseLsb+:RdvBaseLoBaseWidth] = rdv_base_lo_q;
        addr_t'(RegRdvBaseHi): current[RdvBaseHiBaseLsb+:RdvBaseHiBaseWidth] = rdv_base_hi_q;
        default: mapped = 1'b0;
      endcase
    end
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
      cfg_write[CFG_CTRL] = hit(apb_paddr, RegCtrl);
      cfg_write[CFG_NODE_ID] = hit(apb_paddr, RegNodeId) && !enable_q;
      cfg_write[CFG_INC_BASE] = hit(apb_paddr, RegIncBase) && !enable_q;
      cfg_write[CFG_SKEW_LIMIT] = hit(apb_paddr, RegSkewLimit) && limit_nonzero;
      cfg_write[CFG_MEM_READ_TIMEOUT] = hit(apb_paddr, RegMemReadTimeout) && limit_nonzero;
      cfg_write[CFG_MEM_WRITE_TIMEOUT] = hit(apb_paddr, RegMemWriteTimeout) && limit_nonzero;
      cfg_write[CFG_PIO_READ_TIMEOUT] = hit(apb_paddr, RegPioReadTimeout) && limit_nonzero;
      cfg_write[CFG_ACK_TIMEOUT] = hit(apb_paddr, RegAckTimeout) && limit_nonzero;
      cfg_write[CFG_RETRY_LIMITS] = hit(apb_paddr, RegRetryLimits);
      cfg_write[CFG_LINK_STALL_LIMIT] = hit(apb_paddr, RegLinkStallLimit) && limit_nonzero;
      cfg_write[CFG_FIRST_ERR_MASK] = hit(apb_paddr, RegFirstErrMask);
      cfg_write[CFG_RING_BASE_LO] = hit(apb_paddr, RegRingBaseLo) && !enable_q;
      cfg_write[CFG_RING_BASE_HI] = hit(apb_paddr, RegRingBaseHi) && !enable_q;
      cfg_write[CFG_RING_SIZE] = hit(apb_paddr, RegRingSize) && !enable_q && size_valid;
      cfg_write[CFG_RDV_BASE_LO] = hit(apb_paddr, RegRdvBaseLo) && !enable_q;
      cfg_write[CFG_RDV_BASE_HI] = hit(apb_paddr, RegRdvBaseHi) && !enable_q;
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
      end else if (do_write && hit(apb_paddr, RegTest)) begin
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

  // Ring and rendezvous block placement
  assign rdv_regs.ring_base  = {ring_base_hi_q, ring_base_lo_q, RingBaseLoBaseLsb'(0)};
  assign rdv_regs.ring_mask  = ring_size_q - 1'b1;
  assign rdv_regs.block_base = {rdv_base_hi_q, rdv_base_lo_q, RdvBaseLoBaseLsb'(0)};

  // Fabric port return to service
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_up_q <= '0;
    end else begin
      port_up_q <= (do_write && hit(apb_paddr, RegPortCmd)) ?
          written[PortCmdUpLsb+:PortCmdUpWidth] : '0;
    end
  end

  assign port0_ctl.up_req = port_up_q[0];
  assign port1_ctl.up_req = port_up_q[1];

  // Membership writes
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_we_q         <= 1'b0;
      live_wdata_q      <= '0;
      probation_we_q    <= 1'b0;
      probation_wdata_q <= '0;
    end else begin
      live_we_q      <= do_write && hit(apb_paddr, RegLive) && !enable_q;
      probation_we_q <= do_write && hit(apb_paddr, RegProbation);
      if (do_write && hit(apb_paddr, RegLive)) begin
        live_wdata_q <= merged[LiveMaskLsb+:LiveMaskWidth];
      end
      if (do_write && hit(apb_paddr, RegProbation)) begin
        probation_wdata_q <= merged[ProbationMaskLsb+:ProbationMaskWidth];
      end
    end
  end

  assign member_ctl.live_we = live_we_q;
  assign member_ctl.live_wdata = live_wdata_q;
  assign member_ctl.probation_we = probation_we_q;
  assign member_ctl.probation_wdata = probation_wdata_q;

  // Slice port commands
  logic slice_write;

  assign slice_write = do_write && hit(apb_paddr, RegSliceCtl);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      soft_reset_q  <= '0;
      force_clear_q <= '0;
      vote_out_q    <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        force_clear_q[slice] <= slice_write && slice_fenced[slice] &&
            written[SliceCtlStride*slice+SliceCtlForceClearLsb];
        vote_out_q[slice] <= slice_write && written[SliceCtlStride*slice+SliceCtlVoteOutLsb];
        if (soft_reset_q[slice] && soft_reset_done[slice]) begin
          soft_reset_q[slice] <= 1'b0;
        end else if (slice_write && slice_fenced[slice] &&
                     written[SliceCtlStride*slice+SliceCtlSoftResetLsb]) begin
          soft_reset_q[slice] <= 1'b1;
        end
      end
    end
  end

  assign slice0_ctl.soft_reset_req = soft_reset_q[0];
  assign slice1_ctl.soft_reset_req = soft_reset_q[1];
  assign slice2_ctl.soft_reset_req = soft_reset_q[2];
  assign force_clear_o = force_clear_q;

  // Start a join only for a slice whose soft reset has completed since it last took part
  logic [NumSlices-1:0] reset_done_q;
  logic [NumSlices-1:0] join_mask;
  logic join_write;
  logic [NumSlices-1:0] join_set_q;

  assign join_mask = written[JoiningMaskLsb+:JoiningMaskWidth];
  assign join_write = do_write && hit(
      apb_paddr, RegJoining
  ) && enable_q && !halt_i && $onehot(
      join_mask
  ) && ((join_mask & slice_fenced & reset_done_q) == join_mask) && (member.joining == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_done_q <= '0;
      join_set_q   <= '0;
    end else begin
      join_set_q <= join_write ? join_mask : '0;
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        if (!slice_fenced[slice] || join_set_q[slice]) begin
          reset_done_q[slice] <= 1'b0;
        end else if (soft_reset_q[slice] && soft_reset_done[slice]) begin
          reset_done_q[slice] <= 1'b1;
        end
      end
    end
  end

  assign join_set_o = join_set_q;

  assign sw_voteout.req = vote_out_q;
  assign sw_voteout.reason = VO_SOFTWARE;
  assign sw_voteout.halt = 1'b0;

  // Destination commands
  typedef node_upd.node_op_e node_op_t;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dest_busy_q  <= 1'b0;
      dest_node_q  <= '0;
      dest_port_q  <= 1'b0;
      dest_reset_q <= 1'b0;
    end else if (dest_busy_q) begin
      if (node_upd.ready) begin
        dest_busy_q <= 1'b0;
      end
    end else if (do_write && hit(apb_paddr, RegDestCmd)) begin
      dest_busy_q  <= 1'b1;
      dest_node_q  <= merged[DestCmdNodeLsb+:DestCmdNodeWidth];
      dest_port_q  <= merged[DestCmdPortLsb];
      dest_reset_q <= merged[DestCmdResetLsb];
    end
  end

  assign node_upd.valid = dest_busy_q;
  assign node_upd.op = dest_reset_q ? node_op_t'(2'd2) : node_op_t'(2'd0);
  assign node_upd.node = dest_node_q;
  assign node_upd.port = dest_port_q;

  // Access table staging
  logic acc_write;

  assign acc_write = do_write && !acc_busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_index_q <= '0;
      window_q    <= '0;
    end else if (acc_read_pending_q && acc_prog.rd_valid) begin
      window_q <= acc_prog.rd_data;
    end else if (acc_write) begin
      if (hit(apb_paddr, RegAccIndex)) begin
        acc_index_q <= merged[AccIndexIndexLsb+:AccIndexIndexWidth];
      end
      if (hit(apb_paddr, RegAccFlags)) begin
        window_q.valid <= merged[AccFlagsValidLsb];
        window_q.rd <= merged[AccFlagsReadLsb];
        window_q.wr <= merged[AccFlagsWriteLsb];
        window_q.src_node <= merged[AccFlagsSrcNodeLsb+:AccFlagsSrcNodeWidth];
        window_q.src_mask <= merged[AccFlagsSrcMaskLsb+:AccFlagsSrcMaskWidth];
      end
      if (hit(apb_paddr, RegAccBaseLo)) begin
        window_q.base[AccBaseLoBaseWidth-1:0] <= merged[AccBaseLoBaseLsb+:AccBaseLoBaseWidth];
      end
      if (hit(apb_paddr, RegAccBaseHi)) begin
        window_q.base[AccBaseLoBaseWidth+:AccBaseHiBaseWidth] <=
            merged[AccBaseHiBaseLsb+:AccBaseHiBaseWidth];
      end
      if (hit(apb_paddr, RegAccSize)) begin
        window_q.size <= merged[AccSizeSizeLsb+:AccSizeSizeWidth];
      end
    end
  end

  // Access table commands
  logic acc_cmd_write;

  assign acc_cmd_write = do_write && hit(apb_paddr, RegAccCmd);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_commit_q       <= 1'b0;
      acc_read_q         <= 1'b0;
      acc_read_pending_q <= 1'b0;
      acc_inject_q       <= 1'b0;
      acc_parity_err_q   <= 1'b0;
    end else begin
      acc_commit_q <= acc_cmd_write && !acc_busy && written[AccCmdCommitLsb];
      acc_read_q <= acc_cmd_write && !acc_busy && !written[AccCmdCommitLsb] &&
          written[AccCmdReadLsb];
      if (acc_read_q) begin
        acc_read_pending_q <= 1'b1;
      end else if (acc_prog.rd_valid) begin
        acc_read_pending_q <= 1'b0;
      end
      if (acc_read_pending_q && acc_prog.rd_valid) begin
        acc_parity_err_q <= acc_prog.rd_parity_err;
      end
      if (acc_commit_q) begin
        acc_inject_q <= 1'b0;
      end else if (acc_cmd_write) begin
        acc_inject_q <= merged[AccCmdInjectParityLsb];
      end
    end
  end

  assign acc_prog.commit = acc_commit_q;
  assign acc_prog.index = acc_index_q;
  assign acc_prog.staged = window_q;
  assign acc_prog.rd_req = acc_read_q;
  assign acc_prog.inject_parity = acc_inject_q;

  // Event counter controls
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_index_q <= '0;
    end else if (do_write && hit(apb_paddr, RegEvtIndex)) begin
      evt_index_q <= merged[EvtIndexIndexLsb+:EvtIndexIndexWidth];
    end
  end

  always_comb begin
    count_clear = '0;
    if (do_write && counts_hit) begin
      count_clear[counts_index] = 1'b1;
    end
    if (do_write && hit(apb_paddr, RegEvtCount)) begin
      count_clear[evt_index_q] = 1'b1;
    end
    if (do_write && hit(apb_paddr, RegEvtClear) && written[EvtClearAllLsb]) begin
      count_clear = '1;
    end
  end

  assign first_clear = do_write && hit(apb_paddr, RegFirstErr) && written[FirstErrValidLsb];

  qtm_csr_events #(
      .NumEvents(NumEvents)
  ) events_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .evt_i(evt_i),
      .member_halt_i(member_ctl.halt_req),
      .cfg_parity_err_i(check.fatal),
      .count_clear_i(count_clear),
      .error_mask_i(first_err_mask_q),
      .first_clear_i(first_clear),
      .counts_o(counts),
      .first_valid_o(first_valid),
      .first_more_o(first_more),
      .first_code_o(first_code),
      .first_source_o(first_source),
      .first_info_o(first_info),
      .halt_member_o(halt_member),
      .halt_fatal_o(halt_fatal),
      .halt_cfg_parity_o(halt_cfg_parity),
      .halt_code_o(halt_code),
      .halt_source_o(halt_source),
      .halt_info_o(halt_info)
  );

  // Slice-visible registers
  qtm_csr_local local_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(node_id_q),
      .live_i(member.live),
      .local_regs(local_regs),
      .rdv_regs(rdv_regs)
  );

endmodule
