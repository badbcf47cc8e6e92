// Shared buffer bank

module qtm_buf_bank
  import qtm_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_valid_i,
    input  logic                     req_write_i,
    // The bank bits of a granted address equal Bank, so only the row is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ BufAddrWidth-1:0] req_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ MemDataWidth-1:0] req_wdata_i,
    input  logic [ MemStrbWidth-1:0] req_wpar_i,
    input  logic [BufCheckWidth-1:0] req_check_i,
    output logic                     rsp_valid_o,
    output logic [ MemDataWidth-1:0] rsp_rdata_o,
    output logic                     rsp_corrected_o,
    output logic                     rsp_uncorrectable_o,
    output logic [ BufAddrWidth-1:0] rsp_addr_o,
    output logic                     wpar_err_o,
    output logic [ BufAddrWidth-1:0] wpar_addr_o
);

  localparam int unsigned BankAddrWidth = $clog2(NumBanks);
  localparam int unsigned WordWidth = BufAddrWidth - BankAddrWidth;
  localparam int unsigned BankDepth = 1 << WordWidth;
  localparam int unsigned CodeWidth = MemDataWidth + BufCheckWidth;

  logic access_q;
  logic write_q;
  // A bank sees only its own words, so it keeps the row and appends its number
  logic [WordWidth-1:0] row_q;
  logic [MemDataWidth-1:0] wdata_q;
  logic [MemStrbWidth-1:0] wpar_q;
  logic [BufCheckWidth-1:0] check_q;
  logic [CodeWidth-1:0] rdata;
  logic read_q;
  logic [WordWidth-1:0] read_row_q;
  logic [WordWidth-1:0] decode_row_q;
  logic [WordWidth-1:0] rsp_row_q;
  logic dec_valid;

  // Register the granted request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
    end else begin
      access_q <= req_valid_i;
    end
  end

  // Load the request every cycle without an enable, since the array and the parity check read
  // it only with access_q
  always_ff @(posedge clk_i) begin
    write_q <= req_write_i;
    row_q   <= req_addr_i[BufAddrWidth-1:BankAddrWidth];
    wdata_q <= req_wdata_i;
    wpar_q  <= req_wpar_i;
    check_q <= req_check_i;
  end

  // Check the write parity
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wpar_err_o <= 1'b0;
    end else begin
      wpar_err_o <= access_q && write_q && (byte_parity256(wdata_q) != wpar_q);
    end
  end

  // Access the array
  qtm_ram_1p #(
      .Width(CodeWidth),
      .Depth(BankDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (access_q),
      .we_i   (write_q),
      .addr_i (row_q),
      .wdata_i({check_q, wdata_q}),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= access_q && !write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_row_q   <= row_q;
    decode_row_q <= read_row_q;
    rsp_row_q    <= decode_row_q;
  end

  assign wpar_addr_o = {read_row_q, BankAddrWidth'(Bank)};
  assign rsp_addr_o  = {rsp_row_q, BankAddrWidth'(Bank)};

  // Correct the read word
  qtm_secded_dec u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (read_q),
      .data_i         (rdata[MemDataWidth-1:0]),
      .check_i        (rdata[CodeWidth-1:MemDataWidth]),
      .addr_i         ({read_row_q, BankAddrWidth'(Bank)}),
      .valid_o        (dec_valid),
      .data_o         (rsp_rdata_o),
      .corrected_o    (rsp_corrected_o),
      .uncorrectable_o(rsp_uncorrectable_o)
  );

  assign rsp_valid_o = dec_valid;

endmodule
