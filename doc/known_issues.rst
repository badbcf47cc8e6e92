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
   * - ``top_handoff_dest_reset``, ``top_handoff_dest_down``
     - Port 0 stalls with two resends (sequences 6 and 7) on its link and is
       marked down while port 1 is held. Both resends are relayed to port 1
       at once. The first beat of sequence 6 becomes valid on port 1 three
       cycles before the destination reset is taken (seven before the
       ``ACK RESYNC`` takes the destination down), so it must complete, and
       the destination gets it once port 1 resumes. Sequence 7 is dropped
       and failed. The test expects all four lost packets to be failed and
       counts the delivery of sequence 6 as an error, although its watch
       allows a packet to start before the command. A copy of the test that
       lets sequence 6 arrive passes in both variants. They passed before resends were ordered
       per destination only because both resends stayed behind a retry
       register that could not drain (*Design review*, row 34).
   * - ``top_read_throughput_deep``
     - With 15 reads in flight per requester (30 in all), ``READ_REQ``
       packets are refused for want of inbound queue entries: entries in use
       plus the reserve of one per undecided slot, plus the entries held for
       replays, reach the 32 of the queue. The requester's go-back-N retries
       then cut its rate to about 2.2 bytes a cycle. The queue admits about
       29 undecided reads, fewer than the 32 reads in flight of *Limits*.
       The throughput target itself needs about 16 and is met
       (``top_read_throughput``).

Weaknesses
----------

Remote reads
~~~~~~~~~~~~

* Ordering of read responses, and resend rounds, are kept within one
  transmitter's table. A response reserved in the table of the port that the
  requester was bound to at acceptance, and sent after a rebind on the other
  port, can be overtaken by a later packet to the same node. The receiver drops the overtaking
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
  12-cycle PIO latency does not hold in that state. The top-level tests
  ``top_failover_pio_latency_stall`` and ``top_link_stall_pio_reads``
  measured waits of up to 650 and 625 cycles for PIO packets to a node bound
  to the live port.
* After a link stall with read responses queued, the responses handed over
  to the live port can leave out of sequence order (seen in
  ``top_link_stall_pio_reads``: responses 63 to 69 before 62, which the
  receiver drops as out of window until they are sent again). When the
  stalled link resumes while its port is still down, the down port starts a
  further copy of a response that was not fetched again.
* A read response reserved in one table and a later packet to the same node
  in the other table after a rebind are not ordered against each other.
  ``top_rsp_rebind_order`` rebinds the requester while its responses are
  sent and sees the later packets dropped as out of window in every round
  until the destination goes down, with no packet lost.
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
  34 beats of *Limits* (*Design review*, row 25). No test covers it. The
  hold also covers parked packets and queued resends of a destination that
  was rebound to the live port, so a resend round on the down port's table
  holds every new packet of the live port until the round has been handed
  over.
* Resend rounds and parked packets are ordered within one transmitter's
  table. A destination whose packets sit in both tables (see the first item
  under *Remote reads*) has two rounds that are not ordered against each
  other.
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
  per transmitter, written when a packet is loaded. Its area, and the timing
  of the paths from the ACK stage through a row of it to the link scheduler,
  have not been measured by a synthesis run.
* A request for one port waits while the other port's register in the
  destination table is full, which only happens while that transmitter's
  table is full.
* A packet stuck partway through on a stalled port can be overtaken on the
  other port after a failover that comes before the port is marked down.
  ``top_stall_partial_order`` shows it: after the failover, 19 later packets
  start on port 1 before the stuck packet, which is sent there only once the
  link stall limit has taken port 0 down.
* A table packet whose destination fails after it was scheduled is dropped
  at the output register. The paths from the destination updates and the
  transmit queue notice to that decision have not been measured by a
  synthesis run.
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
* A peer may give up on the hub only when the test spoiled every send of the
  packet (see the test plan, section *Transmitter tests*). A copy that the
  hub drops for want of a resource does not count as spoiled, although the
  specification allows the drop. A chain of spoiled sends that ends in such a
  drop therefore fails the test. An earlier version of ``top_resend_order``,
  with the peer's limit of seven sends, failed once with six of the seven
  sends spoiled and seven ``EVT_NO_RESOURCE`` drops in the run. Which drop
  took the seventh send was not traced. That test now allows twelve sends.
* The tests that do not pass in Verilator are listed in the test plan,
  section *Running the tests*. ``make test`` runs a subset there.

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
