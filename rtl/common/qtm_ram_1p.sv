// Single-port RAM wrapper

module qtm_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned FlopLimit = 4096;

  if (Width * Depth <= FlopLimit) begin : g_flops

    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // Tile geometry
    localparam int unsigned TileDepth = (Depth <= 64) ? 64 : 256;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned WideWidth = (TileDepth == 64) ? 256 : 64;
    localparam int unsigned NarrowWidth = (TileDepth == 64) ? 21 : 32;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullCols = Width / WideWidth;
    localparam int unsigned RestWidth = Width % WideWidth;
    localparam int unsigned Cols = FullCols + ((RestWidth != 0) ? 1 : 0);
    localparam int unsigned LowWidth = (AddrWidth < TileAddrWidth) ? AddrWidth : TileAddrWidth;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [Width-1:0] row_rdata[Rows];

    // Split the address
    always_comb begin
      tile_addr = '0;
      tile_addr[LowWidth-1:0] = addr_i[LowWidth-1:0];
    end

    if (Rows > 1) begin : g_row_sel
      logic [RowWidth-1:0] read_row_q;

      assign row = addr_i[AddrWidth-1:TileAddrWidth];

      // Remember the row being read
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_o = row_rdata[read_row_q];
    end else begin : g_one_row
      assign row = '0;

      // A single row needs no select
      assign rdata_o = row_rdata[0];
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;

      assign ce = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        localparam int unsigned Lsb = c * WideWidth;
        localparam int unsigned ColWidth = (c < FullCols) ? WideWidth : RestWidth;
        localparam bit Narrow = (c == FullCols) && (RestWidth <= NarrowWidth);

        qtm_ram_1p_tile #(
            .Depth    (TileDepth),
            .Narrow   (Narrow),
            .DataWidth(ColWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (ce),
            .we_i   (we_i),
            .addr_i (tile_addr),
            .wdata_i(wdata_i[Lsb+:ColWidth]),
            .rdata_o(row_rdata[r][Lsb+:ColWidth])
        );
      end
    end

  end

endmodule
