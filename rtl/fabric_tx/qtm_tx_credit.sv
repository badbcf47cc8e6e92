// Read response reservations

module qtm_tx_credit
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    qtm_rd_credit_if.tx credit,
    input logic [TxEntryWidth:0] free_count_i,
    input logic rsp_alloc_i,
    input logic rsp_release_i,
    output logic [TxEntryWidth:0] reserved_o,
    output logic fatal_o
);

  logic [TxEntryWidth:0] reserved_q;
  logic reserved_par_q;
  logic [TxEntryWidth:0] reserved_d;
  logic take;

  // Offer a reservation while an entry outside the PIO reserve is free and unclaimed
  assign credit.avail = rst_ni && (free_count_i > (TxEntryWidth + 1)'(TxPioReserved) + reserved_q);
  assign take = credit.take && credit.avail;

  // Count takes up and the allocations or failures of reserved responses down
  assign reserved_d = reserved_q + (TxEntryWidth + 1)'(take) -
      (TxEntryWidth + 1)'(rsp_alloc_i) - (TxEntryWidth + 1)'(rsp_release_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      reserved_par_q <= 1'b0;
    end else begin
      reserved_q <= reserved_d;
      reserved_par_q <= ^reserved_d;
    end
  end

  assign reserved_o = reserved_q;
  assign fatal_o = (^reserved_q) != reserved_par_q;

endmodule
