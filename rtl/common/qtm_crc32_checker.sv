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
    input logic        valid_o,
    input logic        gap_o
);

  logic partial_q;
  logic gap_q;
  logic gap_beat;
  logic gap_packet;
  logic [Latency-1:0] done_q;
  logic [Latency-1:0] gap_pipe_q;

  // Find a marked byte after an unmarked one, other than in a null beat
  assign gap_beat = ((keep_i & (keep_i + 1'b1)) != '0) ||
      (partial_q && !first_i && (keep_i != '0));
  assign gap_packet = (gap_q && !first_i) || gap_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      partial_q <= 1'b0;
      gap_q     <= 1'b0;
    end else if (valid_i) begin
      partial_q <= (partial_q && !first_i) || (keep_i != '1 && keep_i != '0);
      gap_q     <= gap_packet;
    end
  end

  // Follow each last beat to its result
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q     <= '0;
      gap_pipe_q <= '0;
    end else begin
      done_q     <= {done_q[Latency-2:0], valid_i && last_i};
      gap_pipe_q <= {gap_pipe_q[Latency-2:0], gap_packet};
    end
  end

  // Give exactly one result, Latency cycles after each last beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == done_q[Latency-1])
  else $error("%m: result valid %b, expected %b", valid_o, done_q[Latency-1]);

  // Flag exactly the packets whose CRC the engine cannot give over the marked bytes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && done_q[Latency-1] |-> gap_o == gap_pipe_q[Latency-1])
  else
    $error("%m: gap flag %b, expected %b", $sampled(gap_o), $sampled(gap_pipe_q[Latency-1]));

endmodule
