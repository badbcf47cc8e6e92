// Received packet record for acceptance

interface qtm_rx_hdr_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;
  pkt_hdr_t hdr;
  logic has_slot;  // payload staged in a buffer slot
  logic [SlotWidth-1:0] slot;
  logic [127:0] data;  // payload of 16 bytes or less, byte 0 at bits [7:0]
  logic [15:0] data_par;  // byte parity of data

  modport src(output valid, hdr, has_slot, slot, data, data_par, input ready);
  modport dst(input valid, hdr, has_slot, slot, data, data_par, output ready);
  modport mon(input valid, ready, hdr, has_slot, slot, data, data_par);
endinterface
