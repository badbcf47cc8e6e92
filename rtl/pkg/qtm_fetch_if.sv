// Read of one slot handed from a slice's writer to the read comparator

interface qtm_fetch_if;
  import qtm_pkg::*;

  logic valid;
  logic ready;
  logic [SlotWidth-1:0] slot;
  logic [MemAddrWidth-1:0] addr;  // slice address of the first byte
  logic [LenWidth-1:0] len;  // bytes, 1 to 512

  // High from the cycle after a fetch handshake until the last R beat of
  // every fetch handed over on this slice has been taken
  logic busy;

  modport src(output valid, slot, addr, len, input ready, busy);
  modport dst(input valid, slot, addr, len, output ready, busy);
  modport mon(input valid, ready, slot, addr, len, busy);
endinterface
