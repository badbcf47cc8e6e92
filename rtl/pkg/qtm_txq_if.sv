// Sequenced packet from the destination table to one transmitter

interface qtm_txq_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;
  tx_req_t req;
  logic parity;  // even parity over req, the voter's own for a PIO request
  logic pio;
  logic [SeqWidth-1:0] seq;
  logic [IncWidth-1:0] inc;
  logic sync;

  // Whether the transmitter holds a live packet to look_node, answered a cycle later
  logic [NodeWidth-1:0] look_node;
  logic look_hit;

  // Reset of a destination, given to both transmitters in the same cycle
  logic reset_valid;
  logic [NodeWidth-1:0] reset_node;

  modport src(
      output valid, req, parity, pio, seq, inc, sync, look_node, reset_valid, reset_node,
      input ready, look_hit
  );
  modport dst(
      input valid, req, parity, pio, seq, inc, sync, look_node, reset_valid, reset_node,
      output ready, look_hit
  );
  modport mon(
      input valid, ready, req, parity, pio, seq, inc, sync, look_node, look_hit, reset_valid,
      reset_node
  );
endinterface
