// Qomolangma-TMR shared definitions

package qtm_pkg;

  // Slices and fabric ports
  localparam int unsigned NumSlices = 3;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned NodeWidth = 8;
  localparam int unsigned NumNodes = 256;

  // Slice PIO subordinate
  localparam int unsigned PioAddrWidth = 48;
  localparam int unsigned PioDataWidth = 64;
  localparam int unsigned PioStrbWidth = PioDataWidth / 8;
  localparam int unsigned PioIdWidth = 4;
  localparam int unsigned PioQueueDepth = 16;

  // Slice memory manager
  localparam int unsigned MemAddrWidth = 40;
  localparam int unsigned MemDataWidth = 256;
  localparam int unsigned MemStrbWidth = MemDataWidth / 8;
  localparam int unsigned MemIdWidth = 4;
  localparam int unsigned MemReadsOutstanding = 32;

  // Fabric stream
  localparam int unsigned FabDataWidth = 128;
  localparam int unsigned FabKeepWidth = FabDataWidth / 8;
  localparam int unsigned HeaderBytes = 12;
  localparam int unsigned CrcBytes = 4;
  localparam int unsigned MaxPayloadBytes = 512;
  localparam int unsigned LenWidth = 10;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned IncWidth = 8;
  localparam int unsigned TagWidth = 6;
  localparam int unsigned FabAddrWidth = 32;
  localparam int unsigned WindowWidth = 9;
  localparam int unsigned OffsetWidth = 23;

  // APB
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;

  // Shared buffer: 32 slots of 16 words of 32 bytes
  localparam int unsigned NumSlots = 32;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned WordsPerSlot = MaxPayloadBytes / MemStrbWidth;
  localparam int unsigned WordIndexWidth = $clog2(WordsPerSlot);
  localparam int unsigned BufAddrWidth = SlotWidth + WordIndexWidth;
  localparam int unsigned BufCheckWidth = 10;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BufReadLatency = 4;

  // Transmitter outstanding table
  localparam int unsigned TxEntries = 32;
  localparam int unsigned TxEntryWidth = $clog2(TxEntries);
  localparam int unsigned TxPioReserved = 4;

  // Access table
  localparam int unsigned NumWindows = 512;

  // Interrupt ring entry
  localparam int unsigned RingEntryBytes = 16;
  localparam int unsigned RingIndexWidth = 16;
  typedef enum logic [7:0] {
    RING_INTERRUPT = 8'd1,
    RING_HUB_EVENT = 8'd2,
    RING_OVERFLOW  = 8'd3,
    RING_RDV_DONE  = 8'd4
  } ring_kind_e;

  typedef struct packed {
    logic valid;
    logic rd;
    logic wr;
    logic [NodeWidth-1:0] src_node;
    logic [NodeWidth-1:0] src_mask;
    logic [MemAddrWidth-1:0] base;
    logic [OffsetWidth:0] size;  // bytes, up to 8 MB
  } acc_window_t;

  // Timer widths: 1 ms at 450 MHz is 450,000 cycles
  localparam int unsigned TimerWidth = 20;

  // Packet types
  typedef enum logic [2:0] {
    PKT_NONE      = 3'd0,
    PKT_WRITE     = 3'd1,
    PKT_READ_REQ  = 3'd2,
    PKT_READ_RSP  = 3'd3,
    PKT_INTERRUPT = 3'd4,
    PKT_ACK       = 3'd5
  } pkt_type_e;

  // ACK status in address bits [1:0]
  typedef enum logic [1:0] {
    ACK_OK     = 2'd0,
    ACK_DENIED = 2'd1,
    ACK_RESYNC = 2'd2
  } ack_status_e;

  // Header, 12 bytes little-endian: byte 0 is bits [7:0]
  typedef struct packed {
    logic [FabAddrWidth-1:0] addr;  // bytes 8..11
    logic [LenWidth-1:0] len;  // bytes 6..7 [15:6]
    logic [TagWidth-1:0] tag;  // bytes 6..7 [5:0]
    logic [SeqWidth-1:0] seq;  // bytes 4..5
    logic [IncWidth-1:0] inc;  // byte 3
    logic [3:0] rsvd;  // byte 2 [7:4]
    logic sync;  // byte 2 [3]
    pkt_type_e ptype;  // byte 2 [2:0]
    logic [NodeWidth-1:0] src;  // byte 1
    logic [NodeWidth-1:0] dst;  // byte 0
  } pkt_hdr_t;

  // READ_RSP address field
  localparam int unsigned RspErrBit = 31;
  localparam int unsigned RspTagLsb = 16;

  // Tag: bit 5 is the transmitting port, bits [4:0] the table entry
  localparam int unsigned TagPortBit = 5;

  // PIO address map, bits [47:46]
  typedef enum logic [1:0] {
    PIO_REGION_LOCAL   = 2'b00,
    PIO_REGION_INVALID = 2'b01,
    PIO_REGION_MEMORY  = 2'b10,
    PIO_REGION_IRQ     = 2'b11
  } pio_region_e;
  localparam int unsigned PioRegionLsb = 46;
  localparam int unsigned PioNodeLsb = 32;
  localparam int unsigned PioLocalWidth = 12;

  // One captured PIO access
  typedef struct packed {
    logic write;
    logic err;  // invalid access, answered SLVERR after the vote
    logic [PioIdWidth-1:0] id;
    logic [2:0] size;
    logic [PioAddrWidth-1:0] addr;
    logic [PioStrbWidth-1:0] strb;
    logic [PioDataWidth-1:0] data;
  } pio_op_t;

  // Voted request to the transmit side
  typedef struct packed {
    pkt_type_e ptype;  // WRITE, READ_REQ, INTERRUPT or READ_RSP
    logic [NodeWidth-1:0] dst;
    logic [FabAddrWidth-1:0] addr;
    logic [LenWidth-1:0] len;
    logic [PioDataWidth-1:0] data;  // payload byte 0 at bits [7:0]
    logic has_slot;  // payload in a buffer slot instead of data
    logic [SlotWidth-1:0] slot;
  } tx_req_t;

  // Inbound operation, in acceptance order
  typedef enum logic [2:0] {
    INB_WRITE   = 3'd0,  // payload to slice memory
    INB_IRQ     = 3'd1,  // interrupt ring entry
    INB_RDVAL   = 3'd2,  // PIO read value handed to each slice at this point
    INB_REFLECT = 3'd3,  // rendezvous block
    INB_EVENT   = 3'd4,  // hub event ring entry
    INB_READ    = 3'd5   // remote read fetched from every slice into a slot
  } inb_kind_e;

  // INB_READ: addr and len give the slice range, slot the buffer slot, data is unused.
  // INB_IRQ from acceptance: data holds ring entry bytes 0 to 13, and addr and
  // bytes 14 and 15 are filled by the interrupt unit on its way to the replicator.
  typedef struct packed {
    inb_kind_e kind;
    logic [MemAddrWidth-1:0] addr;  // slice byte address
    logic [LenWidth-1:0] len;  // bytes, 1..512
    logic has_slot;  // payload in a buffer slot
    logic [SlotWidth-1:0] slot;
    logic [127:0] data;  // short payload or entry, byte 0 at bits [7:0]
    logic err;  // INB_RDVAL: answer SLVERR
  } inb_op_t;

  // Configuration from the register block
  typedef struct packed {
    logic enable;
    logic allow_simplex;
    logic [NodeWidth-1:0] node_id;
    logic [IncWidth-1:0] inc_base;
    logic [TimerWidth-1:0] skew_limit;
    logic [TimerWidth-1:0] mem_read_timeout;
    logic [TimerWidth-1:0] mem_write_timeout;
    logic [TimerWidth-1:0] pio_read_timeout;
    logic [TimerWidth-1:0] ack_timeout;
    logic [3:0] same_port_retries;
    logic [3:0] other_port_retries;
    logic [TimerWidth-1:0] link_stall_limit;
  } cfg_t;

  // Stored parity of the configuration that the voter reads
  typedef struct packed {
    logic ctrl;  // over enable and allow-simplex
    logic skew_limit;
    logic pio_read_timeout;
  } cfg_parity_t;

  // Error and status events, counted and logged by the register block
  typedef enum logic [4:0] {
    EVT_NONE           = 5'd0,
    EVT_CRC            = 5'd1,
    EVT_BAD_DST        = 5'd2,
    EVT_MALFORMED      = 5'd3,
    EVT_DUPLICATE      = 5'd4,
    EVT_OUT_OF_WINDOW  = 5'd5,
    EVT_NO_RESOURCE    = 5'd6,
    EVT_RESYNC_SENT    = 5'd7,
    EVT_DENIED_SENT    = 5'd8,
    EVT_ACC_PARITY     = 5'd9,
    EVT_STALE_ACK      = 5'd10,
    EVT_RETRY          = 5'd11,
    EVT_FAILOVER       = 5'd12,
    EVT_DEST_DOWN      = 5'd13,
    EVT_LINK_STALL     = 5'd14,
    EVT_VOTE_OUT       = 5'd15,
    EVT_MISCOMPARE     = 5'd16,
    EVT_SKEW_TIMEOUT   = 5'd17,
    EVT_MEM_TIMEOUT    = 5'd18,
    EVT_MEM_ERROR      = 5'd19,
    EVT_ECC_CORRECTED  = 5'd20,
    EVT_ECC_FATAL      = 5'd21,
    EVT_PARITY_FATAL   = 5'd22,
    EVT_TWORAIL        = 5'd23,
    EVT_PIO_READ_FAIL  = 5'd24,
    EVT_RX_DROP        = 5'd25,
    EVT_RING_OVERFLOW  = 5'd26,
    EVT_HALT           = 5'd27
  } evt_code_e;

  typedef struct packed {
    logic valid;
    evt_code_e code;
    logic [23:0] info;
  } evt_t;

  // Vote-out reasons
  typedef enum logic [2:0] {
    VO_MISCOMPARE  = 3'd0,
    VO_SKEW        = 3'd1,
    VO_MEM_TIMEOUT = 3'd2,
    VO_MEM_ERROR   = 3'd3,
    VO_SOFTWARE    = 3'd4,
    VO_JOIN_FAIL   = 3'd5
  } vo_reason_e;

  // Even parity helpers
  function automatic logic parity64(input logic [63:0] value);
    return ^value;
  endfunction

  function automatic logic [31:0] byte_parity256(input logic [255:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) begin
      result[i] = ^value[8*i+:8];
    end
    return result;
  endfunction

  function automatic logic [15:0] byte_parity128(input logic [127:0] value);
    logic [15:0] result;
    for (int i = 0; i < 16; i++) begin
      result[i] = ^value[8*i+:8];
    end
    return result;
  endfunction

endpackage
