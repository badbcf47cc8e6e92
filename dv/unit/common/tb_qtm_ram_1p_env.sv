// Random traffic on one single-port RAM

module tb_qtm_ram_1p_env #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    parameter int unsigned NumOps = 4000
) (
    input  logic clk,
    output int   errors,
    output int   reads,
    output bit   done
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic req = 1'b0;
  logic we = 1'b0;
  logic [AddrWidth-1:0] addr = '0;
  logic [Width-1:0] wdata = '0;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model[Depth];
  bit written[Depth];

  qtm_ram_1p #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    for (int i = 0; i < Width; i += 32) value = (value << 32) | Width'($urandom);
    return value;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    done = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
    @(posedge clk);
    for (int n = 0; n < NumOps; n++) begin
      // Pick an operation; reads go to written words
      req <= ($urandom_range(9) != 0);
      we <= ($urandom_range(2) == 0) || (n < Depth / 2);
      addr <= AddrWidth'($urandom_range(Depth - 1));
      wdata <= random_word();
      @(posedge clk);
      #1;
      // Read data follows one cycle after the request
      if (req && we) begin
        model[addr] = wdata;
        written[addr] = 1'b1;
      end else if (req && written[addr]) begin
        if (rdata !== model[addr]) begin
          $error("%m: read %0h at %0d, expected %0h", rdata, addr, model[addr]);
          errors++;
        end
        reads++;
      end
    end
    req  <= 1'b0;
    done = 1'b1;
  end

endmodule
