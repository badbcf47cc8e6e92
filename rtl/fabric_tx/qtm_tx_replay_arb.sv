// Replay request arbiter between the two transmitters

module qtm_tx_replay_arb (
    input logic clk_i,
    input logic rst_ni,
    qtm_replay_if.cmp tx0,
    qtm_replay_if.cmp tx1,
    qtm_replay_if.tx cmp
);

  // Keep the granted side while its request waits, else serve the side not served last
  logic hold_q;
  logic grant_q;
  logic last_q;
  logic grant;
  logic handshake;

  always_comb begin
    if (hold_q) begin
      grant = grant_q;
    end else if (tx0.req_valid && tx1.req_valid) begin
      grant = !last_q;
    end else begin
      grant = tx1.req_valid;
    end
  end

  assign handshake = cmp.req_valid && cmp.req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q  <= 1'b0;
      grant_q <= 1'b0;
      last_q  <= 1'b1;
    end else begin
      hold_q  <= cmp.req_valid && !cmp.req_ready;
      grant_q <= grant;
      if (handshake) begin
        last_q <= grant;
      end
    end
  end

  // Pass the granted request on
  assign cmp.req_valid = grant ? tx1.req_valid : tx0.req_valid;
  assign cmp.req_port = grant ? tx1.req_port : tx0.req_port;
  assign cmp.req_entry = grant ? tx1.req_entry : tx0.req_entry;
  assign cmp.req_addr = grant ? tx1.req_addr : tx0.req_addr;
  assign cmp.req_len = grant ? tx1.req_len : tx0.req_len;
  assign tx0.req_ready = cmp.req_ready && !grant;
  assign tx1.req_ready = cmp.req_ready && grant;

  // Send every verdict to both; each keeps those for its own port
  assign tx0.done_valid = cmp.done_valid;
  assign tx0.done_port = cmp.done_port;
  assign tx0.done_entry = cmp.done_entry;
  assign tx0.done_err = cmp.done_err;
  assign tx0.done_slot = cmp.done_slot;
  assign tx1.done_valid = cmp.done_valid;
  assign tx1.done_port = cmp.done_port;
  assign tx1.done_entry = cmp.done_entry;
  assign tx1.done_err = cmp.done_err;
  assign tx1.done_slot = cmp.done_slot;

endmodule
