// ACK to be sent on one port

interface qtm_ack_req_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;  // a queue entry is free this cycle
  logic [NodeWidth-1:0] node;  // destination of the ACK
  logic [SeqWidth-1:0] seq;
  logic [IncWidth-1:0] inc;
  logic [TagWidth-1:0] tag;
  ack_status_e status;

  modport src(output valid, node, seq, inc, tag, status, input ready);
  modport dst(input valid, node, seq, inc, tag, status, output ready);
  modport mon(input valid, ready, node, seq, inc, tag, status);
endinterface
