// Buffer slot allocator

module qtm_buf_alloc
  import qtm_pkg::*;
#(
    parameter int unsigned NumFree = 5
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                halt_i,
    output logic                                alloc_valid_o,
    input  logic                                alloc_ready_i,
    output logic [SlotWidth-1:0]                alloc_slot_o,
    input  logic [  NumFree-1:0]                free_valid_i,
    input  logic [  NumFree-1:0][SlotWidth-1:0] free_slot_i,
    output logic                                fatal_o,
    output logic                                fatal_parity_o,
    output logic [SlotWidth-1:0]                fatal_slot_o
);

  logic [NumSlots-1:0] free_q;
  logic free_parity_q;
  logic offer_valid_q;
  logic [SlotWidth-1:0] offer_slot_q;
  logic [NumSlots-1:0] offer_mask;
  logic take;
  logic need_offer;
  logic [NumSlots-1:0] pick_mask;
  logic [SlotWidth-1:0] pick_slot;
  logic pick;
  logic [NumSlots-1:0] release_mask;
  logic illegal;
  logic [SlotWidth-1:0] illegal_slot;
  logic state_bad;

  assign take = alloc_valid_o && alloc_ready_i;
  assign need_offer = !offer_valid_q || take;
  assign offer_mask = offer_valid_q ? (NumSlots'(1) << offer_slot_q) : '0;

  // Find the lowest free slot, from registers only
  assign pick_mask = free_q & (~free_q + 1'b1);

  always_comb begin
    pick_slot = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (pick_mask[s]) begin
        pick_slot = SlotWidth'(s);
      end
    end
  end

  assign pick = need_offer && (free_q != '0);

  // Collect the frees; a slot that is free, offered or freed twice is illegal
  always_comb begin
    release_mask = '0;
    illegal = 1'b0;
    illegal_slot = '0;
    for (int i = 0; i < NumFree; i++) begin
      if (free_valid_i[i]) begin
        if (free_q[free_slot_i[i]] || offer_mask[free_slot_i[i]] || release_mask[free_slot_i[i]])
        begin
          illegal = 1'b1;
          illegal_slot = free_slot_i[i];
        end
        release_mask[free_slot_i[i]] = 1'b1;
      end
    end
  end

  // Update the free mask and its parity from the bits that change
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q        <= '1;
      free_parity_q <= ^{NumSlots{1'b1}};
      offer_valid_q <= 1'b0;
      offer_slot_q  <= '0;
    end else begin
      free_q        <= (free_q | release_mask) & ~(pick ? pick_mask : '0);
      free_parity_q <= free_parity_q ^ (^(release_mask & ~free_q)) ^ pick;
      if (need_offer) begin
        offer_valid_q <= pick;
        offer_slot_q  <= pick_slot;
      end
    end
  end

  // Offer nothing while halted or in reset
  assign alloc_valid_o = offer_valid_q && !halt_i && rst_ni;
  assign alloc_slot_o = offer_slot_q;

  // Check the stored state
  assign state_bad = ((^free_q) != free_parity_q) || ((free_q & offer_mask) != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fatal_o        <= 1'b0;
      fatal_parity_o <= 1'b0;
      fatal_slot_o   <= '0;
    end else begin
      fatal_o        <= illegal || state_bad;
      fatal_parity_o <= state_bad;
      fatal_slot_o   <= state_bad ? offer_slot_q : illegal_slot;
    end
  end

endmodule
