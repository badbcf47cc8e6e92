// Voted packet request into the transmit side

interface qtm_tx_req_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;
  tx_req_t req;
  logic pio;  // takes a reserved PIO entry and goes first
  // READ_RSP: transmitter whose table entry was reserved at acceptance. The
  // request's data field carries the slice address, for a replay.
  logic port;

  // Allocation result, one pulse per accepted request, a fixed delay later
  logic done_valid;
  logic [SeqWidth-1:0] done_seq;
  logic [TagWidth-1:0] done_tag;

  modport src(output valid, req, pio, port, input ready, done_valid, done_seq, done_tag);
  modport dst(input valid, req, pio, port, output ready, done_valid, done_seq, done_tag);
  modport mon(input valid, ready, req, pio, port, done_valid, done_seq, done_tag);
endinterface
