// Read comparator repeated fetches

module qtm_read_cmp_refetch
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                halt_i,
    input  logic             [    NumSlots-1:0] request_i,
    input  logic             [    NumSlots-1:0] holding_i,
    output logic                                read_o,
    output logic             [   SlotWidth-1:0] read_slot_o,
    input  desc_t                               read_desc_i,
           qtm_inb_op_if.src                    refetch,
    output logic             [ReserveWidth-1:0] reserve_o,
    output logic                                fatal_o
);

  logic [NumSlots-1:0] pending_q;
  logic [NumSlots-1:0] pick;
  logic [SlotWidth-1:0] pick_slot;
  logic load;
  logic valid_q;
  inb_op_t op_q;
  inb_op_t next_op;
  logic [ReserveWidth-1:0] reserve_d;
  logic [ReserveWidth-1:0] reserve_q;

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

  assign load = !halt_i && (!valid_q || refetch.ready) && (pending_q != '0);
  assign read_o = load;
  assign read_slot_o = pick_slot;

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
    next_op.slot = pick_slot;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      op_q    <= '0;
    end else if (load) begin
      valid_q <= 1'b1;
      op_q    <= next_op;
    end else if (refetch.ready) begin
      valid_q <= 1'b0;
    end
  end

  assign refetch.valid = valid_q;
  assign refetch.op = op_q;

  // Keep one inbound entry for every slot that may still need a repeated fetch
  always_comb begin
    reserve_d = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      reserve_d += ReserveWidth'(holding_i[s]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserve_q <= '0;
    end else begin
      reserve_q <= reserve_d;
    end
  end

  assign reserve_o = reserve_q;

  logic unused;
  assign unused = ^{read_desc_i.node, read_desc_i.seq, read_desc_i.tag, read_desc_i.port,
                    read_desc_i.replay, read_desc_i.entry};

  // A second request for a slot that is still pending is an illegal state
  assign fatal_o = (request_i & pending_q & ~(load ? pick : '0)) != '0;

endmodule
