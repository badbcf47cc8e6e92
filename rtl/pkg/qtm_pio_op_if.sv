// Captured PIO op stream

interface qtm_pio_op_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;
  pio_op_t op;
  logic parity;  // even parity over op

  modport src(output valid, op, parity, input ready);
  modport dst(input valid, op, parity, output ready);
  modport mon(input valid, ready, op, parity);
endinterface
