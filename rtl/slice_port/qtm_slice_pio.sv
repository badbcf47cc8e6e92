// Slice PIO subordinate

module qtm_slice_pio
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic block_i,
    input logic usable_i,
    input logic joining_i,

    input  logic                    pio_awvalid,
    output logic                    pio_awready,
    input  logic [  PioIdWidth-1:0] pio_awid,
    input  logic [PioAddrWidth-1:0] pio_awaddr,
    input  logic [             7:0] pio_awlen,
    input  logic [             2:0] pio_awsize,
    input  logic [             1:0] pio_awburst,
    input  logic                    pio_wvalid,
    output logic                    pio_wready,
    input  logic [PioDataWidth-1:0] pio_wdata,
    input  logic [PioStrbWidth-1:0] pio_wstrb,
    input  logic                    pio_wlast,
    output logic                    pio_bvalid,
    input  logic                    pio_bready,
    output logic [  PioIdWidth-1:0] pio_bid,
    output logic [             1:0] pio_bresp,
    input  logic                    pio_arvalid,
    output logic                    pio_arready,
    input  logic [  PioIdWidth-1:0] pio_arid,
    input  logic [PioAddrWidth-1:0] pio_araddr,
    input  logic [             7:0] pio_arlen,
    input  logic [             2:0] pio_arsize,
    input  logic [             1:0] pio_arburst,
    output logic                    pio_rvalid,
    input  logic                    pio_rready,
    output logic [  PioIdWidth-1:0] pio_rid,
    output logic [PioDataWidth-1:0] pio_rdata,
    output logic [             1:0] pio_rresp,
    output logic                    pio_rlast,

    output logic    op_valid_o,
    output logic    op_valid_b_o,
    input  logic    op_ready_i,
    input  logic    op_ready_b_i,
    input  logic    phase_i,
    input  logic    phase_n_i,
    output logic [1:0] ready_rail_o,
    output pio_op_t op_o,
    output logic    op_parity_o,

    input  logic                    rdval_valid_i,
    output logic                    rdval_ready_o,
    input  logic [PioDataWidth-1:0] rdval_data_i,
    input  logic                    rdval_err_i,

    output logic marker_o,
    output logic parity_err_o
);

  localparam int unsigned AxLenWidth = 8;
  localparam int unsigned TrackDepth = 4;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] BurstReserved = 2'b11;
  localparam logic [2:0] MaxPioSize = 3'd3;
  localparam int unsigned QueueCountWidth = $clog2(PioQueueDepth + 1);
  localparam logic [QueueCountWidth-1:0] QueueFull = QueueCountWidth'(PioQueueDepth);

  // Captured address, in handshake order
  typedef struct packed {
    logic write;
    logic [PioIdWidth-1:0] id;
    logic [PioAddrWidth-1:0] addr;
    logic [AxLenWidth-1:0] len;
    logic [2:0] size;
    logic addr_ok;
    logic [PioStrbWidth-1:0] lanes;
    logic parity;
  } hold_t;

  typedef struct packed {
    logic [AxLenWidth-1:0] len;
    logic parity;
    pio_op_t op;
  } queue_t;

  typedef struct packed {
    logic [PioIdWidth-1:0] id;
    logic [AxLenWidth-1:0] len;
    logic self_answer;
  } track_t;

  typedef struct packed {
    logic [PioIdWidth-1:0] id;
    logic [1:0] resp;
  } bresp_t;

  typedef struct packed {
    logic [PioIdWidth-1:0] id;
    logic [PioDataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } rbeat_t;

  // Check region, length, size, burst and read alignment
  function automatic logic addr_valid(input logic write,
                                      input logic [PioAddrWidth-1:PioLocalWidth] addr_high,
                                      input logic [2:0] addr_low, input logic [AxLenWidth-1:0] len,
                                      input logic [2:0] size, input logic [1:0] burst);
    logic region_ok;
    logic [2:0] align_mask;
    unique case (pio_region_e'(addr_high[PioRegionLsb+:2]))
      PIO_REGION_LOCAL: region_ok = (addr_high[PioRegionLsb-1:PioLocalWidth] == '0);
      PIO_REGION_MEMORY: region_ok = (addr_high[PioRegionLsb-1:PioNodeLsb+NodeWidth] == '0);
      PIO_REGION_IRQ: region_ok = write && (addr_high[PioRegionLsb-1:PioNodeLsb+NodeWidth] == '0);
      PIO_REGION_INVALID: region_ok = 1'b0;
    endcase
    align_mask = 3'((4'd1 << size[1:0]) - 4'd1);
    return region_ok && (len == '0) && (size <= MaxPioSize) && (burst != BurstReserved) &&
        (write || ((addr_low & align_mask) == '0));
  endfunction

  // Byte lanes of a single transfer
  function automatic logic [PioStrbWidth-1:0] lane_mask(input logic [2:0] low_addr,
                                                        input logic [2:0] size);
    logic [PioStrbWidth-1:0] run;
    logic [2:0] base;
    if (size > MaxPioSize) begin
      return '1;
    end
    run  = PioStrbWidth'((9'd1 << (4'd1 << size[1:0])) - 9'd1);
    base = low_addr & ~3'((4'd1 << size[1:0]) - 4'd1);
    return run << base;
  endfunction

  // Accept only naturally aligned runs of 1, 2, 4 or 8 bytes
  function automatic logic strobe_valid(input logic [PioStrbWidth-1:0] strb);
    case (strb)
      8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80: return 1'b1;
      8'h03, 8'h0c, 8'h30, 8'hc0, 8'h0f, 8'hf0, 8'hff: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  hold_t hold_q;
  logic hold_valid_q;
  logic [AxLenWidth-1:0] wbeat_q;
  logic aw_fire;
  logic ar_fire;
  logic w_fire;
  logic w_final;
  logic hold_done;

  logic op_valid_q;
  queue_t op_q;
  queue_t op_d;
  logic op_free;
  logic op_push;

  logic queue_in_ready;
  logic [QueueCountWidth-1:0] queue_count;
  logic [QueueCountWidth-1:0] queue_count_b_q;
  logic queue_room;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fill level is not needed, readiness says enough
  (* maybe_unused *) logic [$clog2(TrackDepth+1)-1:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_out_valid;
  logic queue_pop;
  logic ready_agree;
  queue_t queue_head;
  logic queue_parity_err;
  logic head_can_go;

  logic track_in_valid;
  logic track_in_ready;
  track_t track_in;
  logic track_out_valid;
  logic track_out_ready;
  track_t track_head;
  logic track_parity_err;

  logic b_in_valid;
  logic b_in_ready;
  bresp_t b_in;
  logic b_out_valid;
  bresp_t b_out;

  logic r_in_valid;
  logic r_in_ready;
  rbeat_t r_in;
  logic r_out_valid;
  rbeat_t r_out;
  logic [AxLenWidth-1:0] rbeat_q;
  logic r_last_beat;
  logic r_self;

  logic skid_rst_n;
  logic w_op_valid;
  logic w_op_parity;
  logic [PioStrbWidth-1:0] w_op_strb;
  logic [PioDataWidth-1:0] w_op_data;

  assign skid_rst_n = rst_ni && !clear_i;

  // Count the op register as part of the queue
  assign queue_room = (queue_count + QueueCountWidth'(op_valid_q)) < QueueFull;

  // Address channel readiness, writes first in a tie. The capture register
  // takes the next address in the cycle that it passes its op on, so
  // awready follows wvalid here.
  assign pio_awready = rst_ni && !block_i && (!hold_valid_q || hold_done);
  assign pio_arready = rst_ni && !block_i && (!hold_valid_q || hold_done) && !pio_awvalid;
  assign aw_fire = pio_awvalid && pio_awready;
  assign ar_fire = pio_arvalid && pio_arready;

  // Write data follows its own address while the queue has room
  assign w_final = (wbeat_q == hold_q.len);
  assign pio_wready = rst_ni && !block_i && hold_valid_q && hold_q.write && queue_room &&
      (!w_final || op_free);
  assign w_fire = pio_wvalid && pio_wready;
  assign hold_done = (w_fire && w_final) ||
      (hold_valid_q && !hold_q.write && queue_room && op_free && !block_i);

  // Capture the address
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      hold_valid_q <= 1'b0;
    end else if (aw_fire || ar_fire) begin
      hold_valid_q <= 1'b1;
    end else if (hold_done) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      hold_q.write <= 1'b1;
      hold_q.id <= pio_awid;
      hold_q.addr <= pio_awaddr;
      hold_q.len <= pio_awlen;
      hold_q.size <= pio_awsize;
      hold_q.addr_ok <= addr_valid(
          1'b1,
          pio_awaddr[PioAddrWidth-1:PioLocalWidth],
          pio_awaddr[2:0],
          pio_awlen,
          pio_awsize,
          pio_awburst
      );
      hold_q.lanes <= lane_mask(pio_awaddr[2:0], pio_awsize);
      hold_q.parity <= ^{1'b1, pio_awid, pio_awsize, pio_awaddr};
    end else if (ar_fire) begin
      hold_q.write <= 1'b0;
      hold_q.id <= pio_arid;
      hold_q.addr <= pio_araddr;
      hold_q.len <= pio_arlen;
      hold_q.size <= pio_arsize;
      hold_q.addr_ok <= addr_valid(
          1'b0,
          pio_araddr[PioAddrWidth-1:PioLocalWidth],
          pio_araddr[2:0],
          pio_arlen,
          pio_arsize,
          pio_arburst
      );
      hold_q.lanes <= lane_mask(pio_araddr[2:0], pio_arsize);
      hold_q.parity <= ^{1'b0, pio_arid, pio_arsize, pio_araddr};
    end
  end

  // Count write beats of the held burst
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      wbeat_q <= '0;
    end else if (w_fire) begin
      wbeat_q <= w_final ? '0 : wbeat_q + 1'b1;
    end
  end

  // Judge the write beat
  assign w_op_valid = hold_q.addr_ok && pio_wlast && strobe_valid(
      pio_wstrb
  ) && ((pio_wstrb & ~hold_q.lanes) == '0);
  assign w_op_strb = w_op_valid ? pio_wstrb : '0;
  assign w_op_data = w_op_valid ? pio_wdata : '0;
  assign w_op_parity = hold_q.parity ^ !w_op_valid ^ (w_op_valid && (^{pio_wstrb, pio_wdata}));

  // Form the op
  always_comb begin
    op_d.len = hold_q.len;
    op_d.op.write = hold_q.write;
    op_d.op.id = hold_q.id;
    op_d.op.size = hold_q.size;
    op_d.op.addr = hold_q.addr;
    if (hold_q.write) begin
      op_d.op.err  = !w_op_valid;
      op_d.op.strb = w_op_strb;
      op_d.op.data = w_op_data;
      op_d.parity  = w_op_parity;
    end else begin
      op_d.op.err  = !hold_q.addr_ok;
      op_d.op.strb = hold_q.addr_ok ? hold_q.lanes : '0;
      op_d.op.data = '0;
      op_d.parity  = hold_q.parity ^ !hold_q.addr_ok ^ (hold_q.addr_ok && (^hold_q.lanes));
    end
  end

  // Recognise the join marker, a valid write to the join register
  localparam int unsigned WordLsb = $clog2(PioStrbWidth);

  // Only the flags and the address take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_marker(input pio_op_t op);
    return op.write && !op.err && (op.addr[PioRegionLsb+:2] == PIO_REGION_LOCAL) &&
        (op.addr[PioRegionLsb-1:PioLocalWidth] == '0) &&
        (op.addr[PioLocalWidth-1:WordLsb] ==
         qtm_reg_pkg::LocRegJoin[PioLocalWidth-1:WordLsb]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic marker_in_q;
  logic marker_out_q;
  logic marker_push;
  logic marker_pop;
  logic after_marker;

  // Op register ahead of the queue
  assign op_push = op_valid_q && queue_in_ready && (!op_q.op.write || b_in_ready) && !block_i;
  assign op_free = !op_valid_q || op_push;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      op_valid_q <= 1'b0;
    end else if (op_free) begin
      op_valid_q <= hold_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_free && hold_done) begin
      op_q <= op_d;
    end
  end

  // Post the write response on queue entry
  assign b_in_valid = op_push && op_q.op.write;
  assign b_in.id = op_q.op.id;
  assign b_in.resp = (op_q.op.err || !(usable_i || after_marker)) ? RespSlverr : RespOkay;

  // A joining slice's marker and the ops behind it are answered OKAY, earlier ops SLVERR
  assign marker_push = op_push && joining_i && !marker_in_q && is_marker(op_q.op);
  assign after_marker = joining_i && (marker_in_q || is_marker(op_q.op));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || !joining_i) begin
      marker_in_q <= 1'b0;
    end else if (marker_push) begin
      marker_in_q <= 1'b1;
    end
  end

  // Sixteen ops, the queue depth that the specification gives each slice
  qtm_fifo #(
      .Width($bits(queue_t)),
      .Depth(PioQueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .in_valid_i  (op_push),
      .in_ready_o  (queue_in_ready),
      .in_data_i   (op_q),
      .out_valid_o (queue_out_valid),
      .out_ready_i (queue_pop),
      .out_data_o  (queue_head),
      .count_o     (queue_count),
      .parity_err_o(queue_parity_err)
  );

  // Present the head to the voter, or drain it while the slice is not usable. A joining slice
  // drains up to its marker and keeps the ops behind it until the join commits.
  assign head_can_go = queue_out_valid && !block_i && (queue_head.op.write || track_in_ready) &&
      !(joining_i && marker_out_q);
  assign op_valid_o = head_can_go && usable_i;

  // Count the queue again for the voter's second valid line, so that a fault
  // in one count or on one line shows as two different valids
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      queue_count_b_q <= '0;
    end else if (op_push && !queue_pop) begin
      queue_count_b_q <= queue_count_b_q + 1'b1;
    end else if (queue_pop && !op_push) begin
      queue_count_b_q <= queue_count_b_q - 1'b1;
    end
  end

  assign op_valid_b_o = (queue_count_b_q != '0) && !block_i &&
      (queue_head.op.write || track_in_ready) && !(joining_i && marker_out_q) && usable_i;
  assign op_o = queue_head.op;
  assign op_parity_o = queue_head.parity;

  // Pop only on a ready that both voter cores give
  qtm_copy_check #(
      .Width(1)
  ) u_ready_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .phase_n_i(phase_n_i),
      .a_i      (op_ready_i),
      .b_i      (op_ready_b_i),
      .agree_o  (ready_agree),
      .rail_o   (ready_rail_o)
  );

  assign queue_pop = head_can_go && ((op_ready_i && ready_agree) || !usable_i);
  assign marker_pop = queue_pop && !usable_i && joining_i && is_marker(queue_head.op);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || !joining_i) begin
      marker_out_q <= 1'b0;
    end else if (marker_pop) begin
      marker_out_q <= 1'b1;
    end
  end

  assign marker_o = marker_pop;

  // Track reads that owe a response
  assign track_in_valid = queue_pop && !queue_head.op.write;
  assign track_in.id = queue_head.op.id;
  assign track_in.len = queue_head.len;
  assign track_in.self_answer = !usable_i;

  // Reads leave the queue into this record and wait for their value. It stays small because a
  // full record only holds later reads in the queue, which keeps the op order.
  qtm_fifo #(
      .Width($bits(track_t)),
      .Depth(TrackDepth)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .in_valid_i  (track_in_valid),
      .in_ready_o  (track_in_ready),
      .in_data_i   (track_in),
      .out_valid_o (track_out_valid),
      .out_ready_i (track_out_ready),
      .out_data_o  (track_head),
      .count_o     (track_count),
      .parity_err_o(track_parity_err)
  );

  // Build read beats from the voted value or answer them here
  assign r_self = track_head.self_answer || !usable_i;
  assign r_last_beat = (rbeat_q == track_head.len);
  assign r_in_valid = track_out_valid && !block_i && (r_self || rdval_valid_i);
  assign r_in.id = track_head.id;
  assign r_in.last = r_last_beat;
  assign r_in.resp = (r_self || rdval_err_i || (track_head.len != '0)) ? RespSlverr : RespOkay;
  assign r_in.data = (r_self || rdval_err_i) ? '0 : rdval_data_i;
  assign track_out_ready = r_in_valid && r_in_ready && r_last_beat;
  assign rdval_ready_o = track_out_valid && !block_i && !r_self && r_in_ready && r_last_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      rbeat_q <= '0;
    end else if (r_in_valid && r_in_ready) begin
      rbeat_q <= r_last_beat ? '0 : rbeat_q + 1'b1;
    end
  end

  // Response registers
  qtm_reg_slice #(
      .Width($bits(bresp_t))
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (skid_rst_n),
      .in_valid_i (b_in_valid),
      .in_ready_o (b_in_ready),
      .in_data_i  (b_in),
      .out_valid_o(b_out_valid),
      .out_ready_i(pio_bready && !block_i),
      .out_data_o (b_out)
  );

  qtm_reg_slice #(
      .Width($bits(rbeat_t))
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (skid_rst_n),
      .in_valid_i (r_in_valid),
      .in_ready_o (r_in_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_out_valid),
      .out_ready_i(pio_rready && !block_i),
      .out_data_o (r_out)
  );

  // Hold responses back while the port or the hub is in reset. The response registers only clear
  // at the edge that samples rst_ni, so their valids are gated with it as well.
  assign pio_bvalid = b_out_valid && !block_i && rst_ni;
  assign pio_bid = b_out.id;
  assign pio_bresp = b_out.resp;
  assign pio_rvalid = r_out_valid && !block_i && rst_ni;
  assign pio_rid = r_out.id;
  assign pio_rdata = r_out.data;
  assign pio_rresp = r_out.resp;
  assign pio_rlast = r_out.last;

  assign parity_err_o = queue_parity_err || track_parity_err;

endmodule
