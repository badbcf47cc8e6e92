// Transmit output register

module qtm_tx_out
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic freeze_i,
    output logic advance_o,
    input logic in_valid_i,
    input beat_t in_beat_i,
    input logic [CrcWidth-1:0] in_crc_i,
    input logic [CrcWidth-1:0] held_crc_i,
    input logic in_stale_i,
    input logic [DestFails-1:0] fail_i,
    input logic [DestFails-1:0][NodeWidth-1:0] fail_node_i,
    output logic tx_tvalid,
    input logic tx_tready,
    output logic [FabDataWidth-1:0] tx_tdata,
    output logic [FabKeepWidth-1:0] tx_tkeep,
    output logic tx_tlast,
    output logic parity_err_o,
    input logic up_req_i,
    input logic peer_down_i,
    output logic port_down_o,
    output logic link_dead_o,
    output logic link_stuck_o,
    output logic stall_evt_o,
    output logic own_done_o,
    output logic peer_done_o
);

  typedef struct packed {
    logic [FabDataWidth-1:0] data;
    logic [FabKeepWidth-1:0] parity;
    logic [FabKeepWidth-1:0] keep;
    logic last;
    logic own_entry;
    logic peer_entry;
    logic first;  // first beat of a table packet
  } out_beat_t;

  // Merge the CRC into its lanes
  logic [CrcWidth-1:0] crc;
  logic [CrcWidth-1:0] rotated;
  logic [3:0] crc_parity;
  logic [3:0] rotated_parity;
  out_beat_t merged;

  assign crc = in_beat_i.crc_held ? held_crc_i : in_crc_i;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      crc_parity[b] = ^crc[8*b+:8];
    end
    rotated = 32'({crc, crc} >> (8 * (4 - 32'(in_beat_i.crc_rotate))));
    rotated_parity = 4'({crc_parity, crc_parity} >> (4 - 32'(in_beat_i.crc_rotate)));
    merged.keep = in_beat_i.keep;
    merged.last = in_beat_i.last;
    merged.own_entry = in_beat_i.own_entry;
    merged.peer_entry = in_beat_i.peer_entry;
    merged.first = in_beat_i.first && (in_beat_i.own_entry || in_beat_i.peer_entry);
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      if (in_beat_i.crc_lanes[i]) begin
        merged.data[8*i+:8] = rotated[8*(i%4)+:8];
        merged.parity[i] = rotated_parity[i%4];
      end else begin
        merged.data[8*i+:8] = in_beat_i.data[8*i+:8];
        merged.parity[i] = in_beat_i.parity[i];
      end
    end
  end

  // Output register with one spare so that tready stays off the pipeline enables
  logic main_valid_q;
  out_beat_t main_q;
  logic spare_valid_q;
  out_beat_t spare_q;
  logic pop;
  logic incoming;

  // A table packet whose destination failed after it was scheduled is dropped here, unless its
  // first beat is already valid on the link. Its beats pass through the register without tvalid
  // and without waiting for tready, so that its last beat still retires it in order.
  logic main_drop_q;
  logic spare_stale_q;
  logic dropping_q;
  logic spare_stale;
  logic hold_main;
  logic load_drop;
  logic load_last;
  logic spare_failed;
  logic port_down_q;

  assign spare_failed = dest_failed(fail_i, fail_node_i, spare_q.data[NodeWidth-1:0]);
  assign spare_stale = spare_stale_q || (spare_q.first && spare_failed);

  assign advance_o = !spare_valid_q;
  assign incoming = in_valid_i && advance_o;
  assign pop = main_valid_q && (tx_tready || main_drop_q) && !freeze_i;
  assign hold_main = main_valid_q && !pop;

  // Drop every table packet that has not started while this port is down and the peer is up,
  // because its entry has been taken off this link and goes to the peer port instead
  logic down_drop;

  assign down_drop = port_down_q && !peer_down_i;

  // Decide at the first beat, and drop the rest of its packet with it
  always_comb begin
    if (spare_valid_q) begin
      load_drop = spare_q.first ? (spare_stale || down_drop) : dropping_q;
      load_last = spare_q.last;
    end else begin
      load_drop = merged.first ? (in_stale_i || down_drop) : dropping_q;
      load_last = merged.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      main_q <= '0;
      spare_valid_q <= 1'b0;
      spare_q <= '0;
      main_drop_q <= 1'b0;
      spare_stale_q <= 1'b0;
      dropping_q <= 1'b0;
    end else if (hold_main) begin
      if (incoming) begin
        spare_valid_q <= 1'b1;
        spare_q <= merged;
        spare_stale_q <= in_stale_i;
      end else if (spare_valid_q) begin
        spare_stale_q <= spare_stale;
      end
    end else if (spare_valid_q) begin
      main_valid_q <= 1'b1;
      main_q <= spare_q;
      main_drop_q <= load_drop;
      dropping_q <= load_drop && !load_last;
      spare_valid_q <= 1'b0;
      spare_stale_q <= 1'b0;
    end else begin
      main_valid_q <= incoming;
      main_drop_q  <= load_drop && incoming;
      if (incoming) begin
        main_q <= merged;
        dropping_q <= load_drop && !load_last;
      end
    end
  end

  // Freeze and reset withdraw tvalid at once, even in mid-packet, on purpose. Reset forces the
  // freeze low, so it is gated here in its own right.
  assign tx_tvalid = main_valid_q && !main_drop_q && !freeze_i && rst_ni;
  assign tx_tdata = main_q.data;
  assign tx_tkeep = main_q.keep;
  assign tx_tlast = main_q.last;

  // Report the last beat of a packet taken by the link
  assign own_done_o = pop && main_q.last && main_q.own_entry;
  assign peer_done_o = pop && main_q.last && main_q.peer_entry;

  // Check byte parity at the output
  logic parity_err_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      parity_err_q <= 1'b0;
    end else begin
      parity_err_q <= main_valid_q &&
          |((byte_parity128(main_q.data) ^ main_q.parity) & main_q.keep);
    end
  end
  assign parity_err_o = parity_err_q;

  // Detect a stalled link; a zero limit turns the check off. The port stays down until software
  // returns it to service, and the stall count starts again from that cycle.
  logic [TimerWidth-1:0] stall_count_q;
  logic stall_evt_q;
  logic stalled;

  logic stall_over;

  assign stalled = main_valid_q && !main_drop_q && !tx_tready && !freeze_i;
  assign stall_over = (cfg_i.link_stall_limit != '0) && (stall_count_q >= cfg_i.link_stall_limit);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stall_count_q <= '0;
      port_down_q   <= 1'b0;
      stall_evt_q   <= 1'b0;
    end else begin
      stall_evt_q <= 1'b0;
      if (!stalled || up_req_i) begin
        stall_count_q <= '0;
      end else if (stall_count_q != '1) begin
        stall_count_q <= stall_count_q + 1'b1;
      end
      if (up_req_i) begin
        port_down_q <= 1'b0;
      end else if (!port_down_q && stall_over) begin
        port_down_q <= 1'b1;
        stall_evt_q <= 1'b1;
      end
    end
  end
  assign port_down_o  = port_down_q;

  // A down port whose beat is still stalled past the limit holds its packets for good
  assign link_dead_o  = port_down_q && stalled && stall_over;

  // A beat stalled for an ACK timeout counts as stuck, so that a packet of a rebound destination
  // behind it can be retried on the other port before this one is marked down
  assign link_stuck_o = stalled && (stall_count_q >= cfg_i.ack_timeout);
  assign stall_evt_o  = stall_evt_q;

  logic unused;
  assign unused = ^{cfg_i, in_beat_i.data_bytes, in_beat_i.crc_end, main_q.first};

endmodule
