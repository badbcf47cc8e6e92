// Received ACK, routed to the transmitter named by its tag

interface qtm_ack_rx_if;
  import qtm_pkg::*;

  logic valid;
  logic [NodeWidth-1:0] node;  // source of the packet
  logic [SeqWidth-1:0] seq;
  logic [IncWidth-1:0] inc;
  logic [TagWidth-1:0] tag;
  ack_status_e status;

  modport src(output valid, node, seq, inc, tag, status);
  modport dst(input valid, node, seq, inc, tag, status);
endinterface
