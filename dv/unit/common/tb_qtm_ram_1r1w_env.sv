// Random traffic on one register file

module tb_qtm_ram_1r1w_env #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    parameter int unsigned NumOps = 4000
) (
    input  logic clk,
    output int   errors,
    output int   reads,
    output int   collisions,
    output bit   done
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic re = 1'b0;
  logic we = 1'b0;
  logic [AddrWidth-1:0] raddr = '0;
  logic [AddrWidth-1:0] waddr = '0;
  logic [Width-1:0] wdata = '0;
  logic [Width-1:0] wmask = '0;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] known[Depth];

  qtm_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    for (int i = 0; i < Width; i += 32) value = (value << 32) | Width'($urandom);
    return value;
  endfunction

  initial begin
    logic [AddrWidth-1:0] read_addr;
    errors = 0;
    reads = 0;
    collisions = 0;
    done = 1'b0;
    foreach (known[i]) known[i] = '0;
    @(posedge clk);
    for (int n = 0; n < NumOps; n++) begin
      // Full writes first, then masked ones, with reads of the same word now and then
      read_addr = AddrWidth'($urandom_range(Depth - 1));
      re <= ($urandom_range(3) != 0);
      raddr <= read_addr;
      we <= ($urandom_range(1) == 0) || (n < Depth);
      waddr <= (n < Depth) ? AddrWidth'(n) :
          (($urandom_range(3) == 0) ? read_addr : AddrWidth'($urandom_range(Depth - 1)));
      wdata <= random_word();
      wmask <= (n < Depth || $urandom_range(3) == 0) ? '1 : random_word();
      @(posedge clk);
      #1;
      // Read data follows one cycle after the request, from before the write
      if (re) begin
        if ((rdata & known[raddr]) !== (model[raddr] & known[raddr])) begin
          $error("%m: read %0h at %0d, expected %0h under %0h", rdata, raddr, model[raddr],
                 known[raddr]);
          errors++;
        end
        reads++;
        if (we && waddr == raddr) collisions++;
      end
      if (we) begin
        model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
        known[waddr] = known[waddr] | wmask;
      end
    end
    re <= 1'b0;
    we <= 1'b0;
    done = 1'b1;
  end

endmodule
