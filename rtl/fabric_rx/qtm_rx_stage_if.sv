// Receive staging between a receiver and the staging merge

interface qtm_rx_stage_if;
  import qtm_pkg::*;

  // Payload half-words in payload order, 16 bytes each
  logic hw_valid;
  logic hw_ready;
  logic [SlotWidth-1:0] hw_slot;
  logic [WordIndexWidth:0] hw_index;
  logic [FabDataWidth-1:0] hw_data;
  logic [FabKeepWidth-1:0] hw_par;
  logic hw_last;
  logic done;  // the last word of a staged packet was written

  // Staging slots
  logic slot_valid;
  logic [SlotWidth-1:0] slot;
  logic slot_take;
  logic free_valid;
  logic free_ready;
  logic [SlotWidth-1:0] free_slot;

  logic fault;  // parity error in the staging merge

  modport rx(
      output hw_valid, hw_slot, hw_index, hw_data, hw_par, hw_last, slot_take, free_valid,
      free_slot,
      input hw_ready, done, slot_valid, slot, free_ready, fault
  );
  modport stage(
      input hw_valid, hw_slot, hw_index, hw_data, hw_par, hw_last, slot_take, free_valid, free_slot,
      output hw_ready, done, slot_valid, slot, free_ready, fault
  );
  modport mon(
      input hw_valid, hw_slot, hw_index, hw_data, hw_par, hw_last, slot_take, free_valid,
      free_slot, hw_ready, done, slot_valid, slot, free_ready, fault
  );
endinterface
