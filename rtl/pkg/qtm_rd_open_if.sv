// Remote read opened at acceptance

interface qtm_rd_open_if;
  import qtm_pkg::*;

  // One pulse per accepted READ_REQ, never refused
  logic valid;
  logic [SlotWidth-1:0] slot;
  logic [NodeWidth-1:0] node;  // requester
  logic [SeqWidth-1:0] seq;  // the request's sequence number
  logic [TagWidth-1:0] tag;  // the request's tag
  logic [LenWidth-1:0] len;  // bytes requested, 1 to 512
  logic [MemAddrWidth-1:0] addr;  // slice address of the first byte
  logic port;  // transmitter holding the reserved table entry

  modport src(output valid, slot, node, seq, tag, len, addr, port);
  modport dst(input valid, slot, node, seq, tag, len, addr, port);
  modport mon(input valid, slot, node, seq, tag, len, addr, port);
endinterface
