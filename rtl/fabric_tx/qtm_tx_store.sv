// Packet store of the outstanding entries

module qtm_tx_store
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic write_i,
    input logic [TxEntryWidth-1:0] write_entry_i,
    input tx_req_t write_req_i,
    input logic read_i,
    input logic [TxEntryWidth-1:0] read_entry_i,
    input logic check_i,
    output tx_req_t read_req_o,
    output logic parity_err_o
);

  // Six parity bits make the stored word 129 bits wide, so the 32-entry store passes the
  // 4,096-bit limit of the RAM wrapper and maps to register-file macros instead of flops
  localparam int unsigned ReqWidth = unsigned'($bits(tx_req_t));
  localparam int unsigned RamParity = 6;
  localparam int unsigned ParityChunk = (ReqWidth + RamParity - 1) / RamParity;
  localparam int unsigned RamWidth = ReqWidth + RamParity;

  function automatic logic [RamParity-1:0] req_parity(input tx_req_t req);
    logic [RamParity*ParityChunk-1:0] padded;
    logic [RamParity-1:0] result;
    padded = (RamParity * ParityChunk)'(req);
    for (int unsigned k = 0; k < RamParity; k++) begin
      result[k] = ^padded[k*ParityChunk+:ParityChunk];
    end
    return result;
  endfunction

  logic [RamWidth-1:0] ram_rdata;

  qtm_ram_1r1w #(
      .Width(RamWidth),
      .Depth(TxEntries)
  ) u_ram (
      .clk_i(clk_i),
      .re_i(read_i),
      .raddr_i(read_entry_i),
      .rdata_o(ram_rdata),
      .we_i(write_i),
      .waddr_i(write_entry_i),
      .wdata_i({req_parity(write_req_i), write_req_i}),
      .wmask_i('1)
  );

  // Check the word read for the action stage while that stage holds it
  assign read_req_o   = ram_rdata[ReqWidth-1:0];
  assign parity_err_o = check_i && (req_parity(read_req_o) != ram_rdata[RamWidth-1:ReqWidth]);

endmodule
