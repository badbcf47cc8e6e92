// Read comparator release order

module qtm_read_cmp_release
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             halt_i,
    input  logic                             open_i,
    input  logic             [SlotWidth-1:0] open_slot_i,
    input  logic                             open_port_i,
    input  logic             [ NumSlots-1:0] decided_i,
    output logic                             read_o,
    output logic             [SlotWidth-1:0] read_slot_o,
    output logic                             check_o,
    input  desc_t                            read_desc_i,
           qtm_tx_req_if.src                 rsp,
    output logic                             sent_o,
    output logic             [SlotWidth-1:0] sent_slot_o,
    output logic                             fatal_o
);

  localparam int unsigned CountWidth = $clog2(NumSlots + 1);

  logic [NumPorts-1:0] push;
  logic [NumPorts-1:0] in_ready;
  logic [NumPorts-1:0] head_valid;
  logic [NumPorts-1:0][SlotWidth-1:0] head_slot;
  logic [NumPorts-1:0] pop;
  logic [NumPorts-1:0] parity_err;
  logic [NumPorts-1:0] candidate;
  logic [NumPorts-1:0][CountWidth-1:0] count;
  logic load;
  logic advance;
  logic pick;
  logic prefer_q;
  logic fill_q;
  logic fill_port_q;
  logic [SlotWidth-1:0] fill_slot_q;
  logic valid_q;
  tx_req_t req_q;
  logic port_q;
  tx_req_t next_req;

  // Queue the slots of each transmitter in acceptance order
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign push[p] = open_i && (open_port_i == 1'(p));

    // One entry per slot, since every slot can wait here for its verdict
    qtm_fifo #(
        .Width(SlotWidth),
        .Depth(NumSlots)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (1'b0),
        .in_valid_i  (push[p]),
        .in_ready_o  (in_ready[p]),
        .in_data_i   (open_slot_i),
        .out_valid_o (head_valid[p]),
        .out_ready_i (pop[p]),
        .out_data_o  (head_slot[p]),
        .count_o     (count[p]),
        .parity_err_o(parity_err[p])
    );

    assign candidate[p] = head_valid[p] && decided_i[head_slot[p]];
  end

  // Alternate between the transmitters when both have a slot ready. The descriptor arrives a
  // cycle after the pop, so a popped slot waits in the fill stage for the output register.
  assign advance = fill_q && (!valid_q || rsp.ready);
  assign load = !halt_i && (!fill_q || advance) && (candidate != '0);

  always_comb begin
    if (candidate == 2'b11) begin
      pick = prefer_q;
    end else begin
      pick = candidate[1];
    end
  end

  assign pop = load ? (pick ? 2'b10 : 2'b01) : 2'b00;
  assign read_o = load;
  assign read_slot_o = head_slot[pick];

  // Build the READ_RSP request
  always_comb begin
    next_req = '0;
    next_req.ptype = PKT_READ_RSP;
    next_req.dst = read_desc_i.node;
    next_req.addr[SeqWidth-1:0] = read_desc_i.seq;
    next_req.addr[RspTagLsb+:TagWidth] = read_desc_i.tag;
    next_req.len = read_desc_i.len;
    next_req.data[MemAddrWidth-1:0] = read_desc_i.addr;
    next_req.has_slot = 1'b1;
    next_req.slot = fill_slot_q;
  end

  // Wait for the descriptor
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_q      <= 1'b0;
      fill_port_q <= 1'b0;
      fill_slot_q <= '0;
      prefer_q    <= 1'b0;
    end else if (load) begin
      fill_q      <= 1'b1;
      fill_port_q <= pick;
      fill_slot_q <= head_slot[pick];
      prefer_q    <= !pick;
    end else if (advance) begin
      fill_q <= 1'b0;
    end
  end

  assign check_o = advance;

  // Offer the request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      req_q   <= '0;
      port_q  <= 1'b0;
    end else if (advance) begin
      valid_q <= 1'b1;
      req_q   <= next_req;
      port_q  <= fill_port_q;
    end else if (rsp.ready) begin
      valid_q <= 1'b0;
    end
  end

  assign rsp.valid = valid_q;
  assign rsp.req = req_q;
  assign rsp.pio = 1'b0;
  assign rsp.port = port_q;
  assign sent_o = load;
  assign sent_slot_o = head_slot[pick];

  // An order queue that overflows or loses parity is fatal
  assign fatal_o = (parity_err != '0) || ((push & ~in_ready) != '0);

  logic unused;
  assign unused = ^{count, read_desc_i.port, read_desc_i.replay, read_desc_i.entry, rsp.done_valid, rsp.done_seq, rsp.done_tag};

endmodule
