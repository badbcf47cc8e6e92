// PIO voter definitions

package qtm_pio_voter_pkg;
  import qtm_pkg::*;

  // Two-rail pairs on the check port: compare, decision, then state
  localparam int unsigned VoterRails = 3;

  // Leader FIFO
  localparam int unsigned VoterDepth = 16;
  localparam int unsigned IndexWidth = $clog2(VoterDepth);
  localparam int unsigned OpNumWidth = IndexWidth + 1;

  // Rendezvous registers, offsets 0x100 to 0x1F8 of the local region
  localparam logic [PioLocalWidth-1:0] RendezvousBase = 12'h100;
  localparam int unsigned RendezvousLsb = 8;

  // Deadlines are compared modulo 2^TimerWidth over half the range
  localparam int unsigned DeadlineSign = TimerWidth - 1;

  typedef logic [OpNumWidth-1:0] op_num_t;
  typedef logic [TimerWidth-1:0] time_t;

  // Discarded read responses waiting for the event slot
  localparam int unsigned DropWidth = 4;

  // Allocation results still owed to the execution stage
  localparam int unsigned PendingWidth = 4;

  // Execution registers compared between the two copies. The read sequence
  // and tag are shown only while the response is awaited, and the source of
  // dropped responses only while one waits, because they are not reset.
  typedef struct packed {
    logic [2:0] state;
    logic send;
    logic local_req;
    logic push;
    logic value_err;
    logic [TimerWidth-1:0] timer;
    logic read_sent;
    logic [PendingWidth-1:0] pending;
    logic [PendingWidth-1:0] skip;
    logic [SeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
    logic evt_valid;
    logic [23:0] evt_info;
    logic [DropWidth-1:0] drop_count;
    logic [NodeWidth-1:0] drop_node;
    logic rsp_valid;
    logic [NumSlices-1:0] fail_valid;
    logic fatal;
    logic parity_error;
  } exec_control_t;

  // Head decision. The skew mask and the miscompare flag name the causes,
  // and a halt keeps them for its events.
  typedef struct packed {
    logic execute;
    logic use_dissent;
    logic discard;
    logic halt;
    logic [NumSlices-1:0] voteout;
    logic [NumSlices-1:0] skew;
    logic miscompare;
  } decision_t;

  localparam int unsigned DecisionWidth = $bits(decision_t);

  // Miscompare event held for the cycle after a decision that also reports a skew timeout
  typedef struct packed {
    logic valid;
    logic [NumSlices-1:0] slices;
    op_num_t head;
    logic halt;
  } held_evt_t;

  // Control state, held once in each copy of the core
  typedef struct packed {
    logic dissent_valid;
    op_num_t dissent_num;
    logic [NumSlices-1:0] dissent_mask;
    op_num_t head;
    op_num_t head_next;
    op_num_t tail;
    op_num_t [NumSlices-1:0] done;
    logic [NumSlices-1:0] bad;
    logic [NumSlices-1:0] rdv_valid;
    op_num_t [NumSlices-1:0] rdv_num;
    logic [NumSlices-1:0] sent;
    logic halted;
    logic [NumSlices-1:0] expired;
    logic [NumSlices-1:0] live_prev;
    logic live_changed;
    op_num_t live_max;
  } vote_state_t;

  localparam int unsigned StateWidth = $bits(vote_state_t);

  // Controls that only the first copy drives into storage and execution: per
  // slice the leader write, stage pop, rendezvous capture, live bit, compare
  // valid, dissent match and reference select, then the accept flag
  localparam int unsigned DriveWidth = 7 * NumSlices + 1;

  // Only the write flag and the address take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_rendezvous_write(input pio_op_t op);
    return op.write && (op.addr[PioRegionLsb+:2] == PIO_REGION_LOCAL) &&
        (op.addr[PioLocalWidth-1:RendezvousLsb] == RendezvousBase[PioLocalWidth-1:RendezvousLsb]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PioDataWidth-1:0] strobe_mask(input logic [PioStrbWidth-1:0] strb);
    logic [PioDataWidth-1:0] mask;
    for (int unsigned i = 0; i < PioStrbWidth; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

endpackage
