// Outstanding entry allocation

module qtm_tx_alloc
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ent_state_e ent_state_i[TxEntries],
    input logic load_i,

    // Entries freed this cycle, those that settle early first
    input logic ack_free_i,
    input logic [TxEntryWidth-1:0] ack_entry_i,
    input logic queued_free_i,
    input logic [TxEntryWidth-1:0] queued_entry_i,
    input logic action_free_i,
    input logic [TxEntryWidth-1:0] action_entry_i,
    input logic reap_free_i,
    input logic [TxEntryWidth-1:0] reap_entry_i,

    output logic [TxEntryWidth-1:0] alloc_entry_o,
    output logic [TxEntryWidth-1:0] alloc_entry_next_o,
    output logic [  TxEntryWidth:0] free_count_o
);

  // Allocate the lowest entry free in the next cycle. It is either the lowest one free now or
  // one of the four freed now, so the search runs on registers. All five candidates go into one
  // flat pick, so the index compares start early and the late go signals only gate the winners.
  // The load, which comes last of all, picks between two finished results. Nothing but the load
  // takes a free entry. A failed handoff frees only in a cycle in which the action stage does not.
  localparam int unsigned Picks = 5;

  typedef struct packed {
    logic found;
    logic [TxEntryWidth-1:0] entry;
  } free_pick_t;

  function automatic logic [TxEntryWidth-1:0] lowest_of(input free_pick_t [Picks-1:0] picks);
    logic [Picks-1:0] wins;
    logic [TxEntryWidth-1:0] lowest;
    lowest = '0;
    for (int unsigned j = 0; j < Picks; j++) begin
      wins[j] = picks[j].found;
      for (int unsigned k = 0; k < Picks; k++) begin
        if ((k < j) && picks[k].found && (picks[k].entry <= picks[j].entry)) begin
          wins[j] = 1'b0;
        end
        if ((k > j) && picks[k].found && (picks[k].entry < picks[j].entry)) begin
          wins[j] = 1'b0;
        end
      end
    end

    // Select the single winner
    for (int unsigned j = 0; j < Picks; j++) begin
      lowest = lowest | ({TxEntryWidth{wins[j]}} & picks[j].entry);
    end
    return lowest;
  endfunction

  logic [TxEntryWidth-1:0] alloc_entry_q;
  logic [TxEntryWidth:0] free_count_q;
  logic [TxEntryWidth:0] free_count_d;
  logic [TxEntries-1:0] free_now;
  free_pick_t free_first;
  free_pick_t free_first_kept;
  logic [TxEntryWidth-1:0] next_entry;
  logic [TxEntryWidth-1:0] next_entry_kept;
  free_pick_t k2_freed;
  free_pick_t dp_freed;
  free_pick_t c1_freed;
  free_pick_t reap_freed;

  always_comb begin
    free_first = '0;
    free_first_kept = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      free_now[i] = (ent_state_i[i] == EntFree);
      if (free_now[i] && !free_first.found) begin
        free_first = '{found: 1'b1, entry: TxEntryWidth'(i)};
      end
      if (free_now[i] && (alloc_entry_q != TxEntryWidth'(i)) && !free_first_kept.found) begin
        free_first_kept = '{found: 1'b1, entry: TxEntryWidth'(i)};
      end
    end
  end

  assign k2_freed = '{found: ack_free_i, entry: ack_entry_i};
  assign dp_freed = '{found: queued_free_i, entry: queued_entry_i};
  assign c1_freed = '{found: action_free_i, entry: action_entry_i};
  assign reap_freed = '{found: reap_free_i, entry: reap_entry_i};

  assign next_entry = lowest_of({reap_freed, c1_freed, k2_freed, dp_freed, free_first});
  assign next_entry_kept = lowest_of({reap_freed, c1_freed, k2_freed, dp_freed, free_first_kept});
  assign alloc_entry_next_o = load_i ? next_entry_kept : next_entry;

  // Count frees and allocations; the ways to free act on distinct entries
  assign free_count_d = free_count_q + (TxEntryWidth + 1)'(ack_free_i) +
      (TxEntryWidth + 1)'(queued_free_i) + (TxEntryWidth + 1)'(action_free_i) +
      (TxEntryWidth + 1)'(reap_free_i) - (TxEntryWidth + 1)'(load_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_count_q  <= (TxEntryWidth + 1)'(TxEntries);
      alloc_entry_q <= '0;
    end else begin
      free_count_q  <= free_count_d;
      alloc_entry_q <= alloc_entry_next_o;
    end
  end

  assign alloc_entry_o = alloc_entry_q;
  assign free_count_o  = free_count_q;

endmodule
