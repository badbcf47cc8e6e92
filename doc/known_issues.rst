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
     - missed: 0.0528 mm² (52,835 µm²) by ``make synth``. Two reductions
       were made in the read comparator (compare each copy as its stored
       word arrives, and slot descriptors in register-file macros), which
       took it from 54,368 to 52,067 µm² before the later fixes. The largest
       remaining units are the replicator (about 8,300 µm²), the read
       comparator (about 6,600), each transmitter (about 5,800) and the
       buffer logic (about 5,100), measured by a synthesis run that kept the
       hierarchy, outside the make targets
   * - fault coverage
     - 99% of stuck-at faults in the voter and its checkers
     - not measured; no fault simulation has been run
   * - layout
     - ``make pnr`` at both corners, equivalence of the routed netlist
     - not run; there is no ``make pnr`` target yet
   * - coverage and formal
     - 90% line and branch coverage, proofs of ordering and progress
     - not run; ``make coverage`` and ``make formal`` do not exist yet

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_read_throughput_deep``
     - With 15 reads in flight per requester (30 in all), ``READ_REQ``
       packets are refused for want of inbound queue entries: entries in use
       plus the reserve of one per undecided slot, plus the entries held for
       replays, reach the 32 of the queue. The requester's go-back-N retries
       then cut its rate to about 2.2 bytes a cycle. The queue admits about
       29 undecided reads, fewer than the 32 reads in flight of *Limits*.
       The throughput target itself needs about 16 and is met
       (``top_read_throughput``).
   * - ``fabric_tx_read_pio_other_burst``
     - Two PIO packets to a node with older read responses queued fill both
       new-packet registers of the transmitter, and a PIO packet to any
       other node then waits 58 beats, more than the 35 that *Limits*
       allows. One such packet is passed correctly
       (``fabric_tx_read_pio_other``). A full fix parks blocked packets by
       table entry instead of holding them in registers.
   * - ``top_random_noreads_seed4``, ``top_ack_timer_backpressure``
     - Resends follow each entry's own ACK timer, not sequence order. A packet
       first sent while an older packet to the same node waits for its resend
       gets a timer that runs ahead of the older one's, so in every later
       round it is resent first and the peer drops it as out of window. The
       later packets to that node then use up their retries and the
       destination goes down, although *Port binding, retry and failover*
       says that they are sent again in sequence order. Holding an expired
       entry behind an older packet to the same node fixed both tests but
       broke ``top_rebind_stall_order``, so it was not kept. A fix needs
       resends ordered per node in the outstanding table.

Weaknesses
----------

Remote reads
~~~~~~~~~~~~

* Ordering of read responses is kept within one transmitter's table. A
  response reserved in the table of the port that the requester was bound to
  at acceptance, and sent after a rebind on the other port, can be overtaken
  by a later packet to the same node. The receiver drops the overtaking
  packet as out of window and the sender's retry recovers, at the cost of a
  timeout.
* While one destination's response waits for its replay, retries to other
  destinations on the same transmitter wait too. This only happens under
  packet loss.
* A response whose first beat is already on the link is still sent after its
  destination goes down or is reset. Its ACK is then counted as stale.
* A response starts once two words are queued, so a buffer stall of more than
  about four cycles leaves an idle beat inside a packet.
* The transmitters' drain and the comparator's compare reads do not look at
  the buffer's corrected and uncorrectable flags. The buffer reports both
  itself, and an uncorrectable word halts the hub.
* The comparator loses one R cycle per slot when the address is unaligned and
  the tail of the range fits in the last beat. Aligned reads and 512-byte
  reads are not affected.
* Up to two buffer slots can sit unused in the allocation offers to
  acceptance and to the comparator.
* The destination table takes one read response every three cycles at most.
* Two buffer slots are kept for replays, and the inbound queue admits about
  29 undecided reads, so fewer than the 32 reads in flight of *Limits* can
  be open at once (see ``top_read_throughput_deep`` above).
* A late ``ACK OK`` that arrives while its response is being fetched again is
  counted as stale, so the response is sent once more and the requester sees
  a duplicate.
* A comparator buffer request that waits for a bank is withdrawn when its
  slice is voted out or returns an R error in that cycle. The buffer's
  checker would flag it. No test has hit it.
* No test makes a bank conflict during a promotion of a new reference, so the
  arbitration of a held takeover is not exercised.
* A drain takes about seven cycles from a new response to its first beat, so
  back-to-back short responses leave gaps between packets. Only 512-byte
  responses were measured.
* A read response whose destination is rebound after its table chose the
  port still carries the old port.

Interrupt ring, rendezvous and joins
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Hub events and reflection beats are placed only between accepted ops, so a
  stream of one accepted op every cycle can put them off without bound. An
  event that then finds the queue of eight full is lost and reported by an
  overflow entry.
* Between a join commit and a late marker the voter decides nothing, skew
  timeouts of live slices included, for up to the skew limit.
* A joining slice that stalls holds the retirement of inbound queue entries
  until its write timeout drops it. The live writers do not wait for it, but
  the queue can fill, and acceptance then drops packets without an ACK until
  the slice is dropped.
* At a join start the replicator takes nothing from its producers for about
  two cycles, repeated fetches included, where the specification says that a
  repeated fetch never waits for queue space.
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

The leader choice, the FIFO read select, the op number and the state update
are duplicated and checked. These single faults are believed to stay
unflagged, found by reading the design, not by fault simulation:

* faults in inputs that both copies share (stage valid bits, the live and
  probation masks, the configuration, the execution ready and the deadline
  comparison). Most give a wrong vote-out. In simplex a stuck valid bit can
  run an op twice.
* faults in the deadline FIFO read select, which has parity but no tag. They
  give a wrong skew timeout, not wrong bytes.
* faults in the single execution state machine and in the request lines from
  its register to the transmitters, which carry no check. A stuck state bit
  can send a packet twice or drop one.
* faults in the single-copy outputs (rendezvous data path, vote-out, reason
  and halt-request registers, event register).
* latent faults in the checkers themselves, such as a tag comparator stuck at
  equal, which show nothing alone.
* a stuck stage pop past the comparison point, which loses or repeats one
  slice's op. That is a miscompare in TMR but can run a wrong op in simplex.

When the dissent register is busy with one op, a second disagreeing copy of
another op is recorded without its data, so a later majority on it halts the
hub instead of executing. This needs two faults.

Transmitters
~~~~~~~~~~~~

* While one port is down and still hands packets over to the other, the live
  port's new packets wait for the handover, PIO packets included, so the
  12-cycle PIO latency does not hold in that state. This has not been
  measured.
* A packet taken off a stalled port and sent again on the same link after the
  port returns, or an entry reused while an old copy is still on the other
  port's link, can have its ACK timer started a few beats early by the old
  copy's last beat.
* Every packet ends delivered or failed within a bound set by the link stall
  limit, the retry limits and the ACK timeout. With a link stall limit of 0
  stall detection is off and a dead link never times out.
* During a link stall a requester still bound to the down port keeps its
  read credits in that port's table. That table then always has packets to
  hand over, and the hold keeps the live port's PIO packets waiting past the
  34 beats of *Limits* (*Design review*, row 25). No test covers it.
* At a packet boundary the transmitter sends every queued ACK, up to four,
  before the next packet, where *Limits* counts one. No latency test went
  over its limit because of this.
* A request for one port waits while the other port's register in the
  destination table is full, which only happens while that transmitter's
  table is full.
* A packet stuck partway through on a stalled port can be overtaken on the
  other port after a failover, and a retry that is already in the handoff
  register when its destination is reset still starts after the reset.
  Both were seen by probes, not by a listed test.
* ``ACK_TIMEOUT`` should be changed only while the hub is disabled, or a
  running timer can be delayed by up to 2^20 cycles.
* ``EVT_DEST_DOWN`` is counted once per failed packet, so one destination
  going down can count several times. The ring gets one entry per
  destination down.
* The event counters and the capture registers carry no parity. Only software
  reads them.

Verification
~~~~~~~~~~~~

* ``top_random`` runs inbound reads, interrupts and rendezvous rounds, but no
  join, and its ring never fills. It turns the program's ring consumer
  writes into scratch writes while the ring is in use.
* ``top_random`` counts a peer that gives up as an error, although a chain
  of injected losses of one packet's copies is allowed to cause it. A seed
  that meets such a chain fails for that reason alone.
* Every test of ``dv/tests.list`` runs in Verilator in ``make test``. The
  differences between the two simulators found so far were in the
  testbenches and are fixed (test plan, section *Running the tests*). The
  eleven tests in the items below are marked ``vxfail``, expected to fail in
  Verilator only, and the Verilator run prints them as ``XFAIL-V``.
* ``top_pio_latency_rsp_load`` and ``top_pio_latency_rsp_load_seed2``. In
  Verilator the slices finish every op by cycle 13,400, but one packet that
  peer 0 sent is never acknowledged, so the test waits for it
  until the runner's wall-clock limit of 600 s stops it (near cycle 260,000).
  Whether the testbench or the design is at fault has not been found. Both
  pass in the simulator.
* ``top_ack_timer_backpressure_seed4`` and ``_seed6`` are marked ``vxfail``.
  ``$urandom`` gives Verilator other stimulus at these seeds, and it meets
  the resend-order fault described above for ``top_ack_timer_backpressure``:
  destinations go down (``EVT_DEST_DOWN`` 58 at seed 4 and 37 at seed 6) and
  the traffic does not settle within 300,000 cycles.
* ``top_read_during_retry`` is marked ``vxfail``. In Verilator
  ``EVT_DEST_DOWN`` counts 71 where the test expects none, and the traffic
  does not settle. The resend-order fault above is suspected, because the
  test makes the transmitter resend in bursts, but this has not been
  confirmed.
* ``top_both_links_stall`` is marked ``vxfail``. In Verilator the slices
  finish their ops, but the cycle watchdog ends the test after 400,000
  cycles. The cause has not been found. It passes in the simulator.
* ``top_random_seed1`` and ``top_random_seed2`` are marked ``vxfail``,
  because their 20,000 ops do not finish within the runner's wall-clock limit
  of 600 s in the Verilator coverage build (7,257 and 5,523 ops were done, on
  a machine loaded by other jobs). They pass in the simulator, and
  ``top_random_short`` and ``top_random_brief`` pass in Verilator.
* ``read_cmp_contend``, ``read_cmp_contend_seed2`` and ``read_cmp_rails``
  are marked ``vxfail``. In Verilator the buffer of the comparator's unit
  testbench raises its fatal flag from cycle 9 in the first two, and the
  third does not see its forced compare copy on the two-rail checker. All
  three fail from a zero start as well, so the random start state is not the
  cause. The cause has not been found. They pass in the simulator.
* ``make coverage`` has not yet been run to its end, so the coverage target
  is not yet measured. A partial report over the 186 tests that passed in
  the first full run, without the three ``replicator`` tests, had every RTL
  folder at 92% of lines and 97% of branches or more (test plan, section
  *Running the tests*). Two line ranges are
  excluded, each with its reason in ``dv/cover/exclusions.txt``: the CRC
  table functions of ``qtm_crc32`` and ``qtm_tx_crc``, which run only at
  elaboration.
* Seven cover points were missed in that partial report:
  ``c_probation_clear``, ``c_verdict_dmr_reference_left``,
  ``c_verdict_simplex_refetch``, ``c_verdict_replay_refetch``,
  ``c_verdict_replay_simplex``, ``c_join_write_stall`` and
  ``c_join_dropped_on_write``. The join tests were among the tests that had
  passed, so the two join points are not reached by ``top_join_stall`` as
  the points are written.

Other units
~~~~~~~~~~~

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
* The mutant table holds 31 faults, one more than the 30 the plan shares out,
  because the transmitters' replay arbiter got a row of its own after their
  five were drawn. Two rows are waived as equivalent: M10 by reasoning, and
  M28, whose line only drives a sink for unused fields, by the open
  synthesis tool's equivalence commands (``equiv_simple`` and
  ``equiv_induct``). The equivalence flow named for this, eqy, split the
  module into more than 3,000 partitions and was stopped.
