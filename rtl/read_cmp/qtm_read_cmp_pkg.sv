// Read comparator definitions

package qtm_read_cmp_pkg;
  import qtm_pkg::*;

  // Two-rail pairs: compare and verdict
  localparam int unsigned ReadCmpRails = 2;

  localparam int unsigned WordCountWidth = WordIndexWidth + 1;
  localparam int unsigned BeatCountWidth = WordIndexWidth + 1;
  localparam int unsigned ByteOffsetWidth = $clog2(MemStrbWidth);
  // Two words keep R at a beat a cycle, one leaving for the buffer while the next arrives. A
  // refused buffer access holds R rather than filling a deeper queue.
  localparam int unsigned WordFifoDepth = 2;
  localparam int unsigned SliceWidth = $clog2(NumSlices);

  // One rotated payload word of a slice
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [WordIndexWidth-1:0] word;
    logic last;
    logic [MemStrbWidth-1:0] par;
    logic [MemDataWidth-1:0] data;
  } word_t;

  // What a slice did with one word
  typedef enum logic [1:0] {
    STEP_NONE  = 2'd0,
    STEP_READ  = 2'd1,
    STEP_WRITE = 2'd2,
    STEP_DROP  = 2'd3
  } step_e;

  typedef struct packed {
    step_e step;
    logic [SlotWidth-1:0] slot;
    logic last;
  } step_t;

  // Verdict of one slot
  typedef struct packed {
    logic send;
    logic refetch;
    logic error;
    logic [NumSlices-1:0] voteout;
    logic halt;
  } decision_t;

  localparam int unsigned DecisionWidth = $bits(decision_t);

  // Slot descriptor
  typedef struct packed {
    logic [NodeWidth-1:0] node;
    logic [SeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
    logic [LenWidth-1:0] len;
    logic [MemAddrWidth-1:0] addr;
    logic port;
    logic replay;
    logic [TxEntryWidth-1:0] entry;
  } desc_t;

  // Payload words of a read of len bytes
  function automatic logic [WordCountWidth-1:0] words_of(input logic [LenWidth-1:0] len);
    logic [LenWidth:0] sum;
    sum = {1'b0, len} + (LenWidth + 1)'(MemStrbWidth - 1);
    return WordCountWidth'(sum >> ByteOffsetWidth);
  endfunction

endpackage
