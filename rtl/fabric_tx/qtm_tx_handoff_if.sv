// Packet and status exchange between the two transmitters

interface qtm_tx_handoff_if;
  import qtm_pkg::*;
  import qtm_tx_pkg::*;

  // Packet of the sender's table to be sent on the receiver's port
  logic valid;
  logic ready;
  link_pkt_t pkt;

  // Header of that packet scheduled, or dropped on a down port
  logic sent_valid;
  logic [TxEntryWidth-1:0] sent_entry;

  // Destination updates the sender has issued, and its port state
  logic upd_valid;
  logic [1:0] upd_op;  // node_op_e encoding
  logic [NodeWidth-1:0] upd_node;
  logic upd_port;
  logic port_down;

  modport src(
      output valid, pkt, upd_valid, upd_op, upd_node, upd_port, port_down,
      input ready, sent_valid, sent_entry
  );
  modport dst(
      input valid, pkt, upd_valid, upd_op, upd_node, upd_port, port_down,
      output ready, sent_valid, sent_entry
  );
endinterface
