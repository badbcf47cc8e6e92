// Buffer slot allocation and release

interface qtm_slot_if;
  import qtm_pkg::*;

  logic alloc_valid;  // a free slot is offered
  logic alloc_ready;  // the client takes it
  logic [SlotWidth-1:0] alloc_slot;
  logic free_valid;
  logic [SlotWidth-1:0] free_slot;

  modport client(input alloc_valid, alloc_slot, output alloc_ready, free_valid, free_slot);
  modport server(output alloc_valid, alloc_slot, input alloc_ready, free_valid, free_slot);
endinterface
