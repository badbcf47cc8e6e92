// Freed slot set with a registered pick

module qtm_tx_free_slots
  import qtm_pkg::*;
#(
    parameter int unsigned Writes = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Writes-1:0] push_i,
    input logic [Writes-1:0][SlotWidth-1:0] slot_i,
    output logic valid_o,
    output logic [SlotWidth-1:0] slot_o,
    output logic parity_err_o
);

  // Register the writes with parity
  logic [Writes-1:0] req_valid_q;
  logic [Writes-1:0][SlotWidth-1:0] req_slot_q;
  logic [Writes-1:0] req_par_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      req_slot_q  <= '0;
      req_par_q   <= '0;
    end else begin
      req_valid_q <= push_i;
      for (int unsigned k = 0; k < Writes; k++) begin
        if (push_i[k]) begin
          req_slot_q[k] <= slot_i[k];
          req_par_q[k]  <= ^slot_i[k];
        end
      end
    end
  end

  // Mark the registered slots free
  logic [NumSlots-1:0] set;

  always_comb begin
    set = '0;
    for (int unsigned k = 0; k < Writes; k++) begin
      if (req_valid_q[k]) begin
        set[req_slot_q[k]] = 1'b1;
      end
    end
  end

  // Pick the lowest free slot for the next cycle, first within groups of eight and then among
  // the groups, so that the pick stays a shallow tree
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = NumSlots / GroupSize;
  localparam int unsigned LowWidth = $clog2(GroupSize);
  localparam int unsigned GroupWidth = SlotWidth - LowWidth;

  logic [NumSlots-1:0] free_q;
  logic free_par_q;
  logic [Groups-1:0][GroupSize-1:0] group_hot;
  logic [Groups-1:0][LowWidth-1:0] group_low;
  logic [Groups-1:0] group_any;
  logic [Groups-1:0] group_first;
  logic [NumSlots-1:0] pick_hot;
  logic [SlotWidth-1:0] pick_slot;
  logic pick_par;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    always_comb begin
      logic lower;
      lower = 1'b0;
      group_low[g] = '0;
      for (int unsigned i = 0; i < GroupSize; i++) begin
        group_hot[g][i] = free_q[g*GroupSize+i] && !lower;
        if (group_hot[g][i]) begin
          group_low[g] = LowWidth'(i);
        end
        lower = lower || free_q[g*GroupSize+i];
      end
    end

    assign group_any[g] = free_q[g*GroupSize+:GroupSize] != '0;
  end

  always_comb begin
    logic lower;
    lower = 1'b0;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_first[g] = group_any[g] && !lower;
      lower = lower || group_any[g];
    end
  end

  always_comb begin
    pick_slot = '0;
    pick_par  = 1'b0;
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned i = 0; i < GroupSize; i++) begin
        pick_hot[g*GroupSize+i] = group_first[g] && group_hot[g][i];
        if (pick_hot[g*GroupSize+i]) begin
          pick_par = pick_par | (^SlotWidth'(g * GroupSize + i));
        end
      end
      if (group_first[g]) begin
        pick_slot = pick_slot | {GroupWidth'(g), group_low[g]};
      end
    end
  end

  // Update the set and its parity. The parity is kept by counting, since a pick clears one slot
  // and each write sets one that was not free, so a lost or doubled slot shows as an error.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q     <= '0;
      free_par_q <= 1'b0;
    end else begin
      free_q     <= (free_q & ~pick_hot) | set;
      free_par_q <= free_par_q ^ (free_q != '0) ^ (^req_valid_q);
    end
  end

  // Offer the picked slot
  logic out_valid_q;
  logic [SlotWidth-1:0] out_slot_q;
  logic out_par_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_slot_q  <= '0;
      out_par_q   <= 1'b0;
    end else begin
      out_valid_q <= free_q != '0;
      out_slot_q  <= pick_slot;
      out_par_q   <= pick_par;
    end
  end

  assign valid_o = out_valid_q;
  assign slot_o  = out_slot_q;

  // Check the request, set and offer parity
  logic [Writes-1:0] req_parity_err;

  for (genvar k = 0; k < Writes; k++) begin : g_req_parity
    assign req_parity_err[k] = req_valid_q[k] && ((^req_slot_q[k]) != req_par_q[k]);
  end

  assign parity_err_o = (req_parity_err != '0) || ((^free_q) != free_par_q) ||
      (out_valid_q && ((^out_slot_q) != out_par_q));

endmodule
