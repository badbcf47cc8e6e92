// Read comparator slot descriptors

module qtm_read_cmp_desc
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
#(
    parameter int unsigned NumWrite = 2,
    parameter int unsigned NumRead  = 3
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic  [NumWrite-1:0]                write_i,
    input  logic  [NumWrite-1:0][SlotWidth-1:0] write_slot_i,
    input  desc_t [NumWrite-1:0]                write_desc_i,
    input  logic  [ NumRead-1:0]                read_i,
    input  logic  [ NumRead-1:0][SlotWidth-1:0] read_slot_i,
    output desc_t [ NumRead-1:0]                read_desc_o,
    output logic                                parity_err_o
);

  desc_t [NumSlots-1:0] desc_q;
  logic  [NumSlots-1:0] parity_q;
  logic  [ NumRead-1:0] read_err;

  // Store each descriptor with even parity
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_q   <= '0;
      parity_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWrite; w++) begin
        if (write_i[w]) begin
          desc_q[write_slot_i[w]]   <= write_desc_i[w];
          parity_q[write_slot_i[w]] <= ^write_desc_i[w];
        end
      end
    end
  end

  // Read and check
  always_comb begin
    for (int unsigned r = 0; r < NumRead; r++) begin
      read_desc_o[r] = desc_q[read_slot_i[r]];
      read_err[r] = read_i[r] && ((^desc_q[read_slot_i[r]]) != parity_q[read_slot_i[r]]);
    end
  end

  assign parity_err_o = (read_err != '0);

endmodule
