// One-read one-write RAM wrapper

module qtm_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter bit Macros = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [    Width-1:0] wmask_i
);

  localparam int unsigned FlopLimit = 4096;

  // Small memories are flops unless the instance asks for macros
  if (!Macros && (Width * Depth <= FlopLimit)) begin : g_flops

    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    // Read before write
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end
    end

    // Write the masked bits
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // Tile geometry
    localparam int unsigned TileDepth = (Depth <= 32) ? 32 : ((Depth <= 64) ? 64 : 128);
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned MacroWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned LowWidth = (AddrWidth < TileAddrWidth) ? AddrWidth : TileAddrWidth;

    logic [TileAddrWidth-1:0] tile_raddr;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [Width-1:0] row_rdata[Rows];

    // Split the addresses
    always_comb begin
      tile_raddr = '0;
      tile_waddr = '0;
      tile_raddr[LowWidth-1:0] = raddr_i[LowWidth-1:0];
      tile_waddr[LowWidth-1:0] = waddr_i[LowWidth-1:0];
    end

    if (Rows > 1) begin : g_row_sel
      logic [RowWidth-1:0] read_row_q;

      assign read_row  = raddr_i[AddrWidth-1:TileAddrWidth];
      assign write_row = waddr_i[AddrWidth-1:TileAddrWidth];

      // Remember the row being read
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_o = row_rdata[read_row_q];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;

      // A single row needs no select
      assign rdata_o   = row_rdata[0];
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic re;
      logic we;

      assign re = re_i && (read_row == RowWidth'(r));
      assign we = we_i && (write_row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        localparam int unsigned Lsb = c * MacroWidth;
        localparam int unsigned ColWidth = (Lsb + MacroWidth <= Width) ? MacroWidth : Width - Lsb;

        qtm_ram_1r1w_tile #(
            .Depth    (TileDepth),
            .DataWidth(ColWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .re_i   (re),
            .raddr_i(tile_raddr),
            .rdata_o(row_rdata[r][Lsb+:ColWidth]),
            .we_i   (we),
            .waddr_i(tile_waddr),
            .wdata_i(wdata_i[Lsb+:ColWidth]),
            .wmask_i(wmask_i[Lsb+:ColWidth])
        );
      end
    end

  end

endmodule
