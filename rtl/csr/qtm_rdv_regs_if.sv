// Ring and rendezvous registers between the register block and the interrupt unit

interface qtm_rdv_regs_if;
  import qtm_pkg::*;

  // Ring and block placement, fixed while the hub is enabled
  logic [MemAddrWidth-1:0] ring_base;
  logic [RingIndexWidth-1:0] ring_mask;  // ring size minus one
  logic [MemAddrWidth-1:0] block_base;

  // Consumer index write, already checked against the producer index
  logic consumer_we;
  logic [RingIndexWidth-1:0] consumer_wdata;
  logic [RingIndexWidth-1:0] producer;
  logic [RingIndexWidth-1:0] consumer;

  // Rendezvous word write with each slice's own copy
  logic proposal_we;
  logic [1:0] proposal_word;
  logic [PioStrbWidth-1:0] proposal_strb;
  logic [NumSlices-1:0][PioDataWidth-1:0] proposal_wdata;
  logic round_busy;  // the last round waits for its reflection

  modport csr(
      output ring_base, ring_mask, block_base, consumer_we, consumer_wdata, proposal_we,
      proposal_word, proposal_strb, proposal_wdata,
      input producer, consumer, round_busy
  );
  modport rdv(
      input ring_base, ring_mask, block_base, consumer_we, consumer_wdata, proposal_we,
      proposal_word, proposal_strb, proposal_wdata,
      output producer, consumer, round_busy
  );
endinterface
