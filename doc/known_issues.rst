Known issues
============

This is the one list of the targets the hub misses and the weaknesses that
were found by tests, by the protocol models or by reading the design. Tests
that fail stay in ``dv/tests.list`` marked ``xfail``, so ``make test``
reports them without failing.

Every unit of the specification is built and runs at the top level in this
release: the slice ports, the voter, the read comparator, the shared buffer,
the replicator, the rendezvous and interrupt unit, membership with joins,
the transmitters and receivers, acceptance, the access table, self-check
and the register block.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Target
     - Requirement
     - Status
   * - standard-cell area
     - at most 0.05 mm²
     - missed after two rounds of changes to the design where the area
       lies: 0.0540 mm² (53,976 µm², 413,120 cells, 85,879 of them
       registers) by ``make synth`` on commit ``220e95a`` and again on commit
       ``b4520ac``, whose RTL is that of this release, and SRAM macros at 28,312 of 28,672 bytes in 35
       macros. The layout estimate of that run meets the clock by 12 ps,
       and its worst path with ideal clocks and before repair is -984 ps,
       from ``rst_ni`` into the read comparator's state parity (see
       *Clock*). The
       first round (the transmitters' ACK timers in shared ticks, the ACK
       stage's one-hot entry and the flat allocation pick) was measured in
       part: ``make synth`` gave 53,954 µm² on commit ``94070e5``, before
       the ACK timers moved to ticks and with only part of the voter's
       checks. The second
       round (the replicator writers' beat queues, which removed three of
       the op queue's wide read ports per slice, and the transmitters' free
       slot vector) took 274 µm² from the replicator and about 250 µm² from
       each transmitter in the run that kept the hierarchy, and the rest of
       the voter's checks added about as much again. The best figure of any
       design was 49,187 µm², before the ordered resend rounds were added.
       *Area by unit* below shows where the area lies and which units would
       have to change next. Note also that synthesis inside ``make pnr``
       avoids the platform's don't-use cells, which ``make synth`` does not,
       and gave 60,943 µm² for the hub before placement, on an earlier
       design
   * - fault coverage
     - 99% of stuck-at faults in the voter and its checkers
     - missed. In an evenly spaced sample of the collapsed faults (``make
       faultsim FAULTSIM_ARGS="--limit 2047" FAULTSIM_JOBS=6``), 93.7%
       (±1.0% at 95% confidence) of 2,062 of the 282,756 collapsed faults on
       the design as committed (masked 297, flagged 1,636, escaped 59,
       untested 55, no output 15). The same sample size gave 94.8% (±0.9%)
       of 2,063 on commit ``a0b5e33``, before the vote-out reason of each
       slice, so the two differ by about their sampling error. The three
       parts of the voter's self-check redesign were
       each sampled on the design without the other two: 94.6% (±1.0%)
       with every checked input, 95.0% (±0.9%) with every
       checked output but the slice port's second check of the read value,
       and 94.1% (±1.0%) with the stored phase bits of the leader FIFO,
       deadline entries and dissent copy. None differs from the last sample
       before them by more than its sampling error. The run of every
       collapsed fault (about 276,000) was started on the design before
       them, with the machine loaded by other work, and stopped unfinished
       after 16 minutes, because it would have run for several hours. It
       has not been made. See *Voter and self-check*
   * - layout
     - ``make pnr`` at both corners, equivalence of the routed netlist
     - met for every unit. The hub is laid out unit by unit. ``make synth``
       and then ``make pnr``, on a clean clone of commit ``b4520ac``, whose
       RTL is that of this release, took all 21 layouts of the top's units,
       each with the parameter values of its instance, to GDS with no DRC
       violation, no unrouted net, setup and hold met at both corners with
       ``rst_ni`` timed, the stated clock and both delays on every port,
       and every routed netlist proved equal to its RTL. In the same run
       the gate-level test (``top_pio_out``) and the reset check (0 of
       24,887 registers with a reset unknown after configuration) passed on
       the synthesized hub netlist (see *Layout*). The worst slacks are
       +32.3 ps of setup at the slow corner and +2.8 ps of hold at the fast
       corner, both in ``qtm_buf``, whose macro rows leave global routing
       over the adjusted capacity. The hub itself went through placement
       only (``make pnr-unit PNR_TOP=qtm_top PNR_TARGET=place
       PNR_CORES=2``, on an earlier design), with setup short by 13.9 ps at
       the slow corner before the clock tree and no routing, so there is no
       routed hub figure. ``make gate-unit`` passed the
       ``access_table``, ``fabric_tx_replay_arb`` and ``rx_accept`` unit
       tests on the routed netlists of those units from the same run. No
       other routed netlist has been simulated
   * - coverage and formal
     - 90% line and branch coverage, proofs of ordering and progress
     - coverage met: ``make coverage`` in ``.ci/run`` on commit ``99a5ad0``
       had every RTL folder at 93.0% of lines and 96.6% of branches or more
       over the 367 tests that passed in Verilator, with 76 of 76 cover
       points hit. ``make formal``
       proves the voter's majority rule, the replicator's op sequence,
       acceptance's sequence advance, the queue checkers and, at all 32
       entries, that the transmitters' outstanding table never loses or
       duplicates an entry and applies an ACK to an entry at most once per
       load (*Formal proofs*), several of them only to a small bound. It
       runs in CI. Its 23 runs passed in 134 s of wall time and 296 s of
       CPU time on two jobs of a shared machine (``make formal``)

Area by unit
------------

``make synth`` also synthesizes the design with every module kept and logic
optimised across the borders, and prints the standard-cell area of each unit
and of its larger parts. On commit ``e8b52e8`` (the RTL before the fix of destination failures) that
run gives 54,085 µm², of which registers take 25,072 µm². The last column
of figures is from the run before the second round of area changes, on
commit ``94070e5``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Standard cells (µm²)
     - Registers (µm²)
     - Before (µm²)
   * - replicator (``u_replicator``), three writers of about 1,150 each
     - 7,097
     - 3,689
     - 7,340
   * - transmitter 1 (``u_fabric_tx1``), table 4,227
     - 6,556
     - 2,931
     - 6,831
   * - transmitter 0 (``u_fabric_tx0``), table 4,233
     - 6,554
     - 2,926
     - 6,794
   * - read comparator (``u_read_cmp``), three fetches of about 670 each
     - 5,233
     - 2,367
     - 5,149
   * - PIO voter (``u_pio_voter``), two execution copies of 561 and 575
     - 4,444
     - 1,849
     - 4,470
   * - shared buffer (``u_buf``), eight banks of about 487 each
     - 4,425
     - 2,084
     - 4,431
   * - receivers (``u_fabric_rx0``, ``u_fabric_rx1``), header FIFOs of 509
       and 512
     - 3,907
     - 2,154
     - 3,882
   * - slice ports (``u_slice_port0`` to ``u_slice_port2``), PIO queues of
       1,101 to 1,108
     - 5,626
     - 3,846
     - 5,612
   * - destination table (``u_tx_node``) with its hold queue
     - 1,867
     - 1,036
     - 1,761
   * - rendezvous and interrupts (``u_rdv_irq``)
     - 1,635
     - 673
     - 1,543
   * - receive staging (``u_rx_stage``)
     - 1,113
     - 618
     - 1,112
   * - register block (``u_csr``)
     - 746
     - 366
     - 748
   * - self-check (``u_selfcheck``)
     - 478
     - 24
     - 438
   * - acceptance, access table, membership, joins, replay arbiter
     - 887
     - 509
     - 870
   * - top-level logic
     - 3,518
     - 0
     - 3,054

The miss is 3,984 µm² in the flat run. No single unit holds that much that
could go without a change of function, so the next round would have to
change several of these:

* the transmitters' tables (about 4,230 µm² each), whose order matrix of the
  resend rounds (1,024 flops a table) answers, for each entry in every
  cycle, whether an older entry of its destination is in one of five sets;
* the top-level logic (3,518 µm²), which is almost all read multiplexers of
  queues and arrays that two units read, and shrinks only with those arrays;
* the replicator's op queue (about 4,000 µm² outside the writers), whose
  fetch walkers still read the control word at their own pointers and whose
  129-bit short-data array is read by every writer;
* the slice ports' 16-entry PIO queues (about 1,104 µm² each), whose depth the
  requirements fix, and which only a macro could hold, while 360 bytes of
  SRAM are left;
* the comparator's copy pipeline, four words of 256 bits per slice, which is
  what a buffer read of four cycles needs at one word a cycle per slice.

The transmitters' ACK timers now count shared ticks (see *Port binding,
retry and failover* in the interface specification) instead of holding a
20-bit timestamp with its comparator per entry. ``make synth-unit`` on the
transmitter alone gave 7,538 µm² for ``qtm_fabric_tx`` and 4,705 µm² for its
table before that change, and 7,209 µm² and 4,376 µm² after it. The timers
alone went from 415 to 125 µm², and with the resend rounds (``u_order``) from
1,007 to 691 µm². The first column of the table above includes that
change, and the column before it does not. A unit synthesized
alone is optimised without its neighbours, so its figures are higher than
those of the hub's run.

The data walker of each replicator writer now takes what it needs from a
queue of four plans of its own, filled when the first address of a write is
offered (see *Inbound writes* in the interface specification), instead of
reading the op queue's control and address arrays at its own pointer. That
takes three of the nine 32-entry reads of the control word and three of the
six of the address off the op queue. ``make synth-unit UNIT=qtm_replicator``
gave 8,039 µm² (3,548 µm² of registers) before the change and 7,720 µm²
(3,695 µm²) after it, 319 µm² less. Each writer grew from about 1,078 to
1,141 µm², of which its plan queue takes 66 µm², and the part outside the
writers went from 4,804 to 4,297 µm². The worst path with ideal clocks
before repair went from -378 ps to -137 ps, and the layout estimate of that
run meets the clock by 3 ps instead of 15 ps. Its latest path runs from the
address walker's second-burst flag to the join's ring skip output, as the
begun pointer feeds the join point. ``make synth`` has not been run with the
change, so the hub table above is from before it. Even if the whole saving
carries over, the hub stays about 3,600 µm² above the target of
50,000 µm² (0.05 mm²).
The top level has no logic of its own in the RTL. It connects the units
and gathers their events, fatal flags and rail pairs. The top-level logic
of the table is logic of the units that synthesis, optimising across the
borders, placed in the top because two units read it. Almost all of it is
the read multiplexer of a queue or array whose output is read both by the
unit that owns it (for its parity check, its event register or its own
use) and by the next unit. It was traced in the netlist of the run of
``make synth`` that kept the hierarchy, on the design before the fetch's
second flush flag (3,167 µm², 41,101 cells), from each top-level cell back
to the unit outputs that feed it and forward to the registers that it
loads. The script that traced it is not part of the repository. The table
gives the unit that feeds each part.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Fed by
     - µm²
     - Logic and its readers
   * - replicator
     - 711
     - reads of the op queue's address, data, control and ring order
       arrays, toward the three writers, the comparator's fetch ports and
       the slice write ports
   * - transmitter 1
     - 583
     - reads of the resend-round order matrix (``prior_q``) and of the
       entries' destinations, toward both transmitters' tables and the
       destination table
   * - transmitter 0
     - 577
     - the same, for transmitter 0
   * - slice ports
     - 452
     - the read multiplexer of each 16-entry PIO queue, toward the voter's
       input stage and the port's own parity check and event register
       (157, 148 and 146)
   * - read comparator
     - 306
     - the head of each fetch's two-word queue, toward the buffer banks'
       write data and check bits, and the comparator's copy pipeline and
       event register
   * - receivers
     - 102
     - the head of each input FIFO, toward the receive staging and the
       receiver's own checks
   * - destination table
     - 95
     - reads of its state toward both transmitters
   * - voter
     - 80
     - its outputs toward the join logic and self-check
   * - several units, inputs and constants
     - 261
     - signals read by several units, such as membership and the
       configuration

The same logic is in the flat run, so moving it into one unit would
change this table and not the area. It shrinks only with the queues and
arrays that it reads, and none of it is a check. It has not been changed.

The reductions so far hold payload words in the shared buffer until a
replicator writer needs them (five words per writer, down from eight), keep
the comparator's slot order in register-file macros, size the comparator's
word queue to two words, encode buffer writes at the four ports that write
instead of in each of the eight banks, and load the buffer's data stages
without hold multiplexers. The buffer, the comparator's fetches and the
replicator writers are now close to what their function needs. More room
would have to come from these units:

* the transmitters' tables and drains (about 5,500 µm² each). The order
  matrix of the resend rounds (1,024 flops a table) was kept, because every
  cycle the rounds ask, for each entry, whether an older entry of its
  destination is in one of five sets, and a per-destination list in a
  register file or in flops can answer that only by walking the list;
* the replicator's op queue outside the writers (4,297 µm² by ``make
  synth-unit``), whose control and address arrays are still read by the
  payload fetch and the address walker of every writer, and whose short-data
  array by every writer's data walker, so they cannot move into a one-read
  macro. Each 32-entry read carries the whole control word, because the
  entry parity that it checks covers every field;
* the comparator's copy pipeline, which holds 4 words of 256 bits per slice
  for the four cycles of a buffer read, and its per-slot state;
* the voter's leader FIFO and stage registers (3,585 µm²);
* the slice ports' 16-entry PIO queues (3 x 16 x 139 bits), whose depth the
  requirements fix, so only a macro could hold them, and 360 bytes of SRAM
  are left.

A shorter buffer read latency would shrink the banks' decoders and the
comparator's copy pipeline, but the latency is part of the buffer's client
interface, so it was kept.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``fabric_tx_reset_after_denied``
     - A down that a transmitter reports for a packet of the old
       incarnation is taken after a software reset and takes the new
       incarnation down (*Destination down*). In the simulator at seed 78
       (``python3 dv/run_tests.py fabric_tx_reset_after_denied``) node 2a
       has a PIO ``READ_REQ`` whose copy the peer lost. An ``ACK DENIED``
       for it arrives on port 0 at cycle 1659 and the table takes a reset
       of 2a at 1660. The table takes port 0's down of 2a at 1662 and
       applies it to the new incarnation, so a write to 2a 40 cycles later
       is failed and counted in ``EVT_DEST_DOWN``, and nothing leaves. The
       same holds with the reset two cycles after the ``ACK`` (2856 and
       2858). With the reset in the same cycle as the ``ACK``, or after the
       down is taken, the write leaves in the new incarnation. The update
       does not carry the incarnation it was reported for, so the table
       cannot tell a late down from a new one. Verilator shows the same a
       cycle later
   * - ``top_failover_pio_latency_stall`` and ``_seed2`` to ``_seed4``
     - PIO writes to peer 1 on the live port 1 wait up to 433 cycles (seed
       1) and 389 cycles (seed 2) in the simulator, against the 46 cycles
       of a busy port in *Limits* (``python3 dv/run_tests.py``). The test
       passed at all four seeds before its stimulus was changed to issue
       each write to peer 1 right behind one to peer 0, which makes the
       writes to peer 0 on the stalled port 0 come back to back. A trace of
       seed 1 in the simulator showed the cause. Once the hold queue of the
       destination table held 16 PIO writes to peer 0 and port 0's queue
       register a 17th, the table refused the
       next PIO request, a write to peer 1, although port 1 was taking
       packets. The refusal lasted 421 cycles, until the link stall limit
       marked port 0 down and its register emptied. *Limits* states this as
       the case in which the bound does not hold. The table cannot avoid it
       alone, because the voter presents PIO requests in one ordered stream,
       so a request that must wait also stops every later one, and requests
       to a stalled port can arrive faster than any fixed number of places
       frees. Only storage outside the table, such as the stalled
       transmitter taking new packets into free entries of its outstanding
       table while its link holds ``tready`` low, or a voter that presents
       the requests of each port apart, would remove it. A later run of
       seeds 2 to 4 in the simulator (``python3 dv/run_tests.py``) gave
       waits of up to 437, 320 and 401 cycles. All four seeds also fail in
       Verilator, as expected, in ``make test`` on commit ``7c24840``. Two
       changes were made toward this bound, the destination table's hold
       queue that decides each port's requests apart and the early report
       of PIO writes to the voter, and the miss stays listed with these
       figures: a worst wait of 320 to 437 cycles on the live port against
       the 46 cycles of *Limits*, while the link stall limit runs

Weaknesses
----------

Constant registers
~~~~~~~~~~~~~~~~~~

Synthesis still finds 701 register bits constant (``make synth``, in
``build/syn/registers.txt``) and removes them, so they cost no area. The
largest groups are the increment register of the event counters in the
register block (61 bits), packet fields of the transmitters' queues
(42 bits) and the event information fields that most units tie in part. The
buffer keeps a read route for the receiver port, which never reads at the top
level but does in the comparator's testbench. The word queues of the
replicator writers store an entry parity bit that is always 0, because the
words carry their own byte parity (15 bits). It stays, so that a fault in the
queue is told apart from a word that arrives from the buffer with bad parity.
The constant bits of the arbiters, of the comparator's AR address, of the
writers' AW address and previous word and of the buffer banks' addresses were
removed.

Clock
~~~~~

``make synth`` gives two timing figures for the flat run: the layout
estimate, and the worst slack with ideal clocks and wires by fan-out before
any repair. The second counts a net that synthesis leaves to layout at its
full load, so it shows the paths to fix in the RTL.

On the design before this change, the ten worst paths with ideal clocks ran
from the flush flag of the comparator's slice 0 fetch (``u_fetch0.flush_q``)
to the slot state parity (``state_parity_q``), at -623 ps. The flag also
selected all 512 bits of the rotator. Its inverter drove 78 loads with a
slew of 869 ps, so R ready, the claim of a reference and the state update
behind it started about 760 ps after the clock edge. R ready now reads a
second flag (*Design review*, row 104). Five flat runs of ``make synth``
were made, a sixth on commit ``a0b5e33``, a seventh on commit ``eb84d92`` and
an eighth on this release:

.. list-table::
   :header-rows: 1
   :widths: 28 14 16 12 30

   * - Design
     - Standard cells (µm²)
     - Layout estimate
     - Worst, ideal clocks (ps)
     - Worst path with ideal clocks
   * - before the second flag
     - 54,463
     - met by 33 ps
     - -623
     - comparator flush flag to slot state parity
   * - second flag, without the compare of the two flags
     - 54,450
     - met by 32 ps
     - -887
     - transmitter 1, ACK stage to the retry queue's write pointer
   * - with the second flag and its compare
     - 53,988
     - missed by 281 ps
     - -837
     - transmitter 0, entry allocation
   * - before the one-hot entry, with later changes in other units
     - 53,860
     - met by 24 ps
     - -549
     - transmitter 1, ACK stage to the entry allocation
   * - with the ACK stage's one-hot entry and the flat allocation pick
     - 53,876
     - met by 43 ps
     - -544
     - transmitter 1, new packet register to the free queue of read
       response slots
   * - commit ``a0b5e33``, with the free slot vector, the replicator's
       beat queues and every part of the voter's redesign
     - 53,847
     - met by 16 ps
     - -566
     - read comparator, slice 1 fetch's word queue read pointer to the
       slot state parity
   * - commit ``eb84d92``, with the reset gating of the outputs and the
       vote-out reason of each slice
     - 54,008
     - met by 24 ps
     - -620
     - ``rst_ni`` through the read comparator's verdict logic to the slot
       state parity
   * - commit ``e8b52e8``, with the retired entries of the
       transmitters (*Design review*, rows 151 to 154)
     - 53,984
     - met by 45 ps
     - -598
     - ``rst_ni`` through the read comparator's verdict logic to the slot
       state parity
   * - this release (commit ``220e95a``), with the fix of destination
       failures (*Design review*, rows 155 to 165)
     - 53,976
     - met by 12 ps
     - -984
     - ``rst_ni`` into the read comparator's state parity

The second and third designs differ by one comparison, yet synthesis built
them with 418,344 and 411,448 cells, and the figures moved by hundreds of
picoseconds in units that did not change. The fourth design, which adds
changes in other units to the third, gave -549 ps. Its ten worst paths ran
from transmitter 1's ACK stage (``u_ack.ack_q``) to the allocated entry
(``u_alloc.alloc_entry_q``), at -545 to -549 ps, and from the APB address
(``apb_paddr[0]``) to the skew limit register of the CSR block, at -488 to
-496 ps. The ACK stage now reads
the entry state through a one-hot copy of the entry, and the allocation
compares all five candidates in one pick (*Design review*, row 105).

In the run of this release, the ten worst paths with ideal clocks all start
at ``rst_ni``, with the input delay of a data input (25% of the period), and
run through the read comparator's verdict logic (``u_read_cmp.u_verdict_a``)
to the slot state parity (``u_read_cmp.state_parity_q``), at -558 to
-598 ps. In the run of commit ``eb84d92`` they were the same paths, at -588
to -620 ps, and the reset reached that logic through three small buffers in
a row (``HB1xp67``, fan-out 6 to 8), which took 307 ps of the path before
repair.
The layout of ``qtm_read_cmp``, where the reset arrives at 40% of the
period, meets setup on every path from ``rst_ni`` at the slow corner, by
+119.1 ps at worst (*Layout*).
In the run of commit ``eb84d92``, the layout estimate's latest path ran in
transmitter 1, from the action select of its scheduler
(``u_table.u_sched.u_action.c1_select_q``) to the parity of its failure
report (``u_table.u_notify.u_report.fail_parity_q``). In the run of this
release it runs from ``rst_ni`` to the state parity of the rendezvous unit
(``u_rdv_irq.state_parity_q``), and ``make synth-unit`` of the transmitter
alone still names the transmitter path as its latest, met by 14 ps
(``tools/logs/gate_qtm_top.txt``).

In the run of commit ``a0b5e33``, the ten worst paths with ideal clocks all
run from the read pointer of the slice 1 fetch's word queue
(``u_fetch1.u_words.read_ptr_q``) through the verdict logic to the slot state
parity (``u_read_cmp.state_parity_q``), at -527 to -566 ps. The transmitters'
free slot vector took the path from the new packet register to the slots
off the list (``make synth-unit`` gave +269 ps on that path). The comparator
path was the worst of an earlier run too and has not been changed. The
paragraph below describes the run before it.

In the run before it, no path to the entry allocation is among the ten
worst. The APB paths to the CSR block fall below them in that run,
and they have not been changed. All ten run from transmitter 1's new
packet register (``u_queue.np_pkt_q``) to the free queue of read response
slots (``u_rsp.u_free_queue.mem_q``), at -519 to -544 ps. That queue took
eight writes a cycle, placed in turn by a running count. The freed slots now
go through a register into a vector of free slots, from which a registered
pick takes one a cycle (*Design review*, row 130). ``make synth`` has not
been run on this change. ``make synth-unit`` on the transmitter alone, with
``QTM_PATH_FROM='*np_pkt_q*/CLK'`` and ``QTM_PATH_TO='*u_free_*/D'``, gave:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Free queue
     - Vector of free slots
   * - standard cells of ``qtm_fabric_tx`` (µm²)
     - 7,249
     - 7,343
   * - read responses (``u_rsp``) with its two queues (µm²)
     - 594
     - 563
   * - worst slack with ideal clocks (ps)
     - -454
     - -166
   * - worst path with ideal clocks
     - ``u_crc.r1_beat_q`` to ``u_crc.r2_aligned_q``
     - ``u_ack.ack_q`` to ``u_sched.u_retry_queue.mem_q``
   * - worst slack from ``u_queue.np_pkt_q`` to the free slots (ps)
     - -116
     - +341

The unit alone is optimised without its neighbours, so its slacks differ
from the hub's, and paths in parts that did not change moved by hundreds of
picoseconds between the two runs. The CRC path of the first run is not among
the ten worst of the second. The ACK stage's path to the retry queue, which
takes three writes a cycle, has not been changed. The same run on the design
with the parked relays of row 131 as well gave 7,196 µm², -302 ps with
ideal clocks from ``u_ack.ack_q`` to the order matrix
(``u_order.u_round.prior_q``), and +269 ps from ``u_queue.np_pkt_q`` to the
free slots. That path ends in the load enable of the 1,024 flops of the
order matrix, which that run drove from a single small inverter before
repair. The order matrix and its load enable were not changed, and the path
was not traced further. The layout estimate's
latest path runs from the replicator's AW state
(``g_writer[0].u_writer.aw_second_q``) to the parity of the interrupt ring
state (``u_rdv_irq.state_parity_q``). No comparator path is among the ten
worst of the last two runs, and neither the comparator's slot state chain
(the head of the fetch's slot order through the claim of a reference to
``state_parity_q``) nor its AR address add has been changed.

Remote reads
~~~~~~~~~~~~

* A read response reserved in the table of the port that the requester was
  bound to at acceptance, and released after a rebind, waits in the
  destination table until no transmitter holds a packet to its node. It
  therefore waits for the ACKs of the packets ahead of it, and responses
  released back to back after a rebind leave one ACK round trip apart. The
  next response waits in the comparator meanwhile, and the responses behind
  it wait too, also those to other nodes.
* While one destination's response waits for its replay, retries to other
  destinations on the same transmitter wait too. This only happens under
  packet loss.
* A response starts once two words are queued, so a buffer stall of more than
  about four cycles leaves an idle beat inside a packet.
* Inbound writes mixed into remote reads slow the reads down by an order of
  magnitude. Each slice takes the two in the inbound order (*Ordering per
  slice*), so a write waits for the last R beat of every read ahead of it
  and a read for the B of every write ahead of it, and every change between
  reads and writes costs a slice memory round trip. The inbound queue then
  stays full and acceptance refuses packets, and each refusal holds the
  sender's stream until its ACK timeout (3,000 cycles at the test peers).
  With one write from each peer every 200 cycles and 16 reads of 512 bytes
  requested per peer, the ports carried 1.09 and 1.02 bytes of
  ``READ_RSP`` payload a cycle with writes of 17 to 512 bytes
  (``top_read_open_writes``) and 1.79 and 1.73 with writes of 1 to 16 bytes
  and slice 2 answering B in 400 cycles (``top_read_open_writes_short``),
  against 15.06 with reads alone (``top_read_throughput_deep``), all by
  ``make test`` in the simulator. In Verilator the two tests gave the same
  read rates, and the writes of ``top_read_open_writes`` reached slice 0 at
  1.08 bytes a cycle with 56 copies dropped at staging. Only a check of each write against the address ranges of
  the open reads would let the two overlap.
* A ``READ_REQ`` can be refused for queue space although fewer than 32 reads
  are open, while short writes, interrupts, read values and ring entries
  wait in the inbound queue behind the ordering above. In
  ``top_read_open_writes_short`` 6 copies were refused at acceptance
  (``EVT_NO_RESOURCE``) in 8,000 cycles with at most 23 reads open. A queue
  of 48 entries, for 32 reads and the 16 short payloads, would remove the
  refusals but not the ordering cost. It has not been built, because it
  adds 16 entries of about 90 bits that six walkers read at once, and the
  area is over its target.
* Receive staging is offered a slot only while more than six are free. While
  reads hold 26 or more slots, a ``WRITE`` of more than 16 bytes therefore
  finds no staging slot, is dropped without an ACK (``EVT_RX_DROP``) and is
  sent again by its source. In ``top_read_open_writes``, where open reads
  and the payloads of queued writes held the slots, 62 copies were dropped
  at staging in 8,000 cycles, and the writes reached slice 0 at 1.36 bytes a
  cycle of at most 2.65 offered. With 32 reads open no slot is left for a
  long write whatever the threshold, so only a limit on reads below 32
  while writes wait would change this, and the specification allows 32.
* With 32 reads open and loss on both ports, ``READ_RSP`` resends leave in the
  order of their entries' ACK timers, not in sequence order. The requester
  drops all but the oldest missing one as out of window, so a destination
  can run out of retries and go down, and its open reads are then failed. A
  lossy variant of the deep throughput test, with 16 reads per requester,
  hit this at two of three seeds. It is not yet in the test list.
* A replay that borrows the slot of a decided response makes that response
  wait for the replay and a fetch of its own, so under loss with every slot
  held a response can be delayed by two memory reads. Only one slot is
  borrowed at a time.
* The transmitters' drain and the comparator's compare reads do not look at
  the buffer's corrected and uncorrectable flags. The buffer reports both
  itself, and an uncorrectable word halts the hub.
* Short reads are limited by the 32 slots, not by the link. With 32 reads
  open ``top_read_throughput_short`` measured 4.03 bytes of ``READ_RSP``
  payload a cycle on each port with 64-byte reads, and
  ``top_read_throughput_128`` 7.91 with 128-byte reads (``make test``),
  where the links could carry 10.67 and 12.8 with one ACK beat per read.
  Both are one response every 16 cycles per port, which is 32 reads over a
  round trip of about 255 cycles from request to response, 200 of them in
  slice memory. A drain takes about seven cycles from a new response to its
  first beat, so back-to-back short responses would leave gaps between
  packets, but at this rate the drains are idle between responses.
* The destination table takes one read response every three cycles at most.
  With 64-byte reads the hub released one response every 7.8 cycles, and a
  probe on the table's request handshake, in a separate simulator run of
  ``top_read_throughput_short`` outside the test list, saw no released
  response wait for the table.
* A drain takes about seven cycles from a new response to its first beat, so
  back-to-back short responses leave gaps between packets. With 64-byte
  responses released back to back to both ports and ``tready`` high,
  ``fabric_tx_read_rate_short`` (run by ``make test``) measured 9.2 payload
  bytes a cycle on each port, 0.72 beats a cycle with about two idle cycles
  between packets, where five-beat packets could carry 12.8. A copy of the
  destination table that took one response in flight for each transmitter,
  instead of one for both, gave the same figure, so the gaps come from the
  transmitters' response path. The throughput target of *Limits* is for
  512-byte reads, which ``fabric_tx_read_rate`` measured at 15.5 payload
  bytes a cycle on each port.

Interrupt ring, rendezvous and joins
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Between a join commit and a late marker the voter decides nothing, skew
  timeouts of live slices included, for up to the skew limit.
* A joining slice that stops returning B responses holds the retirement of
  inbound ops, and the slots of their payloads, until the memory write
  timeout drops it (*Slots, queue entries and progress*). The live writers
  do not wait for it, but once the slots run short the receivers drop long
  writes without an ACK, so the live slices get almost no new writes for the
  rest of the stall. In ``top_join_stall_rate`` slice 0 was written at 1.90
  bytes a cycle during a 3,000-cycle stall, against 26.91 before it and
  22.96 from 500 cycles after the drop, a window that still holds the
  peers' retries of the writes dropped during the stall (``make test``).
  Keeping the live rate during the stall would need storage for the whole
  stall, or a bound for joining slices shorter than the memory write
  timeout, for which there is no register.
* At a join start the replicator takes no read value or accepted op for a
  cycle or two. Repeated fetches are taken (``replicator``).
* By reading the writer, a read value taken in the last two cycles of a
  slice's joining state lies at or past the end of the entries that its
  writer steps over, and so is handed to the slice once it is live, although
  *Join* in the interface specification says it never is. No test covers it
  and it has not been seen in simulation.
* The writers' beat queues check each entry's place in the inbound order and
  their fill against the walkers, so a stuck entry select or push is caught.
  The writers' payload word and burst flag queues and the other users of the
  shared FIFO have only the entry parity and the parity and distance checks
  of their pointers, so a fault in their entry select that leaves a stale
  entry of good parity at the head is not caught.
* A write to ``RING_CONSUMER`` past the producer index is ignored, but its B
  is ``OKAY`` because PIO writes are posted, so software sees no error.
* An inserted ring entry or reflection op waits for at most three accepted
  ops once it is the next one due. An event queued behind other events or
  behind a reflection waits that long for each op ahead of it, so it can
  land after ops accepted after it was raised. ``top_ring_event_order`` does
  not reach the bound at the top level, only the unit test does.
* Join failures and joining slices dropped for a memory fault count as
  ``EVT_VOTE_OUT`` with their reason. There is no event code of their own.

Voter and self-check
~~~~~~~~~~~~~~~~~~~~

The voter's own checks are listed in *Voter self-checks* of the interface
specification. ``make faultsim FAULTSIM_ARGS="--limit 8191"`` measured them
on an evenly spaced sample of 8,191 collapsed stuck-at faults of the
synthesized voter and its self-check, counted with their share of the faults
on logic that reaches no output. It was run on the design before any fault
was closed, after the first round of changes (the head entry's parity checked
at the decision, parity on the rendezvous data and on the register access),
after the second (the checks added part by part), and after the first two
parts of the redesign (the op number folded into the leader FIFO's parity,
and the execution stage in two copies). The last three rows come from
smaller or larger samples, as said below:

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 24

   * - Design
     - Masked
     - Flagged
     - Escaped
     - Untested
     - No output
     - Masked or flagged
   * - before
     - 1,087
     - 5,029
     - 1,876
     - 199
     - 45
     - 74.3% of 8,236
   * - first round
     - 1,062
     - 6,235
     - 681
     - 213
     - 53
     - 88.5% of 8,244 (±0.7%)
   * - second round
     - 1,302
     - 6,296
     - 357
     - 236
     - 50
     - 92.2% of 8,241 (±0.6%)
   * - redesign, two parts
     - 1,280
     - 6,447
     - 237
     - 227
     - 50
     - 93.8% of 8,241 (±0.5%)
   * - redesign, every part in the RTL
     - 299
     - 1,660
     - 47
     - 41
     - 11
     - 95.2% of 2,058 (±0.9%)
   * - two checked outputs
     - 296
     - 1,671
     - 40
     - 40
     - 11
     - 95.6% of 2,058 (±0.9%)
   * - two checked outputs, larger sample
     - 2,501
     - 13,167
     - 338
     - 377
     - 91
     - 95.1% of 16,474 (±0.3%)
   * - three checked outputs
     - 307
     - 1,641
     - 55
     - 44
     - 12
     - 94.6% of 2,059 (±1.0%)
   * - stored phase bits
     - 290
     - 1,649
     - 47
     - 61
     - 13
     - 94.1% of 2,060 (±1.0%)
   * - all checked outputs
     - 296
     - 1,661
     - 54
     - 36
     - 14
     - 95.0% of 2,061 (±0.9%)
   * - every part merged (commit ``a0b5e33``)
     - 301
     - 1,655
     - 52
     - 39
     - 16
     - 94.8% of 2,063 (±0.9%)
   * - this release, with the vote-out reason of each slice
     - 297
     - 1,636
     - 59
     - 55
     - 15
     - 93.7% of 2,062 (±1.0%)

"Untested" counts faults that the stimulus never drove to their faulty
value, and both it and "no output" count as escaped. The target of 99% is
missed. The samples are not the same faults, because the netlist grew from
189,529 collapsed faults to 193,256, 206,265, 246,321, 267,515, 269,017
and then 276,186, and the second round's stimulus holds one more unit case
(``invalid_write_data``). The rows "redesign, every part in the RTL", "two
checked outputs", "three checked outputs" and "all checked outputs" are
samples of about 2,047 faults (``make faultsim FAULTSIM_ARGS="--limit 2047"
FAULTSIM_JOBS=2``), so the differences between them are within the sampling
error. The row "two checked outputs, larger sample" is a sample of 16,383
faults of the same netlist and record as "two checked outputs", run as
``run_faultsim.py --limit 16383 --batch 16383`` after that ``make faultsim``
run. The run of every collapsed fault has not been made.

The row "this release, every part merged" is the design as committed, with
the last checked inputs, every checked output but the slice port's second
check of the read value, and the stored phase bits of the leader FIFO, the
deadline entries and the dissent copy. It is a sample of 2,063 of 278,689
collapsed faults of a netlist of 44,249 cells (``make faultsim
FAULTSIM_ARGS="--limit 2047" FAULTSIM_JOBS=2``, 848 s), and it lies within
the sampling error of each part's own sample, so the merge shows no gain
that a sample of this size can measure. Its escaped faults, charged to every
group of outputs that each changed, are 29 at the decided ops, 13 at the
requests, 12 at the events, 11 at the register accesses, 10 at the read
values, 9 at the vote-outs, 8 at the slice op handshakes and 4 at a freeze
of the fault-free voter. By the register or output that the faulty line
reaches first, 17 escaped and 5 untested faults lie in the leader FIFO
entries, and 4 escaped and 2 untested on the decided op port past its last
check. Synthesis in that run estimated the clock of the boundary missed by
5 ps, with the latest path from ``member_probation_i`` to ``decided_o``. None
of the escaped faults has been traced.

The row "all checked outputs" adds the checks of the register access, the
read value, the event and the op readies, with the same checks in the fault
simulation boundary, on the design with the first checked inputs. The
transmitters' second check of the packet parity lies outside the boundary.
It is a sample of 2,061 of 276,186 collapsed faults (``make faultsim
FAULTSIM_ARGS="--limit 2047" FAULTSIM_JOBS=2``), and its figure lies within
the sampling error of the two rows before it, so the run shows no gain
either. Its escaped faults, charged to every group of outputs that each
changed without a freeze within the margin, are 36 at the decided ops, 13 at
the requests, 13 at the vote-outs and halt requests, 12 at the events, 11 at
a freeze of the fault-free voter, 8 at the register accesses, 6 at the slice
op handshakes and 5 at the read values. By the register or output that the
faulty line reaches first, they lie mostly in the leader FIFO entries (22
escaped, 5 untested), the slice op stage registers (8 escaped, 3 untested in
the skid registers) and the control core (4 escaped, 4 untested). Six lie on
lines past the last check (3 escaped and 1 untested at ``decided_op_o``, and
one escaped each at ``decided_o``, ``voteout_req_o`` and
``local_req_valid_o``), and one in the second execution copy's register
write data. None of them has been traced. Synthesis in that run estimated
the clock of the boundary missed by 21 ps, with the latest path from
``member_live_i`` to the checked decided flag.

The row "three checked outputs" adds the check of the packet request in the
destination table, with the same check in the fault simulation boundary. It
is a sample of 2,059 faults (``make faultsim FAULTSIM_ARGS="--limit 2047"
FAULTSIM_JOBS=2``) of a netlist with other faults than the row "two checked
outputs", and its figure is lower by about one sampling error, so the run
shows no gain. Every group of outputs in the table below lost more faults in
this sample, including the requests (17 instead of 9). One of them is a
fault on the request port line ``tx_req_o[61]``, which lies past the check
as the lines of the decided op do. The others have not been traced.

The row "stored phase bits" adds the phase of the write beside the parities
of the leader FIFO entries, the deadline entries and the dissent copy, with
their checks moved from the fatal flag to the compare tree (see *Checker
trees* in the interface specification). It is a sample of 2,060 faults
(``make faultsim FAULTSIM_ARGS="--limit 2047" FAULTSIM_JOBS=2``) of a
netlist of 42,836 cells, and it shows no gain over the row before it. The fault simulation of the sample was started by hand from the netlist
and the recording that the make target had left, after its first attempt
stopped on a cell that the flow's cell table lacked (``CKINVDCx20``), which
was then added. By the register or output that the faulty line reaches
first, the escaped faults lie in the leader FIFO entries (20 escaped and 7
untested), the decided op port (6 escaped and 1 untested), the op stage
registers (3), the timers (4) and single registers of the second execution
copy, the dissent copy, the rendezvous data, the op numbers and the fatal
register. Most untested faults lie in checker registers: the compare pairs
13, the new stored pairs 10, the self-check's rail registers 5 and the
control cores 7. Of the listed faults, 3 escaped and 11 untested lie on one
branch of a stored entry bit's output net, which feeds one of the
synthesized read multiplexers, and they are grouped by the register that
the multiplexer feeds. The faults of the entries' own group lie on lines
that reach the entries first, and have not been traced one by one. Synthesis
estimated the clock of the boundary met with 2 ps to spare, with the latest
path from ``member_live_i`` to ``decided_o``.

The row "redesign, every part in the RTL" has the second op stage control
with its toggle bit, the second timers, the second control of the buffer of
decided ops and the phase pairs of the voter's two-rail trees. The row "two
checked outputs" adds the check of the decided op in the join logic and the
check of the vote-out against its second copy in membership, with the same
check modules in the fault simulation boundary.

A smaller sample, ``make faultsim FAULTSIM_ARGS="--limit 2047"`` with
``FAULTSIM_JOBS=2``, was run on the design with every part of the redesign
up to the phase pairs of the trees, and again after the first part of the
checked inputs was added (two op valid lines from each slice port, the
complements of the live and probation masks from membership, a second halt
and join hold line, and the stored parity of the configuration checked
twice in the voter), and a third time after the rest of the checked inputs
was added. In the second run the fault simulation of the sample
was started by hand from the netlist and the recording that the make target
had left, after its first attempt stopped on a cell that the flow's cell
table lacked (``NAND3x1``), which was then added.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 24

   * - Design
     - Masked
     - Flagged
     - Escaped
     - Untested
     - No output
     - Masked or flagged
   * - redesign, all parts but the checked inputs
     - 299
     - 1,660
     - 47
     - 41
     - 11
     - 95.2% of 2,058 (±0.9%)
   * - with the first checked inputs
     - 266
     - 1,670
     - 53
     - 58
     - 12
     - 94.0% of 2,059 (±1.0%)
   * - with every checked input
     - 283
     - 1,666
     - 51
     - 47
     - 14
     - 94.6% of 2,061 (±1.0%)

The difference of 1.2 points lies within the range of two such samples
(about ±1.4 points at 95% confidence), so the first checked inputs have not
been shown to change the figure. No group of escaped faults
lies in the new checks (``build/faultsim/escaped_classes.txt``). Both runs
have most of their escapes in the leader FIFO entries (22 escaped and 4
untested in the first, 26 and 10 in the second) and at the decided op shown
to the join logic, and the samples are different faults of different
netlists.

The checked inputs and the checked outputs were built and sampled apart,
each on the design without the other. The row "with every checked input"
is a sample of the same size (``make faultsim FAULTSIM_ARGS="--limit 2047"
FAULTSIM_JOBS=2``) of the design with the request check in the destination
table, the second ready lines of the three consumers of the execution stage
and the parity of the read responses, failures and allocation results, but
none of the other checked outputs. Its netlist has 43,895 cells and 275,759
collapsed faults. Its figure equals that of the row "three checked outputs"
in the first table, so the last checked inputs have not been shown to
change the figure. Of its escaped and untested faults, 22 lie in the ops of
the leader FIFO entries, 14 in the comparison rail registers, 11 at the
decided op shown to the join logic and 8 in the op stage registers. Three
escaped faults reach the response registers of the second execution copy
(``rsp_data_q``, ``rsp_tag_q`` and ``fail_seq_q``), and have not been
traced. The new parity checks feed the fatal flag, which stays low in all
fault-free traffic, so a stuck-at-0 fault of their outputs is never
excited. Five untested faults reach the fatal flag's register
(``fatal_clear_q``), and the grouping does not tell which check their lines
belong to.

These parts of *Voter self-checks* are not built:

* the second check of the read value. The rendezvous and interrupt unit
  checks the voter's parity as the value enters the inbound order, but the
  parity is not carried on through its input queue, the replicator and the
  writers, so the slice port does not check the value again before the R
  response is driven
* the stored phase bit of the buffer of decided ops and of the rendezvous
  data, and the second tree of parities that arrive without a phase. The
  leader FIFO entries, the deadline entries and the dissent copy store the
  phase of their write, and their checks go into the compare tree.

The check of the decided op puts a parity tree over the whole op on the path
from the leader FIFO read to the join commit. Synthesis in ``make faultsim``
estimated the clock of the fault simulation boundary missed by 2 ps on the
path from ``member_live_i`` to the checked decided flag, where the unchecked
boundary had 22 ps to spare. The same path into the join commit of the hub
has not been timed, because ``make synth`` was not run for this change.

The checks of the register access in the register block and of the read
value in the rendezvous and interrupt unit put a parity tree before each
unit's ready, which goes back into the voter's execution stage, and the
check in each transmitter puts one over the whole packet between the
destination table's port register and the transmitter's ready, which goes
back into the table's dispatch. None of these paths has been timed,
because ``make synth`` was not run for this change.

The check of the packet request in the destination table puts a parity tree
over the whole request between the voter's request register and the table's
ready, which goes back into the voter's execution stage. In the fault
simulation boundary the ready is an input port, so the loop is not timed
there, and ``make synth`` was not run for this change. Synthesis in that run
estimated the clock of the boundary missed by 41 ps, with the latest path
still from ``member_live_i`` to the checked decided flag.

The last checked inputs leave two gaps. The parity of an allocation result
is made where the destination table writes the report into its report
queue, so a fault on a transmitter's entry lines to the table, or in the
transmitter's allocation, gives a wrong tag with good parity. The read then
misses its response and fails with ``SLVERR`` after the PIO read timeout.
The second ready lines come from second counts of the hold queue and of the
input queue of the rendezvous and interrupt unit, and from a second ready
register in the register block. Each equals its first copy in every cycle,
so synthesis may merge the two, and the hub netlist has not been searched
for merged copies. The parity check of a response lies on the path from the
execution stage's response registers to its match, and that path has not
been timed, because ``make synth`` was not run for this change.

Each escaped fault of the 2,047-fault run with two checked outputs is charged
to every group of outputs that it changed without a freeze within the margin,
so one fault can count in several:

============================================  ======
Outputs changed                               Faults
============================================  ======
decided ops shown to the join logic           20
a freeze that the fault-free voter raised     10
requests to the transmitters                  9
events                                        9
vote-outs and halt requests                   8
read values to the slices                     7
hub register accesses                         6
slice op handshakes                           5
============================================  ======

By the register or output that the faulty line reaches first
(``build/faultsim/escaped_classes.txt``), the escaped faults of that run
lie mostly in the leader FIFO entries (13 escaped, 1 untested), the slice op
stage registers (6 escaped) and the lines past the last check, which the
consumer checks that are not built would see (3 escaped and 1 untested at
the decided op port, 2 escaped at the request port). The lines from the
decided op's check to the port count there as well, because the fault list
holds the branch of each net to the output port, which only the consumer's
own register reads. Most untested faults lie in checker registers (the
compare rail registers 9, the self-check's rail registers 7, the deadline
entries 4 and the inverted fatal register 3). The cells of the two check
modules lose their hierarchical names in the flat netlist, so their own
faults cannot be told apart in these groups. None of the groups has been
traced one by one.

The margin of the transmit path (6 cycles from a request handshake to the
first beat) is applied to every output, also to the join, the vote-out, the
register access and the read value, whose paths to a hub output are longer
and have not been measured. Some faults counted as escaped may therefore be
stopped in time.

The leader FIFO's escapes were traced in the first of the two small
samples. A stuck stored bit of an entry, for example the inverted output of
entry 7's data bit 1 stuck at 1, was flagged at its first use in the
``full_rate`` case, and counted as escaped because in ``random_fault_1``, a
DMR program, a wrong decided op and a wrong request left with no freeze.
Entry 6's strobe bit 1 and entry 8's bit 109 behaved alike. The cause has
not been found. The fault could not be reproduced on the recording that
``make faultsim`` now makes. ``faultsim/trace_fault.py`` replayed the unit
record on the netlist of the design before the stored phase bit with that
fault in one machine, and no output and no register differed from the good
machine in cycles 2,700 to 5,500, because the random programs and case
lengths of the record have changed since (``full_rate`` now spans cycles
2,711 to 2,815 and ``random_fault_1`` 4,496 to 5,034). In the simulator, data
bit 1 of one entry, picked at random for each program, was held at zero over
64 random programs built like the unit testbench's random fault cases, half
of them DMR with a differing or absent slice. Every program froze the hub,
and each of the 40 that decided a wrong op froze it no later than three
cycles after that op. That probe was run on the design before the
stored phase bit and is not part of the repository. ``pio_voter_fault_stored_bit``
keeps the decision's check of a stuck entry bit under test in TMR and DMR.

These weaknesses, found by reading the design, are still open:

* faults in the inputs that both cores still share: the ready lines of the
  execution stage's consumers, the read responses, failures and allocation
  results. The live and probation masks, the configuration fields, the halt,
  the join hold and the op valid now reach the voter on two lines.
* latent faults inside the parity checks of the op stage, the buffer of
  decided ops and the rendezvous data, whose output stays at "no error"
  during normal traffic. The checks of the leader FIFO, the deadline entries
  and the dissent copy take both values, but only where writes fall in both
  phases. A slice that presents its ops in a steady two-cycle rhythm could
  write every entry in the same phase, and no test measures how often each
  check's output changes.

Every register access in the voter's unit testbench has an even number of
strobes, so a code that left the strobes out of the access parity would
pass ``pio_voter``. A mutant that did so survived, and the row was moved to
the write flag (see *Mutation tests* in the test plan).

When the dissent register is busy with one op, a second disagreeing copy of
another op is recorded without its data, so a later majority on it halts the
hub instead of executing. This needs two faults.

Transmitters
~~~~~~~~~~~~

* A ``DEST_CMD`` written after a rebind is taken only once both
  transmitters have taken the rebind's notice, which waits behind a request
  in a queue register of the destination table. While that port's link
  holds ``tready`` low, the later command's ``BUSY`` stays set until the
  link moves or the link stall limit marks the port down, as the register
  map states. Found by reading, no test reaches it.
* A copy of a packet already handed to its port's output, or a
  ``READ_RSP`` whose payload is already being read from the buffer, still
  leaves after the packet's ``ACK OK``, and the ACK of that copy counts as
  stale (*Received ACKs*). With a port held by ``tready``, this was seen
  for two of three resends in ``top_stale_ack_resend``.
* The new-packet registers do not look at the acknowledged flag. Only an
  ACK for a packet that has never been sent could set it there, which a
  far end that keeps the protocol does not send.
* An ``ACK DENIED`` or ``ACK RESYNC`` fails the entry it names in the next
  cycle, but the destination goes down only when the destination table
  takes the transmitter's update. The update waits in the transmitter's
  report queue behind earlier updates, and in the destination table behind
  the voter's requests, which the table takes first, so the delay has no
  fixed bound. Until then the other packets to the destination are
  scheduled and can start. A scheduled packet whose entry the ``ACK`` has
  failed also starts if its first beat becomes valid before the down is
  taken, because the gate and the output register drop a packet only for a
  failure that the sending transmitter takes. Giving them each table's
  entry failures would add to the output path. Found by reading, no test
  reaches it.
* A destination reset reaches the transmitters as a pulse with the node
  that carries no parity, unlike the queue entries and the rebind notice,
  which the transmitter checks before it takes them. A fault on the node
  bits fails the packets of another destination.
* A response given up on a down port is taken back in the cycle after, but
  the link can still take it in that cycle if it resumes then. Its beats are
  not tracked as a table packet, so a failure of its destination in that
  cycle does not drop it. Found by reading, no test reaches it.
* A transmitter answers the destination table's look-up for an
  acknowledged entry until the entry is freed, so a new packet to that
  destination can wait in the destination table for the few cycles the
  action stage takes to free it (found by reading, not measured).
* The destination table logs one ``EVT_PARITY_FATAL`` at the first rise of
  its fatal flag after reset. A second, different fatal cause in the table
  is not logged until reset, by which time the hub has halted. Its cause
  bits for the completion queue's parity and overflow and for the bound
  port's parity (bits 17 to 19 of the information word) are not reached by
  any test, and no test holds a cause for several cycles.
* The transmitters' CRC engine relies on every beat before the last data
  beat carrying 16 bytes, which the packet builder and the drain meet by
  construction. No assertion checks it.
* The destination table keeps its waiting requests in a hold queue of 16
  places, of which read responses take at most 12. Once it is full, for
  example when PIO writes to a stalled port fill it before the link stall
  limit marks the port down, the table takes no PIO request, and a PIO
  write to a node on the live port waits until a place frees
  (``top_failover_pio_latency_stall`` under *Failing tests*). A table that
  stops only the requests that would themselves wait was not built, because
  the voter's single ordered stream of PIO requests does not allow it.
* The free slot vector and the parked relays (*Design review*, rows 130 and
  131) were run with every transmitter unit test in both simulators, but
  the top-level tests ``top_pio_out``, ``top_pio_latency``,
  ``top_link_stall``, ``top_rebind_wait``, ``top_rsp_rebind_port``,
  ``top_read_throughput`` and ``top_random_seed1`` only in the simulator,
  where they passed. Their Verilator build did not finish in the time
  available on a loaded machine.
* A read response for the other port that waits at its transmitter's input
  is taken only once the transmitter holds no older packet of its node
  waiting for a first send or a resend, against *Port binding, retry and
  failover*, which asks that it wait in its entry. The transmitter takes no
  other request meanwhile, so packets of that port to other nodes wait as
  well. Writes, interrupts and read requests in that place are parked in
  their entries (*Design review*, row 131). By a reading of the design, a
  response gets there only when a failover rebinds its node while it waits
  at the input, because the destination table releases a response for the
  other port only once no transmitter holds a packet to its node. The wait
  then lasts while the resend round is handed over, about six cycles a
  packet as ``fabric_tx_relay_order`` measured for writes. No test reaches
  the case of a response.
* A PIO ``READ_REQ`` still waits in the destination table for an older
  ``READ_REQ`` that has not been taken or failed, because the voter finds
  the read's entry by the order of the table's reports. Such an older read
  is there only after the PIO read timeout answered it, for example when
  its own node waits for a sync ACK whose retries outlast that timeout. A
  read to a healthy node then waits until the older one is taken or its
  destination goes down. This was found by reading the design and by a
  review of the specification, and no test reaches it.
* The voter counts the PIO requests that the table has not yet reported in
  4 bits, so 16 of them wrap the count, and the next read then takes
  another request's report as its own. Before writes and interrupts were
  reported at their first decision, 16 writes held for a stalled port
  were enough. Now only reads that the voter gave up on stay unreported for
  long, and about 16 of them would be needed. This was found by reading the
  voter and the table, and no test reaches either case.
* On an idle port whose other table entries are reserved by inbound reads,
  4 unacknowledged PIO packets hold the 4 entries kept for PIO requests, and
  the next PIO packet waits for an ACK, beyond the 12 cycles of *Limits*.
  Moved packets parked in their entries can hold those entries in the same
  way, which *Port binding, retry and failover* now states. This was found
  by a review of the specification and has no test.
* A read response can be reserved in the table of one port and sent by the
  other. When its node is rebound to the port whose table holds its entry,
  while the other port still holds older packets of the node, the
  specification does not say which transmitter holds the response behind
  them. If the new port sent it at once, it would arrive out of window and
  be fetched again. This was found by a review of the specification, and
  the transmitters were not read for it.
* The hold queue holds 16 requests of about 135 bits in flops, with a
  destination comparator for each place, compared with the decided request
  and with the comparator's next response, whose ready now depends on them.
  Neither the area nor the timing of these has been measured by ``make
  synth``, and the hub is already over its area target.
* A transmitter marks each of its packets whose destination has been
  rebound to the other port, and the mark is never cleared. A read response
  in the response register, or with its slot read begun, whose destination
  is rebound away and back before it is scheduled therefore still goes to
  the other port, as queued packets already did, and so does a moved packet
  parked in its entry. This departs from the rule of *Port binding, retry
  and failover* that every send leaves on the port that its destination is
  bound to at that moment. No case has a test.
* Only a first send of a read response follows a rebind from the response
  register. A resend of a response that sits there when its destination is
  rebound leaves on the old port, and is sent again on the new port by its
  next round if its copy is lost. This was found by reading the design.
* A software rebind is taken by the old port only when its notice has
  passed the request, if any, in that port's queue register of the
  destination table, so until then the old port can still start responses
  to the node, as *Port binding, retry and failover* states. Taking the
  rebind when the command is taken would need a path from the destination
  table to the transmitters around the queue register, which was not built.
  No test makes the notice wait.
* A read response whose slot read has begun when its destination is rebound
  is relayed to the new port at once. It can therefore leave ahead of an
  older packet to its node that waits to be sent again, such as the round
  that a failover starts, which *Port binding, retry and failover* forbids.
  The receiver then drops it as out of window, and it is sent again in the
  next round. This was found by a review of the specification and has no
  test.
* Queued packets of a rebound destination wait to move to the other port
  while any packet of a rebound destination is still on the link, or has
  been taken off a stuck link and waits for its resend round, also when
  that packet goes to another node. A first send of a rebound destination
  that meets this in the action stage goes back to the end of the retry
  queue, once a cycle, until the packet has left the link.
* A packet of a rebound destination that is stuck partway out on a stalled
  link holds the later packets to its node on both ports until the link has
  held its beat for the ACK timeout. It is then resent on the other port,
  and counts one ``EVT_RETRY``.
* After a rebind, by software or by a failover while both ports are up, a
  new packet to the rebound destination waits in the destination table until
  the old port's transmitter has no unacknowledged or queued packet to it.
  The wait lasts an ACK round trip, or longer under loss. In
  ``top_rebind_wait`` (``make test``) the rebound node held the old port's
  copies for 400 cycles, and the writes to another node met the 12 cycles
  of *Limits*, while the hold queue had places left (see the first item).
* Each transmitter answers the destination table's look-up by comparing the
  node with the destination of each of its 32 entries, and the answer is
  registered for the decision a cycle later. The area and timing of these
  comparators have not been measured by a synthesis run.
* A packet taken off a stalled port and sent again on the same link after the
  port returns, or an entry reused while an old copy is still on the other
  port's link, can have its ACK timer started a few beats early by the old
  copy's last beat.
* Every packet ends delivered or failed within a bound set by the link stall
  limit, the retry limits and the ACK timeout. With a link stall limit of 0
  stall detection is off and a dead link never times out.
* During a link stall a requester still bound to the down port keeps its
  read credits in that port's table, and its responses are handed over to
  the live port one at a time.
* A new read response whose slot read has begun when a round of its
  destination starts is still sent ahead of that round. The receiver drops
  it as out of window if an older packet was lost, and it is sent again in
  the next round.
* A packet waiting at the transmit queue to go to the peer port through the
  action stage (a read response bound to the peer, or a packet whose
  destination was just rebound) waits while an older packet to its node
  sits in a new packet or retry register. The transmit queue then holds
  every other packet to that port too.
* While a transmitter holds a parked read response, or one that left its
  parking and has not been sent, it takes no new read response to any
  destination. This only happens behind a resend round or behind a PIO
  packet that waits for an older response to its node.
* The order of each destination's packets is kept in a 32 by 32 bit matrix
  per transmitter, written when a packet is loaded. The last ``make synth``
  run, after the hand-over changes, meets the clock with 57 ps to spare by
  its layout estimate, whose latest path runs in the read comparator. By
  ideal clocks and before any repair, its ten worst paths all run in the
  transmitters' tables: from the ACK stage to a write of the retry queue
  (-534.8 ps, the worst of the run), and from the ACK stage and from a new
  packet register to the entry allocation (down to -499.8 ps). The retry
  queue now also takes the relay of a committed response and the requeue of
  a waiting first send. Its write was not among the ten worst paths when the
  flat synthesis of ``make synth`` was run on the design before the
  hand-over changes, whose worst path (-660.8 ps) ran in the read
  comparator. On the transmitter alone, ``make synth-unit`` gave -171.3 ps
  between registers before the ACK timers moved to ticks (into the free
  queue of the response register) and -280.9 ps after it (from the retry
  queue's read pointer through the table and its scheduler to a write of the
  retry queue). Neither path runs through the timers or the resend rounds,
  and neither has been changed.
* A read response's buffer slot is freed once its last word has been read
  and its packet has started, so that a response taken back from a down port
  still owns it. A short response whose words are all read before it starts
  therefore keeps its slot for up to the packet in progress.
* A table packet whose destination fails after it was scheduled, or that
  has not started on a port that is down, is dropped at the output
  register. None of the paths to that decision, nor those of the per-node
  hold, is among the ten worst that ``make synth`` reports.
* ``ACK_TIMEOUT`` should be changed only while the hub is disabled. A
  packet whose timeout runs while the value changes keeps only the wider
  bounds that *Port binding, retry and failover* gives for that case, and
  can be sent again earlier than the old timeout after its previous copy.
* ``EVT_DEST_DOWN`` is counted once per failed packet, so one destination
  going down can count several times. The ring gets one entry per
  destination down.
* The event counters and the capture registers carry no parity. Only software
  reads them.

Layout
~~~~~~

* ``make pnr`` synthesizes each unit with the parameter values of its
  instance in ``qtm_top``, which ``syn/pnr/pnr_units.py`` reads from an
  elaboration of the top. A unit whose instances all take the same values
  is laid out once, under its module name. A unit whose instances differ is
  laid out once per set of values, under the module name and the first
  instance that takes them (``qtm_fabric_rx-u_fabric_rx1``). The top sets
  ``NumEvents`` and ``VoterEvent`` on ``u_csr``, ``NumFatal``, ``NumRails``
  and ``ReportedFatal`` on ``u_selfcheck``, ``SliceIndex`` on the three
  slice ports and ``PortIndex`` on both transmitters and both receivers, so
  ``make pnr`` has 21 layouts. ``python3 syn/pnr/pnr_units.py --list``
  prints them with their values. A module that the top does not
  instantiate, such as ``qtm_read_cmp_desc``, keeps its defaults when
  ``PNR_UNITS`` or ``PNR_TOP`` names it.
* The 21 layouts below were made by one run of ``make synth`` and then
  ``make pnr`` with its defaults (two threads a layout, four layouts at
  once), on a clean clone of commit ``b4520ac``, on an 8-core machine that
  was also running a few small layouts of other work. The RTL of that commit
  is that of this release. ``make synth`` took 4.0 minutes and ``make pnr``
  26.7 minutes, of which ``qtm_buf`` alone took 13.1. ``make pnr`` printed
  ``pnr: PASS: 21 layouts (every unit of the hub) and the gate-level
  checks``. Every layout met every check of *Layout flow* in the layout
  guide, including the checks of clock period, port delays and end points,
  and no floorplan needed a core larger than that of 40% utilization.
  Slack is in ps at the 2,222 ps clock. Cells counts the standard-cell
  instances with taps but without fill, and the areas are in µm² of
  standard cells without fill and of macros. Minutes is the wall time of
  the layout and the equivalence run together. The figures agree with those
  of the earlier runs of each unit on the same RTL to 0.1 ps. A ``make pnr``
  on two cores has not been timed. With one layout at a time it would take
  about as long as the sum of the column, plus the gate-level checks.
  After the checks of ``PNR_JOBS``, ``PNR_CORES`` and ``PNR_UNITS``, the
  lock and the clearing of each unit's folders were added, ``make synth``
  and ``make pnr`` were run again on a clean clone of commit ``c4bd547``,
  on four cores (two layouts at once) while ``.ci/run`` used the other
  four. ``make pnr`` passed again in 45.2 minutes, with every figure of the
  table below but the minutes the same.

  .. list-table::
     :header-rows: 1

     * - Unit
       - Setup WC, BC
       - Hold WC, BC
       - DRC
       - Unrouted nets
       - Cells
       - Macros
       - Equivalence
       - Minutes
     * - ``qtm_read_cmp``
       - 58.8, 442.1
       - 24.8, 8.2
       - 0
       - 0 of 75,664
       - 75,586, 8,767.0 µm²
       - 7, 715.0 µm²
       - equal
       - 7.0
     * - ``qtm_tx_replay_arb``
       - 757.4, 906.6
       - 5.0, 5.0
       - 0
       - 0 of 405
       - 311, 24.4 µm²
       - none
       - equal
       - 2.0
     * - ``qtm_csr`` (``NumEvents`` 17, ``VoterEvent`` 3)
       - 130.8, 600.6
       - 46.2, 9.7
       - 0
       - 0 of 13,334
       - 12,457, 1,430.9 µm²
       - none
       - equal
       - 2.5
     * - ``qtm_membership``
       - 428.6, 614.3
       - 16.7, 13.3
       - 0
       - 0 of 729
       - 668, 60.4 µm²
       - none
       - equal
       - 2.0
     * - ``qtm_slice_port-u_slice_port0``
       - 105.2, 428.9
       - 55.0, 13.7
       - 0
       - 0 of 26,468
       - 26,443, 3,147.1 µm²
       - none
       - equal
       - 2.7
     * - ``qtm_slice_port-u_slice_port1``
       - 236.1, 492.4
       - 54.5, 13.8
       - 0
       - 0 of 25,990
       - 25,965, 3,113.8 µm²
       - none
       - equal
       - 2.7
     * - ``qtm_slice_port-u_slice_port2``
       - 186.8, 457.4
       - 54.6, 13.7
       - 0
       - 0 of 26,952
       - 26,927, 3,215.2 µm²
       - none
       - equal
       - 2.8
     * - ``qtm_pio_voter``
       - 69.2, 410.1
       - 55.8, 14.1
       - 0
       - 0 of 46,449
       - 47,269, 5,938.8 µm²
       - none
       - equal
       - 4.2
     * - ``qtm_pio_join``
       - 322.4, 698.9
       - 13.5, 12.7
       - 0
       - 0 of 594
       - 501, 51.7 µm²
       - none
       - equal
       - 1.9
     * - ``qtm_tx_node``
       - 116.3, 422.7
       - 56.8, 15.0
       - 0
       - 0 of 21,036
       - 21,648, 2,736.8 µm²
       - 1, 280.9 µm²
       - equal
       - 3.2
     * - ``qtm_fabric_tx-u_fabric_tx0``
       - 80.6, 431.5
       - 38.9, 10.3
       - 0
       - 0 of 85,597
       - 86,874, 10,427.3 µm²
       - 3, 306.4 µm²
       - equal
       - 6.5
     * - ``qtm_fabric_tx-u_fabric_tx1``
       - 65.6, 418.5
       - 25.3, 15.1
       - 0
       - 0 of 90,739
       - 92,049, 10,864.0 µm²
       - 3, 306.4 µm²
       - equal
       - 8.1
     * - ``qtm_fabric_rx-u_fabric_rx0``
       - 467.1, 630.6
       - 51.2, 11.2
       - 0
       - 0 of 17,687
       - 18,484, 2,568.4 µm²
       - none
       - equal
       - 2.6
     * - ``qtm_fabric_rx-u_fabric_rx1``
       - 498.4, 614.6
       - 48.8, 10.9
       - 0
       - 0 of 17,732
       - 18,529, 2,575.7 µm²
       - none
       - equal
       - 2.6
     * - ``qtm_rx_stage``
       - 480.4, 604.8
       - 58.8, 15.8
       - 0
       - 0 of 12,566
       - 12,859, 1,627.5 µm²
       - none
       - equal
       - 2.4
     * - ``qtm_rx_accept``
       - 729.3, 899.0
       - 52.4, 10.1
       - 0
       - 0 of 8,840
       - 8,409, 986.3 µm²
       - 1, 280.9 µm²
       - equal
       - 2.5
     * - ``qtm_access_table``
       - 712.4, 1,186.8
       - 59.5, 16.8
       - 0
       - 0 of 4,055
       - 4,426, 437.3 µm²
       - 4, 2,106.7 µm²
       - equal
       - 1.9
     * - ``qtm_buf``
       - 32.3, 388.7
       - 32.6, 2.8
       - 0
       - 0 of 80,579
       - 81,468, 9,741.2 µm²
       - 16, 12,942.5 µm²
       - equal
       - 13.1
     * - ``qtm_rdv_irq``
       - 185.4, 500.8
       - 59.3, 16.5
       - 0
       - 0 of 18,531
       - 18,366, 2,263.4 µm²
       - none
       - equal
       - 2.5
     * - ``qtm_replicator``
       - 59.9, 465.4
       - 52.8, 13.5
       - 0
       - 0 of 81,351
       - 83,053, 10,557.6 µm²
       - none
       - equal
       - 6.2
     * - ``qtm_selfcheck`` (``NumFatal`` 17, ``NumRails`` 21)
       - 541.2, 634.4
       - 26.8, 15.2
       - 0
       - 0 of 518
       - 528, 58.0 µm²
       - none
       - equal
       - 2.1

* No layout, equivalence run or gate-level check of ``make pnr`` has a
  time limit, so a step that never returns holds ``make pnr`` until you
  stop it. A route check made to wait forever, in a copy of the tree, held
  it for 10 minutes without a line until it was stopped.
* ``PNR_UNITS`` set in the environment makes plain ``make pnr`` lay out
  that subset and pass. Its last line then says how many of the 21 layouts
  it ran and names those it left out.
* The gate-level test and the reset check share ``build/gate``. They run
  one after the other inside ``make pnr``, which one tree runs once at a
  time, but ``make gate`` run by hand beside ``make pnr`` could take the
  other's file list. This was found by reading and has not been run.
* The three macros of each transmitter's store stand in one row, at most
  14.1 µm apart, with no macro of another memory between them. In
  ``qtm_read_cmp`` the two columns of the release memory and of the
  refetch memory stand 4.0 µm apart with no macro of another memory
  between them.
* ``rst_ni`` is timed as a data input, with the window of *Layout flow* in
  the layout guide. The paths from it were read from the final database
  that ``make pnr`` left of each of the 21 layouts above, with
  ``find_timing_paths -from rst_ni`` at both corners, in a script outside
  the make targets. They meet setup and hold in all 21 layouts. The worst
  setup slack is +32.3 ps at the slow corner in ``qtm_buf``, to the
  replicator port's ``req_ready`` output, and the next +63.8 ps in
  ``qtm_replicator``. The worst hold slack is +11.1 ps, in
  ``qtm_tx_replay_arb``. In eight layouts the unit's worst setup path at
  the slow corner starts at ``rst_ni``, so the reset sets the margin of
  those units.
* The routed-net check counts the signal nets of two or more pins that have
  no wire after detailed routing, and records the router's own check that
  every pin is joined. On a copy of the routed database of
  ``qtm_read_cmp_desc`` with the wire of one net removed, it reported one
  unrouted net and the router's check failed.
* ``make gate-unit`` leaves out the assertion files of the test, because
  they bind to signals inside the unit. A test that reaches inside the unit
  cannot run on a netlist. Every test of ``tb_read_cmp`` flips bits inside
  ``qtm_read_cmp_desc`` and fails to compile against it, so the routed
  netlist of ``qtm_read_cmp_desc`` has not been simulated. On a copy of the
  routed netlist of ``qtm_access_table`` with one AND cell changed to an
  OR, the ``access_table`` test failed with 6,176 errors. That copy was a
  probe run once, not a kept check.
* ``make gate-unit PNR_TOP=qtm_tx_replay_arb
  GATE_UNIT_TEST=fabric_tx_replay_arb`` passed on the routed netlist of
  ``qtm_tx_replay_arb``, from unknown values with the kit's cell models. Its test drives only the
  ports. On a copy of that netlist with its one NAND cell changed to an
  AND, the test failed with 1,485 errors, in a probe run once. The
  ``rx_accept`` test does not reach inside its unit either, and ``make
  gate-unit PNR_TOP=qtm_rx_accept GATE_UNIT_TEST=rx_accept`` passed on
  that routed netlist, with the sequence-table macro through its model.
  With one NAND cell changed to an AND in a copy, it failed with 3,710
  errors, also in a probe run once. The target takes a layout named by its
  module alone, because the wrapper refuses a unit with parameters. The
  three passes are on the routed netlists of the ``make pnr`` run above.
  The probes with a changed cell were made on earlier layouts.
* The flow's macro placer scatters the macros of one memory, because the
  netlist handed to it is flat. On the current ``qtm_buf``, a floorplan
  with the placer alone (``make pnr-unit PNR_TOP=qtm_buf PNR_TARGET=floorplan``
  with ``MACRO_PLACEMENT_TCL`` empty, in a separate ``PNR_WORK``, read by
  ``syn/pnr/macro_report.tcl``) put the
  64x256 and 64x21 macros of bank 1 62.3 µm apart with two macros of other
  banks inside their bounding box, those of bank 6 17.0 µm apart, and most
  macros well inside the die. On ``qtm_read_cmp`` it put the two columns
  of the refetch memory 4.9 µm apart with a release column inside their
  bounding box. Earlier runs had split the banks of ``qtm_access_table``
  (41.4 and 32.8 µm) and the memories of ``qtm_read_cmp_desc``.
* The layout now sets ``MACRO_PLACEMENT_TCL`` to
  ``syn/pnr/macro_place.tcl``, which packs the macros in rows from the
  lower left corner of the core, in the order of their instance names,
  4 µm apart, never splitting the memories of one parent across rows, and
  locks them so that the macro placer finds nothing to place. The final
  report writes ``6_macro_rows.rpt`` with the widest gap between the
  macros of each memory (one RAM wrapper), and each layout's summary prints it.
  In ``qtm_buf`` each bank's two macros stand 4 µm apart, in two rows of
  four banks along the bottom of a 226 µm die. Global routing there is
  crowded: 227,263 tracks over capacity on the first routes, and after the
  router's further passes 9,863 tracks over the adjusted capacity on 7,806
  edges, all of them with free tracks. Up to 138% of what detailed routing
  can fill is asked for near (144.8, 29.6) µm, at the pin edge of bank 3's
  64x256 macro, and 9.1% of the die is above 100%. Detailed routing had
  20,784 violations after its first iteration and none after iteration 7,
  and took 5.3 minutes. Every pin of these macros lies on the left edge
  (523 on M4 for a 64x256), so each macro's pins face the back of its
  neighbour across the 4 µm gap. A wider channel on the pin side, or
  mirrored neighbours that share one channel, would relieve it. Neither
  has been tried.
* The floorplan lowers the utilization only where the macro rows need it
  (*Layout flow* in the layout guide). None of the 21 layouts needs it.
  It has been seen to act only on ``qtm_read_cmp_desc`` laid out alone with
  its defaults, a module that ``make pnr`` lays out only inside
  ``qtm_read_cmp``. The floorplan takes no account of routing room between
  the rows beyond the 4 µm gap, which is what crowds ``qtm_buf`` (below).
* Hold is met in every layout, at a cost in buffers. With the hold
  uncertainty at 20 ps and the port minimum delays of a neighbouring
  register, the flow's own repair after the clock tree stopped at its cap
  of 20% of the instance count in several layouts, among them
  ``qtm_fabric_tx-u_fabric_tx0`` (6,733 ends short of hold, 13,867
  buffers) and ``qtm_buf`` (2,952 ends, 12,223 buffers). The second pass
  then added 2,831 and 6,326 buffers, and the repair after global routing
  found 635 and 1,465 ends short again and added 1,174 and 1,221. In
  ``qtm_pio_voter`` the flow's own repair added 5,466 buffers, under its
  cap, and 1,731 more were added after global routing. In ``qtm_buf`` the
  repair after global routing reached its 10 ps margin, although it
  reported the rows packed where 2,038 of its fixes wanted their cells, and
  after detailed routing hold is met by 2.8 ps at the fast corner. An
  earlier run traced such ends to paths from input ports to registers at
  the end of the clock tree, whose insertion delay the input minimum delay
  does not offset, because the constraints give the neighbour's clock no
  latency. The paths of this release's layouts were not traced. In the
  hub, the neighbour would sit on the same tree, so these buffers are
  probably in part an artefact of laying out units alone. Their count in
  the hub has not been measured.
* Standard-cell area grows in layout. ``qtm_fabric_tx-u_fabric_tx0`` has
  8,211 µm² of standard cells at floorplan and 10,427 µm² without fill
  after layout, of which 1,889 µm² are timing repair buffers and 163 µm²
  timing repair inverters. ``qtm_pio_voter`` has 4,924 µm² at floorplan
  and 5,939 µm² after layout, 852 µm² of it timing repair buffers. The hub
  already misses its area target in synthesis, so the layout figure of the
  hub will miss it by more.
* ``qtm_fabric_tx`` is itself past 40,000 cells (60,752 after the
  synthesis of its layout for ``PortIndex`` 0). It is still laid out
  whole, as one unit, in about 10 minutes on two threads with its
  synthesis.
* The synthesis of each layout avoids the platform's don't-use cells
  (drive strengths below 1, scan flip-flops and clock gates), which
  ``make synth`` does not. For ``qtm_fabric_tx`` this raised the synthesis
  area with macros from 6,066 µm² (a run outside the make targets) to
  6,924 µm², measured before the transmitter grew.
* In the earlier floorplan run, the macro placement of the hub split the
  columns of one memory. The first of the three register-file macros of
  each transmitter's store was placed near the middle of the die, about
  250 µm from the other two at the top left corner, and the two columns of
  the read comparator's refetch memory lay 232 µm apart on the right edge.
  Eleven of the 32 macros stood more than 10 µm inside the core edge, the
  transmitters' stores 160 to 170 µm inside, where they cut the rows and
  routing around them. The router's macro placer takes the flow's weights
  for wire length, boundary and notches but does not use them. The macro
  placement of the latest run (35 macros) has not been examined, and a
  fixed placement through the flow's ``MACRO_PLACEMENT_TCL`` has not been
  tried.
* The hub synthesized for its own layout (``make pnr-unit PNR_TOP=qtm_top``) has 405,899 cells and
  59,169 µm² of standard cells at floorplan (420,662 cells and
  60,943 µm² in the earlier run), against 52,835 µm² from ``make synth``,
  because of the don't-use cells above. After placement it has 459,633
  instances and 62,534 µm² of standard cells at 41.8% utilization of a
  440 µm square die (0.194 mm²).
* The placed hub misses setup by 13.9 ps at the slow corner (4 ends,
  31.7 ps in all), with ideal clocks and before the timing repair of the
  later stages. The worst path runs from the input port ``f1_tx_tready``,
  whose maximum input delay is a quarter of the period, to
  ``u_read_cmp.state_parity_q[21]``. Hold is short by 21.0 ps at 576 ends
  before the clock tree, which is where hold repair runs. That run was made
  before the minimum output delay was corrected from +10 ps to -15 ps, so
  its hold figure is the looser one. The hub has not been taken through the
  clock tree and routing, which would take longer than the time left for
  this run.
* A unit's ports are the edge of its layout, so its port paths have no
  register at the other end. The minimum and maximum delays stand for one,
  but the hub's own figures may differ and have not been measured.
* The macros' LEF and Liberty views do not say what a register-file macro
  returns when the word being read is written in the same cycle. The
  behavioral models and the register branch of ``qtm_ram_1r1w`` return the
  old word. ``make macros`` checks port names, directions, widths and a
  read latency of one clock edge, not this.
* The gate-level test and the reset check run on the synthesized netlist,
  not on a routed one, and without delays. The routed netlist of a unit
  has no testbench of its own.
* The reset check finds a register with a reset by the name that
  synthesis gives it. A register whose reset synthesis folded into other
  logic, or one reset by a functional clear rather than ``rst_ni`` (the
  write data of the acceptance table's sweep, for example), is classed by
  that name alone. Registers without a reset are not checked, except
  through the outputs.
* The first run of the reset check failed on 245 bits of registers with a
  reset that were still unknown after configuration. Every one lies in a
  payload field that is loaded on every cycle and used only under a known
  valid, step or enable bit: event information (``evt_q`` of both
  receivers and acceptance), the bank of a buffer read in flight, the slot
  and last flag of the comparator's stage registers and its match flags,
  the slot freed by the replicator, the failed destination nodes of the
  transmitter's gate, and the write data and mask of the acceptance table.
  These fields are listed in ``dv/gate/reset_payload.tsv`` with their
  reasons and left out of the check. In silicon they start at arbitrary
  values, and the outputs stayed known in both gate-level runs.

Verification
~~~~~~~~~~~~

* The peer models' check that no packet of a failed stream starts after
  its failure point (*Checks* in *Top-level test plan*) places no failure
  point where a destination's retries run out, because the hub's count of
  resend rounds cannot be seen at the ports. Such a stream is checked only
  from the next ``DEST_CMD`` reset of its destination on. A failure by
  ``ACK DENIED`` or ``ACK RESYNC`` is placed after an allowance that the
  specification does not give, so a copy that starts within it is not
  caught. The cycle of a ``DEST_CMD`` reset comes from the ``BUSY``
  register inside the hub, which the testbench top reads by its
  hierarchical name. A ``READ_RSP`` that starts in the new incarnation is
  not flagged, because a response that reaches the destination table after
  a reset is sent that way (*Destination down*), and the testbench cannot
  tell from the ports where a response was when the reset was taken.
* Verilator shares a task's local virtual interface variable between calls
  that run at the same time. The port watchers ``watch_port_use`` (in
  ``top_rebind_wait``, ``top_link_stall_pio_reads``,
  ``top_failover_pio_latency`` and ``top_ack_burst_pio_latency``) and
  ``watch_old_incarnation`` (in ``top_handoff_dest_reset``) fork one call
  for each transmit channel, so in Verilator both calls can be expected to
  watch port 1, and those tests check port 0 only in the simulator. This
  was found when the destination failure tests showed it in their own
  watchers, which now watch both channels from one process. The older
  watchers have not been changed or run with a check of it.
* On the destination table's hold queue, ``top_failover_pio_latency_stall``
  and ``top_rebind_wait`` with their seeds, ``top_link_stall``,
  ``top_link_stall_queued``, ``top_stall_partial_order`` and ``_down``,
  ``top_rebind_stall_order``, ``top_handoff_dest_reset`` and ``_down`` and
  ``top_failover_late`` were run in Verilator, from a build without C++
  optimization (``--quick-build``). The other top-level stall, rebind,
  failover, loss and latency tests were run in the simulator only, and
  ``top_random_lossy_seed6`` to ``_seed10`` in neither. The transmitter unit
  tests were run in both.
* ``top_random`` joins the first slice to leave, fills the ring, raises an
  access-table parity error and a late failover, and halts in DMR only in
  the long seeds that set those knobs. Only the eight story seeds
  (``top_random_story_seed21`` to ``_seed28``) have all of them in one run,
  and they end in the halt, so their ring, reflection and joined-slice
  checks are made while the slices are held before the final miscompare,
  not at the end. The joined slice is checked against the survivor's memory
  and its own responses, not by the inbound order checks or the ring
  comparison. Only the story seeds commit the bad access-table
  entry while a long write is on a receive channel. In the other seeds
  with ``+corners`` the error falls at a random point of the traffic, and
  whether a channel is then inside a packet is seen only by the cover point
  ``c_acc_parity_mid_burst``.
* The reference model of ``top_random`` follows joins only where the test
  starts them, while the live slices wait at an op boundary with every
  earlier op executed. A join that starts while ops run, a commit that meets
  the marker within the skew limit but not in the same place, and a
  program ``JOIN`` write while a join waits for its marker are not
  exercised. The join dropped by the write timeout is seen by no op. The
  program writes ``HUB_ID`` (answered ``OKAY``, no effect) but never
  ``RING_PRODUCER``, and no directed test writes ``RING_PRODUCER``, so the
  same rule for that register is not checked.
* The model does not predict the ring producer index, which depends on when
  the peers' ``INTERRUPT`` packets arrive. It takes the value the hub
  returned to a ``RING_PRODUCER`` read and checks it by bounds only (see
  *Reference model of the random test* in the test plan). The joined
  slice's producer reads after its commit are not checked against its
  entries, because the entries placed while it was out reached it in the
  memory that the test copied.
* The program writes ``RING_CONSUMER`` only with a producer value it read
  before, or with a value 0x4000 or more beyond it, whose outcome is known.
  A write beyond the producer by less, a write behind the consumer index and
  a write of one byte of the index are not generated. For a write behind the
  index, the specification does not say whether the index, which counts
  modulo 65536, has then moved beyond the producer index.
* ``irq_o`` is checked during the run only against a lower bound of the
  consumer index, which is known when a later read returns. A fall later
  than two cycles after the consumer write is therefore caught only when it
  lasts until that read. The specification gives no bound for the rise
  after an entry's B, so a late rise is caught only when the traffic has
  settled.
* The specification does not say whether the ring entries placed while a
  slice was out, which reach it only in the memory that software copies
  before the commit, count as completed entries of that slice once it has
  joined. The hub does not count them. In ``top_random_story_seed23``, with
  the slices held at cycle 157,791, ``irq_o`` of the joined slice was low and
  that of the survivor high, with the consumer index at 22, 26 entries
  produced and 17 of them written to the joined slice. The test expects
  ``irq_o`` from the entries the hub wrote to each slice.
* ``top_read_throughput``, with 24 reads in flight, saw one ``READ_REQ``
  copy refused in an earlier run and none in the latest. It checks refusals
  only when all 32 slots are in use, so it does not fail on it.
* The transmit sinks of the tests in ``tb_top_read2_tests.svh`` count idle
  beats inside a packet instead of failing on them, because the stream
  protocol allows them. One was seen in ``top_read_voteout_bank`` and
  ``top_read_promote_bank``. Whether a bank wait of the comparator met the
  vote-out in those tests cannot be seen at the ports.
* The formal proof of the voter covers the whole unit only to 7 cycles from
  reset and the replicator's to 9, with few free op bits. The voter's
  decision logic alone is proved for every input.
* The voter's majority property is checked in simulation by
  ``qtm_pio_majority_checker``, written from the voter's ports. The earlier
  checker fired on correct majorities because it judged an op decided in
  the cycle after a vote-out request against the live mask that membership
  had not yet changed, while the voter had already stopped counting that
  slice. The new checker does not compare the copies of a slice that
  became live by a join.
* The outstanding table proof covers the allocator and the entry state
  only (*Formal proofs*). What it assumes of the table's stages is checked
  in simulation, not proved.
* A peer may give up on the hub only when the test spoiled every send of the
  packet (see the test plan, section *Transmitter tests*). A copy that the
  hub drops for want of a resource does not count as spoiled, although the
  specification allows the drop. A chain of spoiled sends that ends in such a
  drop therefore fails the test. An earlier version of ``top_resend_order``,
  with the peer's limit of seven sends, failed once with six of the seven
  sends spoiled and seven ``EVT_NO_RESOURCE`` drops in the run. Which drop
  took the seventh send was not traced. That test now allows twelve sends.
* In Verilator a failed assertion does not end a run. The runner raises
  the error limit, and the run exits 0 with the failures only printed, so
  the runner also fails a Verilator run that printed ``%Error``.
* Verilator takes ``$assertoff`` and ``$asserton`` with a scope as if they
  had none, so they switch every assertion of the run. The fault-injection
  tests therefore run with every checker on, and each passes in both
  simulators with only its named checker firing. The runner judges a
  checker by its file, not by the assertion, so a test whose fault fires two
  assertions of one checker does not show that the one it is meant for
  fired. ``membership_fault_policy`` therefore requests the vote-out that
  its forced update copies apply, so that only the policy assertion fires.
  Where a test must silence a checker, it forces the checker's
  enable input low (the voter's checker and majority checker only). The
  FIFO unit test still switches the FIFO checker off by scope while it
  flips a pointer bit, so in Verilator every assertion is off for those
  few cycles.
* ``make test`` runs every test in Verilator as well, and the tests marked
  ``vxfail`` below are expected to fail there only. The Verilator run prints
  them as ``XFAIL-V``, or ``XPASS-V`` when they pass. Because ``$urandom``
  draws other values there, a test at one seed is another stimulus in each
  simulator, so a test can fail in one only because its stimulus reached a
  case that the other did not.
* For the early report of PIO writes and interrupts, every ``fabric_tx_*``
  unit test passed in both simulators, and ``fabric_tx_read_past_held`` and
  its seeds 2 to 4 failed in both on the design before the change.
  ``top_both_links_stall`` and ``_lose_sync`` with their seeds 2 to 4
  passed in both, in Verilator from a build without C++ optimization
  (``--quick-build``). Seed 1 of ``top_both_links_stall`` had failed in
  Verilator before the change, with its ``READ_REQ`` held behind a write to
  peer 1 that waited for the sync ACK. The other top-level stall, failover,
  rebind and latency tests were run in the simulator only, where they
  passed except the four ``top_failover_pio_latency_stall`` tests listed
  under *Failing tests*.
* ``top_rsp_rebind_port`` and its seeds 2 to 4 passed in Verilator, in an
  optimized build of the design after the rebind, relay-order, ACK-timer,
  checked-output and comparator changes were merged and before the early
  report of PIO writes (``python3 dv/run_tests.py --verilator``). Before the
  rebind change the test failed there: a ``READ_RSP`` to peer 0 that waited
  in the old port's response register when the rebind was taken had its
  slot read begun after it and started on the old port 26 cycles later.
  The transmitter test ``fabric_tx_read_rebind_live``, which builds that
  case with a response in the response register and one whose slot read
  has begun, fails on the earlier design and passes in both simulators at
  four seeds.
* In ``.ci/run`` on commit ``99a5ad0`` (the RTL and tests of this release),
  Verilator ran every test of ``dv/tests.list`` that is not a soak test,
  371 in all, and 367 passed. The four seeds of
  ``top_failover_pio_latency_stall`` failed as expected (*Failing tests*).
  Seeds 2 and 3 of ``top_stale_ack_states``, which went to
  ``dv/soak.list`` when they were added, passed in the simulator on the RTL
  of this release, run by name, and in Verilator on the change before the
  fixes of rows 153 and 154 of *Design review*. The six seeds moved there before them
  passed in both simulators in ``.ci/run`` on commit ``aef68d0``, and the
  fifteen before those in Verilator in ``.ci/run`` on commit ``7c24840``.
  Neither group has been run on the RTL of this release.
* In an earlier build, 194 top-level tests of ``dv/tests.list`` (all but the
  soak tests and those expected to fail) were run in Verilator. 190 passed.
  ``top_voter_fault_read_select`` and ``_op_number`` failed because the new
  check of the decided op in the join logic fired its own assertion on the
  injected fault. The test now keeps the assertions of the checks on the
  voter's outputs off, as it does the voter's own, and both pass in the
  simulator. ``top_random_noreads_seed4``, whose WRITE to node 20 with
  sequence 3834 had left ahead of 3830 to 3833 after a failover (a packet
  relayed at its transmitter's input ahead of older packets of its node,
  design-review row 78), passed in the same build in a run of its own.
  ``top_read_deep_lossy_seed3`` failed because the test lost
  every ACK of one packet of peer 20. Its last ``READ_REQ`` (sequence 159)
  was accepted and answered, and the hub answered each of its six resends
  with ``ACK OK`` again as a duplicate, as *Sequencing and acknowledgment*
  requires, but the test's loss of hub ACKs, armed on a random peer every
  300 to 900 cycles, took all seven ACKs, which come 3,000 cycles apart.
  The test now skips a peer whose oldest packet is already being resent,
  and its three seeds pass in both simulators, in Verilator from a build
  without C++ optimization.
  ``top_both_links_stall`` failed as it did before the early report of PIO
  writes, which was merged after this run.
* Nothing keeps a test task from giving its forked load loops a run flag
  of its own, whose clearing the loops never see in Verilator (test plan,
  section *Differences between the simulators*). ``top_read_open_writes``
  and ``_short`` did so and hung in Verilator only. The hub was not waiting
  on any resource there. In a probe of the hung ``top_read_open_writes`` at
  cycle 25,000, between two retry rounds of the peers, the inbound queue was
  empty, no read was open in the comparator and 29 of the 32 slots were
  free, while the peers went on sending reads and writes long after the
  measurement had ended. A mistake of this kind shows only as a watchdog failure in
  Verilator.
* The unknown-value checks (test plan, section *Unknown values*) see an
  unknown only where the simulator keeps four states. It runs the module
  of a test's DUT column, and everything under it, in two states from a
  random start, so an unknown made inside that module never reaches its
  ports. In those tests the checks catch what the testbench drives. Only
  the tests whose DUT column is ``-`` run the design in four states:
  ``replicator_four_state``, ``common_ram`` and ``common_tworail`` among the
  unit tests, and six top-level tests named ``_four_state`` (test plan,
  section *Unknown values*). The rest of the top-level stimulus has not
  been run with the hub in four states in the list. ``top_ring_full``,
  ``top_failover_late``, ``top_soft_reset`` and ``top_random_short`` at seed
  1 were run once that way by hand, and they passed with no unknown
  reported. Verilator runs the four-state tests in two states from zero,
  where no unknown can show.
* In the four-state tests the simulator reports three violations of the
  ``unique case`` at line 126 of ``qtm_slice_port.sv`` (one per slice) at
  time 0, while reset is asserted and that unit's state is still unknown.
  None is reported after reset, and the simulator prints them as warnings,
  so they do not fail a test.
* ``top_pio_out`` was run once by hand with the hub in four states (DUT
  column ``-``). Its own checks passed and no control output of the hub was
  unknown, but the bound checks of the buffer and the read comparator fired
  in every cycle after reset: ``req_ready`` of the buffer's three comparator
  ports and its receive port was unknown while those clients had no
  request. The buffer selects a client's ready from the bank grants by the
  client's request address, which is unknown while the client is idle. An
  idle client has no grant in any bank, so the value is zero in the
  hardware, and only the simulator's four-state select makes it unknown.
  The buffer now takes a client's ready as the OR of its grants in all
  banks, which is the same value because a client is granted only in the
  bank of its address, so an idle client's ready is known. The ``buf``
  unit tests pass in both simulators with the change, and so do the
  four-state top-level tests in the simulator, with no unknown seen after
  reset.
* ``make coverage`` reports from the Verilator part of ``make test`` and
  counts only the tests that passed there, so the tests expected to fail in
  Verilator add nothing to it. Two line ranges are excluded, each with its
  reason in ``dv/cover/exclusions.txt``: the CRC table functions of
  ``qtm_crc32`` and ``qtm_tx_crc``, which run only at elaboration. The two
  join cover points were changed to match the events they name: the stall
  point counted only AW and W held low, while the write timeout also acts
  on a withheld B, and the drop point looked for the joining bit in the
  cycle of the vote-out event, which the hub records one cycle after
  clearing that bit.
* The soak tests of ``dv/soak.list`` (thirteen random seeds of 20,000 ops,
  and the fourteen longest of the other random seeds) are left out of
  ``make test`` and of the coverage to keep CI within its budget, and ``make
  soak`` runs them outside CI. Its run on the design as committed was cut
  short at its time budget. The simulator ran 23 of the 25 tests and
  Verilator 5, and every test that ran passed but
  ``top_random_noreads_seed4`` in Verilator (see *Failing tests*). The
  section *Soak run* of *Measured results* lists the tests that were not run. ``top_random_lossy_seed3`` took
  920 s of CPU time in the optimized Verilator build, past the runner's
  default limit of 900 s, so ``make soak`` sets a limit of 3,600 s a test.
* ``top_random_seed1`` to ``_seed4``, whose program holds ``HUB_ID``
  writes, passed in the simulator, and seeds 1 and 2 passed in Verilator.
  Seeds 3 and 4 have not been run in Verilator with those writes, because
  each takes about 1,900 s of wall time there on the loaded machine.
* The simulator's run of all but 21 top-level tests is left to ``make
  test-sim-long`` (``dv/sim_long.list``), outside CI. Verilator still runs
  every test of the list but the soak tests in ``make test``.
* ``.ci/run`` passed in 68 minutes on two cores (``taskset -c 6,7``) on
  commit ``99a5ad0``, the release commit, against a goal of 100 minutes
  and the 120 minute limit of CI, with a six-core run on the other cores
  for its first 29 minutes (*Measured results*). On the commit before the
  change, with the whole machine loaded by other work, it took 104
  minutes, so a loaded two-core machine can miss the goal. The Verilator
  coverage builds take about 2,900 to 4,100 s of CPU time, most of it for
  ``tb_top``.

Other units
~~~~~~~~~~~

* With allow-simplex set, an outcome with two differing copies and an
  absent third reports ``EVT_SKEW_TIMEOUT`` and holds ``EVT_MISCOMPARE`` for
  the next cycle. That the voter decides nothing in that cycle is checked
  by a simulation assertion (``a_held_event_alone``), not proved. The
  held event also delays the voter's execution-stage events by a cycle.
* ``make synth-unit UNIT=qtm_pio_voter`` meets the clock by 2 ps with the
  per-slice reasons (9 ps before), on a path from ``member.live`` to the
  decided op. The voter's synthesis for the fault simulator (``make
  faultsim``) misses 2,222 ps by 3 ps by its layout estimate, on a path
  from ``member_live_i`` to ``decided_o``. The layout of the voter is in
  *Layout*.
* The self-check's information word has no bit for the read comparator's
  fatal flag (fatal bit 16). The comparator logs its own fatal events, so
  a halt that it alone starts is reported by those.
* The skew deadline is compared over half of its 20-bit counter, so the skew
  limit must stay below 524,288 cycles (1 ms is 450,000).
* The buffer does not write corrected words back. An address fault combined
  with a data bit error can be miscorrected, which the code cannot avoid.
* Short inbound writes (16 bytes or less) are limited to 16 in flight by the
  data array of the inbound queue, and inbound throughput on short writes is
  bounded by that number divided by the slowest slice's B latency.
* Setting ``ACC_CMD.INJECT_PARITY`` and clearing it again before a commit
  still flips the parity of that commit (found by reading the access table,
  not run).
* The acceptance-pipeline model runs with 1-bit sequence numbers to stay
  under five minutes, so it has no out-of-window packets. The message model
  and the acceptance unit test send them, but not cycle by cycle through the
  pipeline's bypasses.
* The mutant table holds 138 faults, which are deliberate test bugs that
  ``make mutants`` applies to copies of the tree. In ``.ci/run`` on the
  design as committed, ``make mutants`` killed 137 and waived one, M28,
  whose line only drives a sink for unused fields. It was proved equivalent
  by the open synthesis tool's equivalence commands (``equiv_simple`` and
  ``equiv_induct``), because eqy split the module into more than 3,000
  partitions and was stopped. M10 is killed by the self-check test's check
  of the information word, where the part-select past the top of the fatal
  flags loses them in the simulator. Whether it would change a netlist was
  not checked. M61 is killed by ``read_cmp_reset_held_ar`` only in the cases
  that force the comparator's AR valid low during reset, as the hub's
  outputs are in reset. The comparator itself keeps a held AR until the
  reset edge, so no other stimulus tells that mutant from the check. M37
  follows its line, which now spans two lines, on the second of them. Rows
  M43 to M75 were first run on the branches that drew them, and eight of
  them were killed only by tests added for them. One more survivor may be
  waived.
