// Behavioral model of fakeram7_64x21

module fakeram7_64x21 (
    input  logic        clk,
    output logic [20:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in
);

  logic [20:0] mem[64];

  // Write, or read into the output register
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
