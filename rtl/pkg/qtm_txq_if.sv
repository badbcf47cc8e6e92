// Sequenced packet from the destination table to one transmitter

interface qtm_txq_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;
  tx_req_t req;
  logic pio;
  logic [SeqWidth-1:0] seq;
  logic [IncWidth-1:0] inc;
  logic sync;

  modport src(output valid, req, pio, seq, inc, sync, input ready);
  modport dst(input valid, req, pio, seq, inc, sync, output ready);
  modport mon(input valid, ready, req, pio, seq, inc, sync);
endinterface
