// Replicator queue entry

package qtm_repl_pkg;
  import qtm_pkg::*;

  // Read entries carry no data, so only 16 of the 32 entries have a data word behind them
  localparam int unsigned QueueDepth = 32;
  localparam int unsigned PtrWidth = $clog2(QueueDepth) + 1;
  localparam int unsigned DataDepth = 16;
  localparam int unsigned DataIndexWidth = $clog2(DataDepth);
  localparam int unsigned DataPtrWidth = DataIndexWidth + 1;
  localparam int unsigned BeatCountWidth = 5;
  localparam int unsigned ByteIndexWidth = $clog2(MemStrbWidth);
  localparam int unsigned ShortBytes = 16;

  // Fields every walker reads, with the burst split worked out on entry
  typedef struct packed {
    inb_kind_e kind;
    logic has_slot;
    logic [SlotWidth-1:0] slot;
    logic [LenWidth-1:0] len;
    logic [BeatCountWidth-1:0] words;
    logic [BeatCountWidth-1:0] beats;
    logic [BeatCountWidth-1:0] first_beats;
    logic split;
    logic [ByteIndexWidth-1:0] end_byte;
    logic has_data;
    logic [DataIndexWidth-1:0] data_index;
    logic [NumSlices-1:0] fetchers;
  } entry_ctl_t;

  typedef struct packed {
    logic [127:0] data;
    logic err;
  } entry_data_t;

  // Fields the data walker needs, taken when the address walker sends a write
  localparam int unsigned PlanDepth = 4;

  typedef struct packed {
    logic [PtrWidth-1:0] position;
    logic has_slot;
    logic [BeatCountWidth-1:0] words;
    logic [BeatCountWidth-1:0] beats;
    logic [BeatCountWidth-1:0] first_beats;
    logic split;
    logic [ByteIndexWidth-1:0] offset;
    logic [ByteIndexWidth-1:0] end_byte;
    logic has_data;
    logic [DataIndexWidth-1:0] data_index;
  } beat_plan_t;

  // Per burst: ring entry, last burst of its op
  typedef struct packed {
    logic ring;
    logic last;
  } burst_flag_t;

endpackage
