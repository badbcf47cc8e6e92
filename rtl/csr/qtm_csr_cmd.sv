// Membership, slice, destination and port commands

module qtm_csr_cmd
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    qtm_csr_bus_if.regs bus,

    input logic enable_i,
    input logic halt_i,

    // Membership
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

    // Destination table
    qtm_node_upd_if.src node_upd,

    // Fabric port state
    qtm_port_ctl_if.ctl port0_ctl,
    qtm_port_ctl_if.ctl port1_ctl
);

  typedef logic [ApbAddrWidth-1:0] addr_t;

  // Register access
  function automatic logic hit(input addr_t address, input int unsigned offset);
    return 32'(address) == offset;
  endfunction

  logic do_write;
  logic [ApbDataWidth-1:0] written;
  logic [ApbDataWidth-1:0] merged;

  assign do_write = bus.write;
  assign written  = bus.written;
  assign merged   = bus.merged;

  // Registers
  logic [PortCmdUpWidth-1:0] port_up_q;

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

  // Gather slice port status
  assign soft_reset_done = {
    slice2_ctl.soft_reset_done, slice1_ctl.soft_reset_done, slice0_ctl.soft_reset_done
  };
  assign slice_in_reset = {slice2_ctl.in_reset, slice1_ctl.in_reset, slice0_ctl.in_reset};
  assign slice_busy = {slice2_ctl.busy, slice1_ctl.busy, slice0_ctl.busy};
  assign slice_fenced = ~(member.live | member.joining);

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
    bus.rdata = '0;
    bus.hit   = 1'b1;
    case (bus.addr)
      addr_t'(RegLive): bus.rdata[LiveMaskLsb+:LiveMaskWidth] = member.live;
      addr_t'(RegProbation): bus.rdata[ProbationMaskLsb+:ProbationMaskWidth] = member.probation;
      addr_t'(RegJoining): begin
        bus.rdata[JoiningMaskLsb+:JoiningMaskWidth] = member.joining;
        bus.rdata[JoiningStartedLsb+:JoiningStartedWidth] = member.joining & join_started_i;
      end
      addr_t'(RegStatus): begin
        bus.rdata[StatusLiveLsb+:StatusLiveWidth] = member.live;
        bus.rdata[StatusJoiningLsb+:StatusJoiningWidth] = member.joining;
        bus.rdata[StatusProbationLsb+:StatusProbationWidth] = member.probation;
        bus.rdata[StatusModeLsb+:StatusModeWidth] = live_count;
        bus.rdata[StatusEnableLsb] = enable_i;
        bus.rdata[StatusHaltLsb] = halt_i;
      end
      addr_t'(RegSliceCtl): begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          bus.rdata[SliceCtlStride*slice+SliceCtlSoftResetLsb] = soft_reset_q[slice];
          bus.rdata[SliceCtlStride*slice+SliceCtlInResetLsb] = slice_in_reset[slice];
          bus.rdata[SliceCtlStride*slice+SliceCtlBusyLsb] = slice_busy[slice];
        end
      end
      addr_t'(RegDestCmd): begin
        bus.rdata[DestCmdNodeLsb+:DestCmdNodeWidth] = dest_node_q;
        bus.rdata[DestCmdPortLsb] = dest_port_q;
        bus.rdata[DestCmdResetLsb] = dest_reset_q;
        bus.rdata[DestCmdBusyLsb] = dest_busy_q;
      end
      addr_t'(RegPortCmd):
      bus.rdata[PortCmdDownLsb+:PortCmdDownWidth] = {port1_ctl.down, port0_ctl.down};
      default: bus.hit = 1'b0;
    endcase
  end

  // Fabric port return to service
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_up_q <= '0;
    end else begin
      port_up_q <= (do_write && hit(bus.addr, RegPortCmd)) ? written[PortCmdUpLsb+:PortCmdUpWidth] :
          '0;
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
      live_we_q      <= do_write && hit(bus.addr, RegLive) && !enable_i;
      probation_we_q <= do_write && hit(bus.addr, RegProbation);
      if (do_write && hit(bus.addr, RegLive)) begin
        live_wdata_q <= merged[LiveMaskLsb+:LiveMaskWidth];
      end
      if (do_write && hit(bus.addr, RegProbation)) begin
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

  assign slice_write = do_write && hit(bus.addr, RegSliceCtl);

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
      bus.addr, RegJoining
  ) && enable_i && !halt_i && $onehot(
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
  assign sw_voteout.reason = '{default: VO_SOFTWARE};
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
    end else if (do_write && hit(bus.addr, RegDestCmd)) begin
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

endmodule
