// PIO voter execution stage

(* keep_hierarchy = "yes" *)
module qtm_pio_exec
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,
    input logic phase_n_i,
    input logic [TimerWidth-1:0] read_timeout_i,
    input logic op_valid_i,
    // The ID is answered by the slice port
    /* verilator lint_off UNUSEDSIGNAL */
    input pio_op_t op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumSlices-1:0][PioDataWidth-1:0] slice_data_i,
    input logic [NumSlices-1:0] slice_parity_i,
    output logic op_ready_o,
    qtm_tx_req_if.src tx_req,
    input logic done_parity_i,
    qtm_local_if.mgr local_reg,
    qtm_inb_op_if.src rdval_op,
    qtm_rdrsp_if.dst fabric_rsp,
    qtm_rdrsp_if.dst fail0,
    qtm_rdrsp_if.dst fail1,
    qtm_rdrsp_if.dst fail2,
    output logic evt_valid_o,
    output evt_code_e evt_code_o,
    output logic [23:0] evt_info_o,
    input logic evt_ack_i,
    output logic fatal_o,
    output logic parity_error_o,
    output logic [1:0] request_z_o,
    output exec_control_t control_o
);

  typedef enum logic [2:0] {
    XIdle     = 3'd0,
    XSend     = 3'd1,
    XAlloc    = 3'd2,
    XResponse = 3'd3,
    XLocalReq = 3'd4,
    XLocalRsp = 3'd5,
    XPush     = 3'd6
  } exec_state_e;

  localparam int unsigned LaneWidth = $clog2(PioStrbWidth);
  localparam logic [1:0] RailGood = 2'b01;
  localparam int unsigned RequestPairs = $bits(tx_req_t) + 3;
  localparam int unsigned RequestTreePairs = RequestPairs + 1 + (RequestPairs % 2);

  exec_state_e state_q;
  exec_state_e state_d;
  logic write_q;
  tx_req_t req_q;
  tx_req_t req_d;
  tx_req_t req_check_q;
  tx_req_t req_check_d;
  logic [RequestPairs-1:0][1:0] request_pairs;
  logic [RequestTreePairs-1:0][1:0] request_rails;
  logic request_held;
  logic send_q;
  logic local_req_q;
  logic push_q;
  logic [PioLocalWidth-1:0] local_addr_q;
  logic [PioDataWidth-1:0] local_wdata_q;
  logic [NumSlices-1:0][PioDataWidth-1:0] local_slice_wdata_q;
  logic [PioStrbWidth-1:0] local_strb_q;
  logic local_parity_q;
  logic [NumSlices-1:0] local_slice_parity_q;
  logic local_error;
  logic [NumSlices-1:0] slice_error;
  logic [LaneWidth-1:0] lane_q;
  logic [2:0] size_q;
  logic [PioDataWidth-1:0] value_q;
  logic value_err_q;
  logic [PioDataWidth-1:0] value_d;
  logic value_err_d;
  logic value_parity_q;
  logic value_parity_d;
  logic size_parity_q;
  logic [PioStrbWidth-1:0] rsp_byte_parity;
  logic [PioStrbWidth-1:0] rsp_byte_kept;
  logic read_error;
  logic [TimerWidth-1:0] timer_q;
  logic read_sent_q;
  logic [PendingWidth-1:0] pending_q;
  logic [PendingWidth-1:0] skip_q;
  logic [SeqWidth-1:0] seq_q;
  logic [TagWidth-1:0] tag_q;
  logic evt_valid_q;
  logic [23:0] evt_info_q;
  logic read_fail;
  logic [DropWidth-1:0] drop_count_q;
  logic [NodeWidth-1:0] drop_node_q;
  logic drop_taken;

  logic free;
  logic load;
  logic sink;
  /* verilator lint_off UNUSEDSIGNAL */
  pio_op_t op;
  /* verilator lint_on UNUSEDSIGNAL */
  pio_region_e region;
  logic invalid;
  logic tx_fire;
  logic timer_done;
  logic rsp_valid_q;
  logic [NodeWidth-1:0] rsp_node_q;
  logic [SeqWidth-1:0] rsp_seq_q;
  logic [TagWidth-1:0] rsp_tag_q;
  logic [LenWidth-1:0] rsp_len_q;
  logic [PioDataWidth-1:0] rsp_data_q;
  logic rsp_err_q;
  logic rsp_parity_q;
  logic [2:0] fail_valid_q;
  logic [2:0][SeqWidth-1:0] fail_seq_q;
  logic [2:0][TagWidth-1:0] fail_tag_q;
  logic [2:0] fail_parity_q;
  logic rsp_code_error;
  logic [2:0] fail_code_error;
  logic done_code_error;
  logic rsp_match;
  logic rsp_bad;
  logic rsp_drop;
  logic fail_match;
  logic [PioDataWidth-1:0] length_mask;

  assign op = op_i;
  assign region = pio_region_e'(op.addr[PioRegionLsb+:2]);
  assign invalid = op.err || (region == PIO_REGION_INVALID) ||
      (!op.write && (region == PIO_REGION_IRQ));

  // Build the packet request twice
  qtm_pio_vote_request u_request_a (
      .op_i (op),
      .req_o(req_d)
  );

  qtm_pio_vote_request u_request_b (
      .op_i (op),
      .req_o(req_check_d)
  );

  // Take the next op once the current one is done
  always_comb begin
    free = 1'b0;
    case (state_q)
      XIdle:                        free = 1'b1;
      XSend:                        free = tx_req.ready && write_q;
      XLocalReq:                    free = local_reg.req_ready && write_q;
      XPush:                        free = rdval_op.ready;
      XAlloc, XResponse, XLocalRsp: free = 1'b0;
      default:                      free = 1'b0;
    endcase
  end

  assign op_ready_o = free;
  assign load = op_valid_i && free;
  assign sink = load && invalid && op.write;
  assign tx_fire = tx_req.valid && tx_req.ready;
  assign timer_done = (timer_q == '0) && !read_sent_q;

  // Register the responses before matching them
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      fail_valid_q <= 3'b000;
    end else begin
      rsp_valid_q  <= fabric_rsp.valid;
      fail_valid_q <= {fail2.valid, fail1.valid, fail0.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_node_q <= fabric_rsp.node;
    rsp_seq_q <= fabric_rsp.seq;
    rsp_tag_q <= fabric_rsp.tag;
    rsp_len_q <= fabric_rsp.len;
    rsp_data_q <= fabric_rsp.data;
    rsp_err_q <= fabric_rsp.err;
    rsp_parity_q <= fabric_rsp.parity;
    fail_seq_q <= {fail2.seq, fail1.seq, fail0.seq};
    fail_tag_q <= {fail2.tag, fail1.tag, fail0.tag};
    fail_parity_q <= {fail2.parity, fail1.parity, fail0.parity};
  end

  // Check the parity of each response and failure, and match none that fails
  assign rsp_code_error = rsp_valid_q && (^{rsp_node_q, rsp_seq_q, rsp_tag_q, rsp_len_q,
      rsp_data_q, rsp_err_q, rsp_parity_q});

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      fail_code_error[i] = fail_valid_q[i] && (^{fail_seq_q[i], fail_tag_q[i], fail_parity_q[i]});
    end
  end

  // Check each allocation result as it arrives
  assign done_code_error = tx_req.done_valid &&
      (^{tx_req.done_seq, tx_req.done_tag, done_parity_i});

  assign rsp_match = rsp_valid_q && !rsp_code_error && (rsp_node_q == req_q.dst) &&
      (rsp_seq_q == seq_q) && (rsp_tag_q == tag_q);
  assign rsp_bad = rsp_err_q || (rsp_len_q != req_q.len);
  assign rsp_drop = rsp_valid_q && !(state_q == XResponse && rsp_match);
  assign fail_match = (fail_valid_q[0] && !fail_code_error[0] && (fail_seq_q[0] == seq_q) &&
      (fail_tag_q[0] == tag_q)) || (fail_valid_q[1] && !fail_code_error[1] &&
      (fail_seq_q[1] == seq_q) && (fail_tag_q[1] == tag_q)) || (fail_valid_q[2] &&
      !fail_code_error[2] && (fail_seq_q[2] == seq_q) && (fail_tag_q[2] == tag_q));

  // Predict the parity of a read value from the response bytes that survive the shift
  always_comb begin
    for (int unsigned i = 0; i < PioStrbWidth; i++) begin
      rsp_byte_parity[i] = ^rsp_data_q[8*i+:8];
      rsp_byte_kept[i]   = (i < (32'd1 << size_q)) && ((i + 32'(lane_q)) < PioStrbWidth);
    end
  end

  always_comb begin
    length_mask = '0;
    for (int unsigned i = 0; i < PioStrbWidth; i++) begin
      length_mask[8*i+:8] = {8{i < (32'd1 << size_q)}};
    end
  end

  // Step the state
  always_comb begin
    state_d        = state_q;
    value_d        = value_q;
    value_err_d    = value_err_q;
    value_parity_d = value_parity_q;
    read_fail      = 1'b0;
    case (state_q)
      XIdle, XPush, XSend, XLocalReq: begin
        if (free) begin
          state_d = XIdle;
        end
        if (state_q == XSend && tx_req.ready && !write_q) begin
          state_d = XAlloc;
        end
        if (state_q == XLocalReq && local_reg.req_ready && !write_q) begin
          state_d = XLocalRsp;
        end
        if (load && !sink) begin
          if (invalid) begin
            state_d        = XPush;
            value_d        = '0;
            value_err_d    = 1'b1;
            value_parity_d = 1'b1;
          end else if (region == PIO_REGION_LOCAL) begin
            state_d = XLocalReq;
          end else begin
            state_d = XSend;
          end
        end
      end
      XAlloc: begin
        if (timer_done) begin
          state_d        = XPush;
          value_d        = '0;
          value_err_d    = 1'b1;
          value_parity_d = 1'b1;
          read_fail      = 1'b1;
        end else if (tx_req.done_valid && skip_q == '0) begin
          state_d = XResponse;
        end
      end
      XResponse: begin
        if (rsp_match) begin
          state_d        = XPush;
          value_err_d    = rsp_bad;
          value_d        = rsp_bad ? '0 : ((rsp_data_q & length_mask) << {lane_q, 3'b000});
          value_parity_d = rsp_bad || (^(rsp_byte_parity & rsp_byte_kept));
          read_fail      = rsp_bad;
        end else if (fail_match || timer_done) begin
          state_d        = XPush;
          value_d        = '0;
          value_err_d    = 1'b1;
          value_parity_d = 1'b1;
          read_fail      = 1'b1;
        end
      end
      XLocalRsp: begin
        if (local_reg.rsp_valid) begin
          state_d        = XPush;
          value_err_d    = local_reg.rsp_err;
          value_d        = local_reg.rsp_err ? '0 : local_reg.rsp_rdata;
          value_parity_d = local_reg.rsp_err || (^local_reg.rsp_rdata);
        end
      end
      default: state_d = XIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= XIdle;
      value_err_q <= 1'b0;
      fatal_o     <= 1'b0;
    end else begin
      state_q     <= state_d;
      value_err_q <= value_err_d;
      fatal_o     <= state_q > XPush;
    end
  end

  // Decode the offering states again into flags of their own, to check the valids
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      send_q      <= 1'b0;
      local_req_q <= 1'b0;
      push_q      <= 1'b0;
    end else begin
      send_q      <= state_d == XSend;
      local_req_q <= state_d == XLocalReq;
      push_q      <= state_d == XPush;
    end
  end

  // Hold the op being executed
  always_ff @(posedge clk_i) begin
    value_q        <= value_d;
    value_parity_q <= value_parity_d;
    if (load && !sink) begin
      write_q              <= op.write;
      req_q                <= req_d;
      req_check_q          <= req_check_d;
      local_addr_q         <= op.addr[PioLocalWidth-1:0];
      local_wdata_q        <= op.data;
      local_slice_wdata_q  <= slice_data_i;
      local_strb_q         <= op.strb;
      local_parity_q       <= ^{op.write, op.addr[PioLocalWidth-1:0], op.data, op.strb};
      local_slice_parity_q <= slice_parity_i;
      lane_q               <= op.addr[LaneWidth-1:0];
      size_q               <= op.size;
      size_parity_q        <= ^op.size;
    end
    if (state_q == XAlloc && tx_req.done_valid && skip_q == '0) begin
      seq_q <= tx_req.done_seq;
      tag_q <= tx_req.done_tag;
    end
  end

  // Count allocation results still owed, to find the read's own
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      skip_q    <= '0;
    end else begin
      pending_q <= pending_q + PendingWidth'(tx_fire) - PendingWidth'(tx_req.done_valid);
      if (tx_fire && !write_q) begin
        skip_q <= pending_q - PendingWidth'(tx_req.done_valid);
      end else if (state_q == XAlloc && tx_req.done_valid && skip_q != '0) begin
        skip_q <= skip_q - PendingWidth'(1'b1);
      end
    end
  end

  // Run the response timer from the cycle after the request handshake
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_sent_q <= 1'b0;
      timer_q     <= '0;
    end else begin
      read_sent_q <= tx_fire && !write_q;
      if (read_sent_q) begin
        timer_q <= read_timeout_i;
      end else if (!timer_done) begin
        timer_q <= timer_q - TimerWidth'(1'b1);
      end
    end
  end

  // Keep one read failure event until the voter takes it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_info_q  <= '0;
    end else if (read_fail) begin
      evt_valid_q <= 1'b1;
      evt_info_q  <= {16'd0, req_q.dst};
    end else if (evt_ack_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  // Count the discarded responses still to be reported, behind the read failure
  assign drop_taken = evt_ack_i && !evt_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else if (rsp_drop && !drop_taken) begin
      // Hold at the limit rather than wrap; the checker flags a response lost this way
      if (drop_count_q != '1) begin
        drop_count_q <= drop_count_q + DropWidth'(1'b1);
      end
    end else if (!rsp_drop && drop_taken) begin
      drop_count_q <= drop_count_q - DropWidth'(1'b1);
    end
  end

  // Waiting drops are reported with the source of the latest one
  always_ff @(posedge clk_i) begin
    if (rsp_drop) begin
      drop_node_q <= rsp_node_q;
    end
  end

  assign evt_valid_o  = evt_valid_q || (drop_count_q != '0);
  assign evt_code_o   = evt_valid_q ? EVT_PIO_READ_FAIL : EVT_RX_DROP;
  assign evt_info_o   = evt_valid_q ? evt_info_q : {16'd0, drop_node_q};

  // Pair both requests while one is offered and while its read is answered
  assign request_held = tx_req.valid || state_q == XAlloc || state_q == XResponse;

  always_comb begin
    for (int unsigned i = 0; i < $bits(tx_req_t); i++) begin
      request_pairs[i] = request_held ? {req_q[i], !req_check_q[i]} : RailGood;
    end
    request_pairs[$bits(tx_req_t)]   = {tx_req.valid, !(rst_ni && send_q)};
    request_pairs[$bits(tx_req_t)+1] = {local_reg.req_valid, !(rst_ni && local_req_q)};
    request_pairs[$bits(tx_req_t)+2] = {rdval_op.valid, !(rst_ni && push_q)};
  end

  // Invert the pairs in odd cycles and add one or two phase pairs, so that
  // the tree's output changes with the phase while its data is steady
  always_comb begin
    for (int unsigned i = 0; i < RequestPairs; i++) begin
      request_rails[i] = request_pairs[i] ^ {2{phase_i}};
    end
    request_rails[RequestPairs] = {phase_i, phase_n_i};
    if (RequestTreePairs > RequestPairs + 1) begin
      request_rails[RequestTreePairs-1] = {phase_n_i, phase_i};
    end
  end

  qtm_tworail_tree #(
      .Num(RequestTreePairs)
  ) u_request_tree (
      .rails_i(request_rails),
      .z_o    (request_z_o)
  );

  // Check the register access while it is offered
  assign local_error = ^{write_q, local_addr_q, local_wdata_q, local_strb_q, local_parity_q};

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slice_error[s] = ^{local_slice_wdata_q[s], local_slice_parity_q[s]};
    end
  end

  // Check the read value and its length while it is offered
  assign read_error = (^{value_q, value_err_q, value_parity_q}) || (^{size_q, size_parity_q});

  assign parity_error_o = ((state_q == XLocalReq) && (local_error || (|slice_error))) ||
      ((state_q == XPush) && read_error) || rsp_code_error || (|fail_code_error) ||
      done_code_error;

  // Drive the outputs, all valids low in reset
  // Show the registers that the other copy must match
  always_comb begin
    control_o              = '0;
    control_o.state        = state_q;
    control_o.send         = send_q;
    control_o.local_req    = local_req_q;
    control_o.push         = push_q;
    control_o.value_err    = value_err_q;
    control_o.timer        = timer_q;
    control_o.read_sent    = read_sent_q;
    control_o.pending      = pending_q;
    control_o.skip         = skip_q;
    control_o.evt_valid    = evt_valid_q;
    control_o.evt_info     = evt_info_q;
    control_o.drop_count   = drop_count_q;
    control_o.rsp_valid    = rsp_valid_q;
    control_o.fail_valid   = fail_valid_q;
    control_o.fatal        = fatal_o;
    control_o.parity_error = parity_error_o;
    if (state_q == XResponse) begin
      control_o.seq = seq_q;
      control_o.tag = tag_q;
    end
    if (drop_count_q != '0) begin
      control_o.drop_node = drop_node_q;
    end
  end

  assign tx_req.valid = rst_ni && state_q == XSend;
  assign tx_req.req = req_q;
  assign tx_req.pio = 1'b1;
  assign tx_req.port = 1'b0;

  assign local_reg.req_valid = rst_ni && state_q == XLocalReq;
  assign local_reg.req_write = write_q;
  assign local_reg.req_addr = local_addr_q;
  assign local_reg.req_wdata = local_wdata_q;
  assign local_reg.req_slice_wdata = local_slice_wdata_q;
  assign local_reg.req_strb = local_strb_q;

  always_comb begin
    rdval_op.op      = '0;
    rdval_op.op.kind = INB_RDVAL;
    rdval_op.op.len  = LenWidth'(1'b1) << size_q;
    rdval_op.op.data = {64'd0, value_q};
    rdval_op.op.err  = value_err_q;
    rdval_op.valid   = rst_ni && state_q == XPush;
  end

endmodule
