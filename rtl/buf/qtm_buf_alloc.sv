// Buffer slot allocator

module qtm_buf_alloc
  import qtm_pkg::*;
#(
    parameter int unsigned NumAlloc = 3,
    parameter int unsigned NumFree = 6,
    // Ports offered a slot only while they ask for one. The last port (replays) is served first.
    parameter logic [NumAlloc-1:0] OnDemand = '0,
    // Port offered a slot only while more than SpareSlots are free, and asked to hand its
    // unused ones back while at most ShortSlots are
    parameter int unsigned SparePort = 0,
    parameter int unsigned SpareSlots = 0,
    parameter int unsigned ShortSlots = 0
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                halt_i,
    output logic [ NumAlloc-1:0]                alloc_valid_o,
    input  logic [ NumAlloc-1:0]                alloc_ready_i,
    output logic [ NumAlloc-1:0][SlotWidth-1:0] alloc_slot_o,
    input  logic [  NumFree-1:0]                free_valid_i,
    input  logic [  NumFree-1:0][SlotWidth-1:0] free_slot_i,
    input  logic                                lend_i,
    input  logic [SlotWidth-1:0]                lend_slot_i,
    output logic                                lend_back_o,
    output logic                                short_o,
    output logic                                fatal_o,
    output logic                                fatal_parity_o,
    output logic [SlotWidth-1:0]                fatal_slot_o
);

  logic [NumSlots-1:0] free_q;
  logic free_parity_q;
  logic [NumAlloc-1:0] offer_valid_q;
  logic [NumAlloc-1:0][SlotWidth-1:0] offer_slot_q;
  logic [NumAlloc-1:0] offer_parity_q;
  logic [NumAlloc-1:0][NumSlots-1:0] offer_mask;
  logic [NumSlots-1:0] offered;
  logic [NumAlloc-1:0] take;
  logic [NumAlloc-1:0] need_offer;
  logic [NumAlloc-1:0] fill;
  logic [NumSlots-1:0] pick_mask;
  logic [SlotWidth-1:0] pick_slot;
  logic pick;
  logic [NumSlots-1:0] release_mask;
  logic illegal;
  logic [SlotWidth-1:0] illegal_slot;
  logic offer_overlap;
  logic [NumAlloc-1:0] offer_bad;
  logic state_bad;
  logic [SlotWidth:0] free_count;
  logic [NumAlloc-1:0] may_fill;
  logic [NumAlloc-1:0] withdraw;
  logic [NumSlots-1:0] withdraw_mask;
  logic lend_back;

  assign take = alloc_valid_o & alloc_ready_i;
  assign need_offer = ~offer_valid_q | take;

  // Take back an offer that its port no longer asks for
  assign withdraw = offer_valid_q & OnDemand & ~alloc_ready_i;

  always_comb begin
    offered = '0;
    offer_overlap = 1'b0;
    for (int p = 0; p < NumAlloc; p++) begin
      offer_mask[p] = offer_valid_q[p] ? (NumSlots'(1) << offer_slot_q[p]) : '0;
      offer_overlap |= (offered & offer_mask[p]) != '0;
      offered |= offer_mask[p];
    end
  end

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

  // Count the free slots
  always_comb begin
    free_count = '0;
    for (int s = 0; s < NumSlots; s++) begin
      free_count += (SlotWidth + 1)'(free_q[s]);
    end
  end

  // Fill an offer only while its port asks, if it is one that asks. A waiting replay gets the
  // next free slot ahead of the other ports, and the spare port only what the others leave.
  logic [NumAlloc-1:0] asks;
  logic replay_first;
  logic above_spare;

  assign asks = need_offer & (alloc_ready_i | ~OnDemand);
  assign replay_first = asks[NumAlloc-1];
  assign above_spare = free_count > (SlotWidth + 1)'(SpareSlots);

  always_comb begin
    may_fill = asks;
    for (int p = 0; p < NumAlloc - 1; p++) begin
      may_fill[p] = asks[p] && !replay_first;
    end
    may_fill[SparePort] = may_fill[SparePort] && above_spare;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      short_o <= 1'b0;
    end else begin
      short_o <= free_count <= (SlotWidth + 1)'(ShortSlots);
    end
  end

  // Refill one empty offer a cycle, in turn, so that no client starves
  qtm_rr_arb #(
      .Num(NumAlloc)
  ) u_fill_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (may_fill),
      .advance_i(pick),
      .gnt_o    (fill)
  );

  assign pick = (may_fill != '0) && (free_q != '0);

  // Collect the frees; a slot that is free, offered or freed twice is illegal. The slot lent to
  // a replay goes back to its owner instead of the pool.
  always_comb begin
    release_mask = '0;
    illegal = 1'b0;
    illegal_slot = '0;
    lend_back = 1'b0;
    for (int i = 0; i < NumFree; i++) begin
      if (free_valid_i[i]) begin
        if (free_q[free_slot_i[i]] || offered[free_slot_i[i]] || release_mask[free_slot_i[i]]) begin
          illegal = 1'b1;
          illegal_slot = free_slot_i[i];
        end
        if (lend_i && (free_slot_i[i] == lend_slot_i)) begin
          lend_back = 1'b1;
        end else begin
          release_mask[free_slot_i[i]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lend_back_o <= 1'b0;
    end else begin
      lend_back_o <= lend_back;
    end
  end

  always_comb begin
    withdraw_mask = '0;
    for (int p = 0; p < NumAlloc; p++) begin
      if (withdraw[p]) begin
        withdraw_mask[offer_slot_q[p]] = 1'b1;
      end
    end
  end

  // Update the free mask and its parity from the bits that change
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q        <= '1;
      free_parity_q <= ^{NumSlots{1'b1}};
    end else begin
      free_q        <= (free_q | release_mask | withdraw_mask) & ~(pick ? pick_mask : '0);
      free_parity_q <= free_parity_q ^ (^((release_mask | withdraw_mask) & ~free_q)) ^ pick;
    end
  end

  // Keep each offer with its own parity until it is taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offer_valid_q  <= '0;
      offer_slot_q   <= '0;
      offer_parity_q <= '0;
    end else begin
      for (int p = 0; p < NumAlloc; p++) begin
        if (withdraw[p]) begin
          offer_valid_q[p]  <= 1'b0;
          offer_parity_q[p] <= ^offer_slot_q[p];
        end else if (take[p] || (pick && fill[p])) begin
          offer_valid_q[p]  <= pick && fill[p];
          offer_slot_q[p]   <= pick_slot;
          offer_parity_q[p] <= (pick && fill[p]) ^ (^pick_slot);
        end
      end
    end
  end

  // Offer nothing while halted or in reset
  assign alloc_valid_o = offer_valid_q & {NumAlloc{!halt_i && rst_ni}};
  assign alloc_slot_o  = offer_slot_q;

  // Check the stored state
  always_comb begin
    for (int p = 0; p < NumAlloc; p++) begin
      offer_bad[p] = (^{offer_valid_q[p], offer_slot_q[p]}) != offer_parity_q[p];
    end
  end

  assign state_bad = ((^free_q) != free_parity_q) || ((free_q & offered) != '0) ||
      offer_overlap || (offer_bad != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fatal_o        <= 1'b0;
      fatal_parity_o <= 1'b0;
      fatal_slot_o   <= '0;
    end else begin
      fatal_o        <= illegal || state_bad;
      fatal_parity_o <= state_bad;
      fatal_slot_o   <= state_bad ? offer_slot_q[0] : illegal_slot;
    end
  end

endmodule
