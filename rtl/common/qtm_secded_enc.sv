// SECDED encoder with the address folded in

module qtm_secded_enc
  import qtm_secded_pkg::*;
(
    input  logic [ SecdedDataWidth-1:0] data_i,
    input  logic [ SecdedAddrWidth-1:0] addr_i,
    output logic [SecdedCheckWidth-1:0] check_o
);

  localparam data_rows_t DataRows = data_rows(data_columns());
  localparam addr_rows_t AddrRows = addr_rows();

  // Compute each check bit
  for (genvar r = 0; r < SecdedCheckWidth; r++) begin : g_row
    assign check_o[r] = (^(data_i & DataRows[r])) ^ (^(addr_i & AddrRows[r]));
  end

endmodule
