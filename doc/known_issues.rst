Known issues
============

This is the one list of what the hub does not yet do, the targets it misses
and the weaknesses that were found by tests, by the protocol models or by
reading the design. Tests that fail stay in ``dv/tests.list`` marked
``xfail``, so ``make test`` reports them without failing.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Behavior in this release
   * - read comparator
     - An inbound ``READ_REQ`` is dropped at acceptance without an ACK and
       counted as ``EVT_NO_RESOURCE``, so the requester retries and then
       takes this hub down. The buffer's three comparator ports and the
       slice ports' read side are held idle at the top. The transmitters do
       not drain ``READ_RSP`` payloads from the buffer.
   * - rendezvous and interrupt unit
     - An inbound ``INTERRUPT`` is dropped at acceptance without an ACK.
       ``irq_o`` is held low. No ring entry is written for hub events, so
       an access-table parity error and a destination going down are only
       counted and logged over APB. The rendezvous, join and ring consumer
       registers read zero.
   * - joins
     - The joining mask reads zero. A slice becomes live only through the
       live mask while the hub is disabled, and the replicator serves live
       slices only.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Target
     - Requirement
     - Status
   * - clock
     - 450 MHz at the slow corner
     - see the README for the figure of ``make synth``
   * - read throughput
     - 90% of 7.2 GB/s per port
     - not measured, because it needs the read comparator
   * - fault coverage
     - 99% of stuck-at faults in the voter and its checkers
     - not measured; no fault simulation has been run
   * - layout
     - ``make pnr`` at both corners, equivalence of the routed netlist
     - not run; there is no ``make pnr`` target yet

Failing tests
-------------

No test in ``dv/tests.list`` is marked ``xfail`` at present.

Weaknesses
----------

* The voter's leader choice, FIFO read select and state update are not
  duplicated. They are covered by parity over the held copies and the
  control state only, so a logic fault there can go unflagged.
* When the dissent register is busy with one op, a second disagreeing copy
  of another op is recorded without its data, so a later majority on it
  halts the hub instead of executing. This needs two faults.
* The skew deadline is compared over half of its 20-bit counter, so the skew
  limit must stay below 524,288 cycles (1 ms is 450,000).
* If a timed-out packet rebinds its destination during a link stall, a
  later packet can start on the other port ahead of an older one still
  waiting on the stalled port. Go-back-N retries recover the order, but no
  test covers this case.
* The transmitters' ACK timer starts five cycles after the header is
  scheduled, not at the last beat, so a timeout comes early under link
  backpressure. With both ports stalled, a waiting retry blocks the later
  retries of its transmitter, so the retry limits are never reached.
* A packet held in the other transmitter's handoff register when its
  destination is reset or goes down is still sent once.
* ``ACK_TIMEOUT`` should be changed only while the hub is disabled, or a
  running timer can be delayed by up to 2^20 cycles.
* The transmitters' new-packet, retry and handoff registers, the common
  FIFO pointers, the allocator's offer register, the event counters and the
  capture registers carry no parity.
* The buffer does not write corrected words back. An address fault
  combined with a data bit error can be miscorrected, which the code cannot
  avoid.
* The replicator does not check the buffer's byte parity on the slice write
  path. The buffer raises an uncorrectable error itself, which halts the hub.
* Inbound throughput on short writes is bounded by the 16-entry inbound
  queue divided by the slowest slice's B latency.
* The slice port takes one PIO address every two cycles. With the leading
  slice far ahead, the port takes a write's AW and then holds ``wready`` low
  until the op queue has room, where the specification says that
  ``awready`` stays low.
* ``EVT_DEST_DOWN`` is counted once per failed packet, so one destination
  going down can count several times.
* Setting ``ACC_CMD.INJECT_PARITY`` and clearing it again before a commit
  still flips the parity of that commit (found by reading the access table,
  not run).
* The acceptance-pipeline model runs with 1-bit sequence numbers to stay
  under five minutes, so it has no out-of-window packets. The message model
  and the acceptance unit test send them, but not cycle by cycle through
  the pipeline's bypasses.
* The outstanding table (``qtm_tx_table``) holds about 860 lines of logic in
  one module, past the team's limit of about 600 for one file, and the voter
  and register block top modules are near it. They have not been split yet.
