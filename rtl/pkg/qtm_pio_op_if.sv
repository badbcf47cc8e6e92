// Captured PIO op stream

interface qtm_pio_op_if;
  import qtm_pkg::*;

  logic valid;
  logic valid_b;  // the same valid from a second register
  logic ready;
  pio_op_t op;
  logic parity;  // even parity over op

  modport src(output valid, valid_b, op, parity, input ready);
  modport dst(input valid, valid_b, op, parity, output ready);
  modport mon(input valid, valid_b, ready, op, parity);
endinterface
