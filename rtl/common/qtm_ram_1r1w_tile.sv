// One-read one-write register file tile

module qtm_ram_1r1w_tile #(
    parameter int unsigned Depth = 128,
    parameter int unsigned DataWidth = 1,
    localparam int unsigned MacroWidth = (Depth == 32) ? 46 : 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [DataWidth-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [DataWidth-1:0] wdata_i,
    input  logic [DataWidth-1:0] wmask_i
);

  logic [MacroWidth-1:0] macro_wdata;
  logic [MacroWidth-1:0] macro_wmask;
  // Columns past DataWidth are padding and are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MacroWidth-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad unused columns, never written
  always_comb begin
    macro_wdata = '0;
    macro_wmask = '0;
    macro_wdata[DataWidth-1:0] = wdata_i;
    macro_wmask[DataWidth-1:0] = wmask_i;
  end

  assign rdata_o = macro_rdata[DataWidth-1:0];

  // Pick the macro
  if (Depth == 32) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .rdata_out(macro_rdata),
        .wen_in   (we_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .waddr_in (waddr_i),
        .wdata_in (macro_wdata),
        .wmask_in (macro_wmask)
    );
  end else if (Depth == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .rdata_out(macro_rdata),
        .wen_in   (we_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .waddr_in (waddr_i),
        .wdata_in (macro_wdata),
        .wmask_in (macro_wmask)
    );
  end else begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .rdata_out(macro_rdata),
        .wen_in   (we_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .waddr_in (waddr_i),
        .wdata_in (macro_wdata),
        .wmask_in (macro_wmask)
    );
  end

  // Check the parameters at elaboration
  if (!(Depth == 32 || Depth == 64 || Depth == 128) || DataWidth > MacroWidth || DataWidth == 0)
  begin : g_bad
    $error("qtm_ram_1r1w_tile: unsupported depth %0d or width %0d", Depth, DataWidth);
  end

endmodule
