// Read comparator repeated fetches

module qtm_read_cmp_refetch
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             halt_i,
    input  logic             [ NumSlots-1:0] request_i,
    output logic                             read_o,
    output logic             [SlotWidth-1:0] read_slot_o,
    output logic                             check_o,
    input  desc_t                            read_desc_i,
           qtm_inb_op_if.src                 refetch,
    output logic                             fatal_o
);

  logic [NumSlots-1:0] pending_q;
  logic [NumSlots-1:0] pick;
  logic [SlotWidth-1:0] pick_slot;
  logic load;
  logic advance;
  logic fill_q;
  logic [SlotWidth-1:0] fill_slot_q;
  logic valid_q;
  inb_op_t op_q;
  inb_op_t next_op;

  // Pick the lowest pending slot
  always_comb begin
    pick = '0;
    pick_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        pick = '0;
        pick[s] = 1'b1;
        pick_slot = SlotWidth'(s);
      end
    end
  end

  // The descriptor arrives a cycle after the pick
  assign advance = fill_q && (!valid_q || refetch.ready);
  assign load = !halt_i && (!fill_q || advance) && (pending_q != '0);
  assign read_o = load;
  assign read_slot_o = pick_slot;
  assign check_o = advance;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_q      <= 1'b0;
      fill_slot_q <= '0;
    end else if (load) begin
      fill_q      <= 1'b1;
      fill_slot_q <= pick_slot;
    end else if (advance) begin
      fill_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~(load ? pick : '0)) | request_i;
    end
  end

  // Append the slot's read to the inbound order again
  always_comb begin
    next_op = '0;
    next_op.kind = INB_READ;
    next_op.addr = read_desc_i.addr;
    next_op.len = read_desc_i.len;
    next_op.has_slot = 1'b1;
    next_op.slot = fill_slot_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      op_q    <= '0;
    end else if (advance) begin
      valid_q <= 1'b1;
      op_q    <= next_op;
    end else if (refetch.ready) begin
      valid_q <= 1'b0;
    end
  end

  assign refetch.valid = valid_q;
  assign refetch.op = op_q;

  logic unused;
  assign unused = ^{read_desc_i.node, read_desc_i.seq, read_desc_i.tag, read_desc_i.port,
                    read_desc_i.replay, read_desc_i.entry};

  // A second request for a slot that is still pending is an illegal state
  assign fatal_o = (request_i & pending_q & ~(load ? pick : '0)) != '0;

endmodule
