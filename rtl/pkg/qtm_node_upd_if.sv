// Destination state change requested by a transmitter or software

interface qtm_node_upd_if;
  import qtm_pkg::*;

  typedef enum logic [1:0] {
    NODE_REBIND = 2'd0,  // bind to port
    NODE_DOWN   = 2'd1,  // mark down
    NODE_RESET  = 2'd2,  // new incarnation, up, sync pending
    NODE_SYNCED = 2'd3   // sync packet acknowledged OK
  } node_op_e;

  logic valid;
  logic ready;
  node_op_e op;
  logic [NodeWidth-1:0] node;
  logic port;

  modport src(output valid, op, node, port, input ready);
  modport dst(input valid, op, node, port, output ready);
  modport mon(input valid, ready, op, node, port);
endinterface
