// CRC engine assertions

module qtm_crc32_checker (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        valid_i,
    input logic        first_i,
    input logic        last_i,
    input logic [15:0] keep_i
);

  logic partial_q;

  // Track a partial beat inside a packet
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      partial_q <= 1'b0;
    end else if (valid_i) begin
      partial_q <= !last_i && (partial_q || (keep_i != '1 && keep_i != '0));
    end
  end

  // Keep a run of bytes from byte 0
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ((keep_i & (keep_i + 1'b1)) == '0))
  else $error("%m: keep %b is not a run from byte 0", keep_i);

  // Only empty beats may follow a partial one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && partial_q && !first_i |-> keep_i == '0)
  else $error("%m: bytes after a partial beat");

endmodule
