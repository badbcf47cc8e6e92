// Cover points of the test plan

typedef enum int {
  FAULT_NONE,
  FAULT_DROP,
  FAULT_CORRUPT,
  FAULT_DUP,
  FAULT_DELAY,
  FAULT_RX_DROP
} fault_e;

typedef enum int {
  VOTE_AGREE,
  VOTE_MAJORITY,
  VOTE_LAG_OUT,
  VOTE_LONE_OUT,
  VOTE_PROBATION,
  VOTE_HALT,
  VOTE_SIMPLEX,
  VOTE_ERR_OP
} vote_e;

typedef enum int {
  CHAN_PIO_AW,
  CHAN_PIO_B,
  CHAN_MEM_AW,
  CHAN_MEM_W,
  CHAN_MEM_AR,
  CHAN_FAB_TX,
  CHAN_FAB_RX,
  CHAN_OTHER
} chan_e;

typedef enum int {
  RESET_GLOBAL,
  RESET_SOFT,
  RESET_FORCE_CLEAR,
  RESET_PEER
} reset_e;

class qtm_coverage;
  op_kind_e op_kind;
  int op_size;
  int op_lane;
  bit op_bus_aligned;
  loc_reg_e op_loc;
  pkt_type_e pkt_type;
  int pkt_len;
  int pkt_port;
  bit pkt_sync;
  int in_len;
  int in_align;
  bit in_cross4k;
  int in_port;
  fault_e fault;
  int fault_port;
  bit ack_from_hub;
  int ack_status;
  int ack_port;
  chan_e chan;
  bit chan_stalled;
  vote_e vote;
  int vote_live;
  reset_e reset_kind;
  bit retry_other;
  int latency;

  covergroup cg_op;
    coverpoint op_kind;
    coverpoint op_size {bins size[] = {0, 1, 2, 3};}
    coverpoint op_lane {bins lane[] = {[0 : 7]};}
    coverpoint op_bus_aligned;
    kind_size: cross op_kind, op_size;
  endgroup

  covergroup cg_local;
    coverpoint op_loc;
    coverpoint op_kind {bins write = {OP_LOC_WRITE}; bins read = {OP_LOC_READ};}
    coverpoint op_size {bins size[] = {0, 1, 2, 3};}
    loc_kind: cross op_loc, op_kind;
  endgroup

  covergroup cg_hub_pkt;
    coverpoint pkt_type {bins write = {PKT_WRITE}; bins read_req = {PKT_READ_REQ}; bins irq = {PKT_INTERRUPT};
                         bins ack = {PKT_ACK};}
    coverpoint pkt_len {bins zero = {0}; bins one = {1}; bins two = {2}; bins four = {4}; bins eight = {8};}
    coverpoint pkt_port {bins port[] = {0, 1};}
    coverpoint pkt_sync;
    type_port: cross pkt_type, pkt_port;
  endgroup

  covergroup cg_in_pkt;
    coverpoint in_len {
      bins one = {1};
      bins short_payload = {[2 : 15]};
      bins sixteen = {16};
      bins staged_small = {[17 : 31]};
      bins word = {32};
      bins medium_payload = {[33 : 255]};
      bins long_payload = {[256 : 511]};
      bins full = {512};
    }
    coverpoint in_align {bins align[] = {[0 : 31]};}
    coverpoint in_cross4k;
    coverpoint in_port {bins port[] = {0, 1};}
    len_port: cross in_len, in_port;
  endgroup

  covergroup cg_fault;
    coverpoint fault;
    coverpoint fault_port {bins port[] = {0, 1};}
    fault_port_x: cross fault, fault_port;
  endgroup

  covergroup cg_ack;
    coverpoint ack_from_hub;
    coverpoint ack_status {bins ok = {ACK_OK}; bins denied = {ACK_DENIED}; bins resync = {ACK_RESYNC};}
    coverpoint ack_port {bins port[] = {0, 1};}
    dir_status: cross ack_from_hub, ack_status;
    dir_port: cross ack_from_hub, ack_port;
  endgroup

  covergroup cg_stall;
    coverpoint chan;
    coverpoint chan_stalled;
    chan_x: cross chan, chan_stalled;
  endgroup

  covergroup cg_vote;
    coverpoint vote;
    coverpoint vote_live {bins live[] = {1, 2, 3};}
  endgroup

  covergroup cg_reset;
    coverpoint reset_kind;
  endgroup

  covergroup cg_retry;
    coverpoint retry_other;
  endgroup

  covergroup cg_latency;
    coverpoint latency {bins fast = {[0 : 8]}; bins budget = {[9 : 12]}; bins over = {[13 : $]};}
  endgroup

  function new();
    cg_op = new();
    cg_local = new();
    cg_hub_pkt = new();
    cg_in_pkt = new();
    cg_fault = new();
    cg_ack = new();
    cg_stall = new();
    cg_vote = new();
    cg_reset = new();
    cg_retry = new();
    cg_latency = new();
  endfunction

  function void summary();
    $display("coverage: op %0.1f%%, local %0.1f%%, hub packets %0.1f%%, peer writes %0.1f%%, faults %0.1f%%, acks %0.1f%%",
             cg_op.get_coverage(), cg_local.get_coverage(), cg_hub_pkt.get_coverage(), cg_in_pkt.get_coverage(),
             cg_fault.get_coverage(), cg_ack.get_coverage());
    $display("coverage: stalls %0.1f%%, votes %0.1f%%, resets %0.1f%%, retries %0.1f%%, latency %0.1f%%",
             cg_stall.get_coverage(), cg_vote.get_coverage(), cg_reset.get_coverage(), cg_retry.get_coverage(),
             cg_latency.get_coverage());
  endfunction

  function void sample_op(qtm_pio_op op);
    op_kind = op.kind;
    op_size = op.size_log;
    op_lane = op.remote_addr[2:0];
    op_bus_aligned = op.axsize == 3;
    op_loc = loc_reg_e'(op.loc_reg);
    cg_op.sample();
    if (op.kind inside {OP_LOC_WRITE, OP_LOC_READ}) cg_local.sample();
  endfunction

  function void sample_hub_packet(qtm_packet pkt);
    pkt_type = pkt.ptype;
    pkt_len = pkt.len;
    pkt_port = pkt.port;
    pkt_sync = pkt.sync;
    cg_hub_pkt.sample();
  endfunction

  function void sample_in_packet(qtm_packet pkt, int port);
    in_len = pkt.len;
    in_align = pkt.addr[4:0];
    in_cross4k = (pkt.addr[11:0] + pkt.len) > 'h1000;
    in_port = port;
    cg_in_pkt.sample();
  endfunction

  function void sample_fault(fault_e kind, int port);
    fault = kind;
    fault_port = port;
    cg_fault.sample();
  endfunction

  function void sample_ack(bit from_hub, int status, int port);
    ack_from_hub = from_hub;
    ack_status = status;
    ack_port = port;
    cg_ack.sample();
  endfunction

  function void sample_stall(int unit, string name, bit valid, bit ready);
    if (!valid) return;
    case (name)
      "pio_aw": chan = CHAN_PIO_AW;
      "pio_b": chan = CHAN_PIO_B;
      "mem_aw": chan = CHAN_MEM_AW;
      "mem_w": chan = CHAN_MEM_W;
      "mem_ar": chan = CHAN_MEM_AR;
      "fab_tx": chan = CHAN_FAB_TX;
      "fab_rx": chan = CHAN_FAB_RX;
      default: chan = CHAN_OTHER;
    endcase
    chan_stalled = !ready;
    cg_stall.sample();
  endfunction

  function void sample_vote(vote_e outcome, int live);
    vote = outcome;
    vote_live = live;
    cg_vote.sample();
  endfunction

  function void sample_reset(reset_e kind);
    reset_kind = kind;
    cg_reset.sample();
  endfunction

  function void sample_retry(bit other);
    retry_other = other;
    cg_retry.sample();
  endfunction

  function void sample_latency(int cycles);
    latency = cycles;
    cg_latency.sample();
  endfunction
endclass
