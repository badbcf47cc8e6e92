// Single-port macro tile

module qtm_ram_1p_tile #(
    parameter int unsigned Depth = 64,
    parameter bit Narrow = 1'b0,
    parameter int unsigned DataWidth = 1,
    localparam int unsigned MacroWidth = (Depth == 64) ? (Narrow ? 21 : 256) : (Narrow ? 32 : 64),
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [DataWidth-1:0] wdata_i,
    output logic [DataWidth-1:0] rdata_o
);

  logic [MacroWidth-1:0] macro_wdata;
  // Columns past DataWidth are padding and are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MacroWidth-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad unused columns
  always_comb begin
    macro_wdata = '0;
    macro_wdata[DataWidth-1:0] = wdata_i;
  end

  assign rdata_o = macro_rdata[DataWidth-1:0];

  // Pick the macro
  if (Depth == 64 && !Narrow) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .rd_out (macro_rdata),
        .we_in  (we_i),
        .ce_in  (ce_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata)
    );
  end else if (Depth == 64) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk_i),
        .rd_out (macro_rdata),
        .we_in  (we_i),
        .ce_in  (ce_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata)
    );
  end else if (Depth == 256 && !Narrow) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .rd_out (macro_rdata),
        .we_in  (we_i),
        .ce_in  (ce_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata)
    );
  end else begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .rd_out (macro_rdata),
        .we_in  (we_i),
        .ce_in  (ce_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata)
    );
  end

  // Check the parameters at elaboration
  if (!(Depth == 64 || Depth == 256) || DataWidth > MacroWidth || DataWidth == 0) begin : g_bad
    $error("qtm_ram_1p_tile: unsupported depth %0d or width %0d", Depth, DataWidth);
  end

endmodule
