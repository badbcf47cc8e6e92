// CRC engine assertions

module qtm_crc32_checker #(
    parameter int unsigned Latency = 3
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        valid_i,
    input logic        first_i,
    input logic        last_i,
    input logic [15:0] keep_i,
    input logic        valid_o
);

  logic partial_q;
  logic [Latency-1:0] done_q;

  // Track a partial beat inside a packet
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      partial_q <= 1'b0;
    end else if (valid_i) begin
      partial_q <= !last_i && (partial_q || (keep_i != '1 && keep_i != '0));
    end
  end

  // Follow each last beat to its result
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= {done_q[Latency-2:0], valid_i && last_i};
    end
  end

  // Give exactly one result, Latency cycles after each last beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == done_q[Latency-1])
  else $error("%m: result valid %b, expected %b", valid_o, done_q[Latency-1]);

  // Keep a run of bytes from byte 0
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ((keep_i & (keep_i + 1'b1)) == '0))
  else $error("%m: keep %b is not a run from byte 0", keep_i);

  // Only empty beats may follow a partial one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && partial_q && !first_i |-> keep_i == '0)
  else $error("%m: bytes after a partial beat");

endmodule
