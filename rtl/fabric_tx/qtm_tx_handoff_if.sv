// Packet and status exchange between the two transmitters

interface qtm_tx_handoff_if;
  import qtm_pkg::*;
  import qtm_tx_pkg::*;

  // Packet of the sender's table to be sent on the receiver's port
  logic valid;
  logic ready;
  link_pkt_t pkt;
  logic par;  // even parity over pkt

  // Header of that packet scheduled, or dropped on a down port
  logic sent_valid;
  logic [TxEntryWidth-1:0] sent_entry;
  logic sent_drop;  // dropped: its timer starts at once

  // Last beat of that packet taken, or left behind a beat stalled past the link stall limit
  logic done_valid;
  logic [TxEntryWidth-1:0] done_entry;

  // Entries of the sender's table that an ACK has retired, and those whose destination failed
  logic [TxEntries-1:0] acked;
  logic [TxEntries-1:0] failed;

  // Destination updates the sender has issued, and its port state
  logic upd_valid;
  logic [1:0] upd_op;  // node_op_e encoding
  logic [NodeWidth-1:0] upd_node;
  logic upd_port;
  logic port_down;

  // New packet loaded by the receiver, and the hold of each of its new packet registers while
  // the sender still has older packets of that node to hand over
  logic np_load;
  logic np_load_index;
  logic [NodeWidth-1:0] np_load_dst;
  logic [NewPackets-1:0] hold;

  modport src(
      output valid, pkt, par, acked, failed, upd_valid, upd_op, upd_node, upd_port, port_down, hold,
      input ready, sent_valid, sent_entry, sent_drop, done_valid, done_entry, np_load,
      np_load_index, np_load_dst
  );
  modport dst(
      input valid, pkt, par, acked, failed, upd_valid, upd_op, upd_node, upd_port, port_down, hold,
      output ready, sent_valid, sent_entry, sent_drop, done_valid, done_entry, np_load,
      np_load_index, np_load_dst
  );
endinterface
