// One op of the slices' program

typedef enum int {
  OP_WRITE,
  OP_IRQ,
  OP_READ,
  OP_LOC_WRITE,
  OP_LOC_READ,
  OP_BAD_WRITE,
  OP_BAD_READ
} op_kind_e;

typedef enum int {
  BAD_REGION,
  BAD_STROBE_GAP,
  BAD_STROBE_ALIGN,
  BAD_RESERVED_BITS,
  BAD_BURST,
  BAD_READ_ALIGN,
  BAD_IRQ_READ
} bad_kind_e;

// Slice-visible registers the program touches
typedef enum int {
  LOC_HUB_ID,
  LOC_SCRATCH,
  LOC_JOIN,
  LOC_RING,
  LOC_RENDEZVOUS,
  LOC_UNLISTED,
  LOC_RING_PRODUCER
} loc_reg_e;

class qtm_pio_op;
  rand op_kind_e kind;
  rand int unsigned peer;
  rand bit [1:0] size_log;
  rand bit [WindowWidth-1:0] window;
  rand bit [OffsetWidth-1:0] offset;
  rand bit [PioDataWidth-1:0] data;
  rand bit [PioIdWidth-1:0] id;
  rand bit bus_aligned;
  rand bad_kind_e bad;
  rand int unsigned loc_reg;

  int unsigned weight_write = 50;
  int unsigned weight_irq = 10;
  int unsigned weight_read = 10;
  int unsigned weight_local = 10;
  int unsigned weight_bad = 5;

  constraint c_kind {
    kind dist {
      OP_WRITE := weight_write,
      OP_IRQ := weight_irq,
      OP_READ := weight_read,
      OP_LOC_WRITE := weight_local / 2,
      OP_LOC_READ := weight_local - weight_local / 2,
      OP_BAD_WRITE := weight_bad,
      OP_BAD_READ := weight_bad
    };
    peer < NumPorts;
    offset < 'h2000;
    loc_reg dist {LOC_HUB_ID := 3, LOC_SCRATCH := 6, LOC_JOIN := 1, LOC_RING := 1, LOC_RENDEZVOUS := 1,
                  LOC_UNLISTED := 1};
    kind == OP_BAD_WRITE -> bad inside {BAD_REGION, BAD_STROBE_GAP, BAD_STROBE_ALIGN, BAD_RESERVED_BITS,
                                        BAD_BURST};
    kind == OP_BAD_READ -> bad inside {BAD_REGION, BAD_READ_ALIGN, BAD_IRQ_READ, BAD_RESERVED_BITS, BAD_BURST};
  }

  // Program position and the bus view
  int index = -1;
  bit extra;

  // A consumer write of the ring software: it writes the value of an earlier producer read (ring_source,
  // -1 for none), or with ring_ahead a value far beyond it, which the hub must ignore
  bit ring_software;
  bit ring_ahead;
  int ring_source = -1;
  bit [NodeWidth-1:0] dst_node;
  bit [FabAddrWidth-1:0] remote_addr;
  int unsigned nbytes;
  bit [PioAddrWidth-1:0] axaddr;
  bit [2:0] axsize;
  bit [7:0] axlen;
  bit [PioStrbWidth-1:0] strb;
  bit [PioDataWidth-1:0] wdata[$];

  function bit is_write();
    return kind inside {OP_WRITE, OP_IRQ, OP_LOC_WRITE, OP_BAD_WRITE};
  endfunction

  function bit is_bad();
    return kind inside {OP_BAD_WRITE, OP_BAD_READ};
  endfunction

  // Rendezvous writes are compared on address and strobes only
  function bit is_rendezvous();
    return kind inside {OP_LOC_WRITE, OP_LOC_READ} && loc_reg == LOC_RENDEZVOUS;
  endfunction

  function bit is_remote();
    return kind inside {OP_WRITE, OP_IRQ, OP_READ};
  endfunction

  // Fill the bus fields from the drawn ones
  function void build(qtm_env_cfg cfg);
    bit [2:0] lane;
    bit [1:0] region;
    nbytes = 1 << size_log;
    dst_node = cfg.peer_node[peer];
    offset = offset & ~(OffsetWidth'(nbytes - 1));
    remote_addr = {window, offset};
    lane = remote_addr[2:0];
    axlen = 0;
    wdata.delete();
    case (kind)
      OP_IRQ: region = PIO_REGION_IRQ;
      OP_LOC_WRITE, OP_LOC_READ: region = PIO_REGION_LOCAL;
      default: region = PIO_REGION_MEMORY;
    endcase
    if (kind inside {OP_LOC_WRITE, OP_LOC_READ}) begin
      case (loc_reg)
        LOC_HUB_ID: remote_addr = qtm_reg_pkg::LocRegHubId;
        LOC_SCRATCH: remote_addr = qtm_reg_pkg::LocRegScratch;
        LOC_JOIN: remote_addr = qtm_reg_pkg::LocRegJoin;
        LOC_RING: remote_addr = qtm_reg_pkg::LocRegRingConsumer;
        LOC_RING_PRODUCER: remote_addr = qtm_reg_pkg::LocRegRingProducer;
        LOC_RENDEZVOUS: remote_addr = qtm_reg_pkg::LocRegRendezvous + 8 * offset[4:0];
        default: remote_addr = 'h040 + 8 * offset[2:0];
      endcase
      remote_addr[2:0] = lane;
      axaddr = {2'(region), 34'd0, 12'(remote_addr)};
    end else begin
      axaddr = {2'(region), 6'd0, dst_node, remote_addr};
    end
    axsize = bus_aligned && is_write() ? 3'd3 : 3'(size_log);
    if (axsize == 3) axaddr[2:0] = 0;
    strb = 8'((1 << nbytes) - 1) << lane;
    if (kind inside {OP_BAD_WRITE, OP_BAD_READ}) make_bad(lane);
    wdata.push_back(data);
    if (axlen == 1) wdata.push_back(~data);
  endfunction

  function void make_bad(bit [2:0] lane);
    case (bad)
      BAD_REGION: axaddr[PioRegionLsb+:2] = PIO_REGION_INVALID;
      BAD_STROBE_GAP: begin
        axsize = 3;
        axaddr[2:0] = 0;
        strb = 8'b0000_0101 << (lane & 3'd4);
      end
      BAD_STROBE_ALIGN: begin
        axsize = 3;
        axaddr[2:0] = 0;
        strb = 8'b0000_0011 << ((lane | 3'd1) & 3'd5);
      end
      BAD_RESERVED_BITS: axaddr[40+:6] = 6'h21;
      BAD_BURST: begin
        axlen = 1;
        axsize = 3;
        axaddr[2:0] = 0;
        strb = '1;
      end
      BAD_READ_ALIGN: begin
        axsize = 3;
        axaddr[2:0] = 3'd4;
      end
      BAD_IRQ_READ: axaddr[PioRegionLsb+:2] = PIO_REGION_IRQ;
      default: ;
    endcase
  endfunction

  // Payload bytes of the remote packet, first strobed byte first
  function void payload(ref byte unsigned bytes[$]);
    bytes.delete();
    for (int i = 0; i < PioStrbWidth; i++) if (strb[i]) bytes.push_back(data[8*i+:8]);
  endfunction

  // Consumer index this write carries. The first slice to present it fixes the value for all, from the
  // producer read the hub answered; while consumption is held the value is one the hub must ignore.
  function bit [15:0] consumer_value(qtm_env_cfg cfg);
    bit [15:0] base;
    if (cfg.ring_consumer_set.exists(index)) return cfg.ring_consumer_set[index];
    // A voted-out slice can get here before any live slice has the producer value; its copy is discarded
    if (ring_source >= 0 && !cfg.ring_producer_seen.exists(ring_source)) return '0;
    base = ring_source >= 0 ? cfg.ring_producer_seen[ring_source] : '0;
    if (ring_ahead || cfg.ring_consume_held) base += 16'h4000 + 16'(data[13:0]);
    cfg.ring_consumer_set[index] = base;
    return base;
  endfunction

  // Vote identity: address, size, strobes, data and the error flag
  function bit same_vote(qtm_pio_op other);
    if (other == null) return 0;
    if (axaddr != other.axaddr || axsize != other.axsize || axlen != other.axlen || is_write() != other.is_write())
      return 0;
    if (is_write() && is_rendezvous()) return strb == other.strb;
    if (is_write()) return strb == other.strb && wdata == other.wdata;
    return 1;
  endfunction

  function qtm_pio_op clone();
    qtm_pio_op other = new();
    other.kind = kind;
    other.peer = peer;
    other.size_log = size_log;
    other.window = window;
    other.offset = offset;
    other.data = data;
    other.id = id;
    other.bus_aligned = bus_aligned;
    other.bad = bad;
    other.loc_reg = loc_reg;
    other.ring_software = ring_software;
    other.ring_ahead = ring_ahead;
    other.ring_source = ring_source;
    other.index = index;
    other.extra = extra;
    other.dst_node = dst_node;
    other.remote_addr = remote_addr;
    other.nbytes = nbytes;
    other.axaddr = axaddr;
    other.axsize = axsize;
    other.axlen = axlen;
    other.strb = strb;
    other.wdata = wdata;
    return other;
  endfunction

  function string describe();
    return $sformatf("op %0d %s addr %012h size %0d strb %02h data %016h", index, kind.name(), axaddr, axsize,
                     strb, data);
  endfunction
endclass
