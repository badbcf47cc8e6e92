// PIO voter packet request

(* keep_hierarchy = "yes" *)
module qtm_pio_vote_request
  import qtm_pkg::*;
(
    // The ID is answered by the slice port
    /* verilator lint_off UNUSEDSIGNAL */
    input  pio_op_t op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tx_req_t req_o
);

  localparam int unsigned LaneWidth = $clog2(PioStrbWidth);

  pio_region_e region;
  logic lane_found;
  logic [LaneWidth-1:0] first_lane;
  logic [LenWidth-1:0] write_len;

  assign region = pio_region_e'(op_i.addr[PioRegionLsb+:2]);

  // Find the first strobed lane and the byte count
  always_comb begin
    first_lane = '0;
    write_len  = '0;
    lane_found = 1'b0;
    for (int unsigned i = 0; i < PioStrbWidth; i++) begin
      if (op_i.strb[i] && !lane_found) begin
        first_lane = LaneWidth'(i);
        lane_found = 1'b1;
      end
    end
    for (int unsigned i = 0; i < PioStrbWidth; i++) begin
      write_len = write_len + LenWidth'(op_i.strb[i]);
    end
  end

  // Build the packet request
  always_comb begin
    req_o          = '0;
    req_o.dst      = op_i.addr[PioNodeLsb+:NodeWidth];
    req_o.has_slot = 1'b0;
    if (op_i.write) begin
      req_o.ptype = (region == PIO_REGION_IRQ) ? PKT_INTERRUPT : PKT_WRITE;
      req_o.addr  = {op_i.addr[FabAddrWidth-1:LaneWidth], first_lane};
      req_o.len   = write_len;
      req_o.data  = op_i.data >> {first_lane, 3'b000};
    end else begin
      req_o.ptype = PKT_READ_REQ;
      req_o.addr  = op_i.addr[FabAddrWidth-1:0];
      req_o.len   = LenWidth'(1'b1) << op_i.size;
    end
  end

endmodule
