// Testbench configuration and knobs

class qtm_env_cfg;
  // Nodes and streams
  bit [NodeWidth-1:0] hub_node = 8'h10;
  bit [NodeWidth-1:0] peer_node[NumPeers] = '{8'h20, 8'h21, 8'h22};
  bit [IncWidth-1:0] inc_base = 8'h40;

  // Limits, in cycles
  int unsigned skew_limit = 3000;
  int unsigned mem_read_timeout = 40000;
  int unsigned mem_write_timeout = 40000;
  int unsigned pio_read_timeout = 200000;
  int unsigned ack_timeout = 2500;
  int unsigned same_port_retries = 3;
  int unsigned other_port_retries = 3;
  int unsigned link_stall_limit = 60000;
  bit allow_simplex = 1;
  bit [NumSlices-1:0] live_mask = 3'b111;
  bit [NumSlices-1:0] probation = 3'b000;

  // Inbound windows, one per peer, and the remote windows the program targets
  int unsigned in_window[NumPorts] = '{9'd5, 9'd300};
  bit [MemAddrWidth-1:0] in_base[NumPorts] = '{40'h01_0000_0000, 40'h02_0040_0000};
  int unsigned in_size = 'h0002_0000;
  int unsigned in_span = 'h0000_8000;

  // Program shape
  int unsigned num_ops = 40;
  int unsigned weight_write = 50;
  int unsigned weight_irq = 10;
  int unsigned weight_read = 10;
  int unsigned weight_local = 10;
  int unsigned weight_bad = 5;

  // Slice models
  int unsigned skew_max[NumSlices] = '{0, 40, 120};
  int unsigned stall_percent = 20;
  int unsigned stall_max = 30;
  int unsigned max_writes_out = 6;

  // Memory models
  int unsigned mem_latency = 20;
  int unsigned mem_latency_jitter = 8;
  int unsigned mem_stall_percent = 0;

  // Fabric
  int unsigned tx_stall_percent = 0;
  int unsigned rx_gap_percent = 20;
  int unsigned peer_writes = 0;
  int unsigned peer_len_min = 1;
  int unsigned peer_len_max = 512;
  int unsigned peer_window = 8;
  int unsigned peer_ack_timeout = 3000;
  int unsigned peer_max_sends = 7;
  int unsigned fault_drop_percent = 0;
  int unsigned fault_corrupt_percent = 0;
  int unsigned fault_dup_percent = 0;
  int unsigned fault_delay_percent = 0;
  int unsigned fault_rx_drop_percent = 0;
  int unsigned fault_ack_drop_percent = 0;
  int unsigned other_port_percent = 0;

  // Divergence knobs: -1 is off
  int diverge_slice = -1;
  int diverge_op = -1;
  bit diverge_mem = 0;

  // Ring software: producer values the hub returned by op, consumer values written by op, and whether
  // consumer writes must still leave the index alone
  bit [15:0] ring_producer_seen[int];
  bit [15:0] ring_consumer_set[int];
  bit ring_consume_held;

  // Run control
  longint unsigned watchdog_cycles = 400000;
  bit verbose = 0;

  function void from_plusargs();
    int value;
    if ($value$plusargs("ops=%d", value)) num_ops = value;
    if ($value$plusargs("peer_writes=%d", value)) peer_writes = value;
    if ($value$plusargs("mem_latency=%d", value)) mem_latency = value;
    if ($value$plusargs("watchdog=%d", value)) watchdog_cycles = value;
    if ($value$plusargs("weight_bad=%d", value)) weight_bad = value;
    if ($value$plusargs("weight_read=%d", value)) weight_read = value;
    if ($value$plusargs("weight_local=%d", value)) weight_local = value;
    if ($test$plusargs("verbose")) verbose = 1;
  endfunction
endclass
