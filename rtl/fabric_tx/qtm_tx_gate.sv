// Failed destinations in the CRC stages

module qtm_tx_gate
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic in_valid_i,
    input beat_t in_beat_i,
    input logic [DestFails-1:0] fail_i,
    input logic [DestFails-1:0][NodeWidth-1:0] fail_node_i,
    output logic out_stale_o,
    output logic parity_err_o
);

  localparam int unsigned Stages = 3;

  // Track the first beat of every table packet through the stages of the CRC unit
  logic [Stages-1:0] track_q;
  logic [Stages-1:0][NodeWidth-1:0] dst_q;
  logic [Stages-1:0] par_q;
  logic [Stages-1:0] stale_q;
  logic [Stages-1:0] stale;
  logic fresh_q;
  logic [DestFails-1:0] fail_q;
  logic [DestFails-1:0][NodeWidth-1:0] fail_node_q;
  logic in_track;
  logic [NodeWidth-1:0] in_dst;

  assign in_track = in_valid_i && in_beat_i.first && (in_beat_i.own_entry || in_beat_i.peer_entry);
  assign in_dst   = beat_dst(in_beat_i);

  // Mark a packet stale when its destination fails after it was scheduled. The first stage
  // also checks the failures of the cycle before, in which its packet was scheduled, so that
  // the compare stays off the path through the scheduler.
  always_comb begin
    for (int unsigned s = 0; s < Stages; s++) begin
      stale[s] = stale_q[s] || (track_q[s] && dest_failed(fail_i, fail_node_i, dst_q[s]));
    end
    stale[0] = stale[0] || (track_q[0] && fresh_q && dest_failed(fail_q, fail_node_q, dst_q[0]));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_q <= '0;
      dst_q <= '0;
      par_q <= '0;
      stale_q <= '0;
      fresh_q <= 1'b0;
      fail_q <= '0;
      fail_node_q <= '0;
    end else begin
      fresh_q <= advance_i;
      fail_q <= fail_i;
      fail_node_q <= fail_node_i;
      if (advance_i) begin
        track_q <= {track_q[Stages-2:0], in_track};
        dst_q   <= {dst_q[Stages-2:0], in_dst};
        par_q   <= {par_q[Stages-2:0], ^{in_track, in_dst}};
        stale_q <= {stale[Stages-2:0], 1'b0};
      end else begin
        stale_q <= stale;
      end
    end
  end

  assign out_stale_o = stale[Stages-1];

  // Check the tracked destinations
  logic parity_err_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      parity_err_q <= 1'b0;
    end else begin
      parity_err_q <= 1'b0;
      for (int unsigned s = 0; s < Stages; s++) begin
        if ((^{track_q[s], dst_q[s]}) != par_q[s]) begin
          parity_err_q <= 1'b1;
        end
      end
    end
  end

  assign parity_err_o = parity_err_q;

endmodule
