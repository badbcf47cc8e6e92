// Read response replay between a transmitter and the read comparator

interface qtm_replay_if;
  import qtm_pkg::*;

  // Transmitter asks for a repeated fetch of a timed-out READ_RSP
  logic req_valid;
  logic req_ready;
  logic req_port;  // transmitter whose table holds the entry
  logic [TxEntryWidth-1:0] req_entry;
  logic [MemAddrWidth-1:0] req_addr;  // slice address of the first byte
  logic [LenWidth-1:0] req_len;  // bytes of the original request

  // Comparator hands back the verdict, one pulse per request
  logic done_valid;
  logic done_port;
  logic [TxEntryWidth-1:0] done_entry;
  logic done_err;  // send an error READ_RSP without payload
  logic [SlotWidth-1:0] done_slot;  // payload slot when done_err is low

  modport tx(output req_valid, req_port, req_entry, req_addr, req_len,
             input req_ready, done_valid, done_port, done_entry, done_err, done_slot);
  modport cmp(input req_valid, req_port, req_entry, req_addr, req_len,
              output req_ready, done_valid, done_port, done_entry, done_err, done_slot);
endinterface
