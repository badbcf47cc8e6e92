// Inbound op appended to the replicator's queue

interface qtm_inb_op_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;
  inb_op_t op;

  modport src(output valid, op, input ready);
  modport dst(input valid, op, output ready);
  modport mon(input valid, ready, op);
endinterface
