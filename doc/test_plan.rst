Top-level test plan
===================

The top-level testbench drives ``qtm_top`` through every one of its ports. It
is written from the interface specification and the register guide, and it
does not look inside the design. Three slice models replay one program of PIO
operations, three memory models stand behind the slice memory ports, two
fabric peers act as remote nodes on the two fabric ports, and a service
processor model programs the hub over APB. A transaction-level reference
model predicts what the logical processor must do, and a scoreboard compares
the ports against it in every test.

Running the tests
-----------------

Every test is one line in ``dv/tests.list`` and uses the one testbench top,
``tb_top``, with its file list ``dv/top/tb_top.f``. The test is chosen with
``+test=NAME``. Run one or more tests from the repository root:

.. code-block:: text

   python3 dv/run_tests.py top_pio_out top_inbound_writes

Each test prints a progress line every 20,000 cycles, a summary of the
outbound and inbound traffic, and ends with ``TEST PASSED tb_top`` or
``TEST FAILED tb_top``. The hub starts from a random state (the DUT column of
the test list is ``qtm_top``) except in the four-state tests of *Unknown
values*, and the seed in the list fixes every random
choice of the testbench. The random tests are listed twice, at seeds 1 and 2
(the second with the suffix ``_seed2``). A cycle watchdog fails a test that
runs past its limit (400,000 cycles unless ``+watchdog=N`` is given).

Every unit and top-level test also runs in Verilator 5, the simulator that
measures line and branch coverage. ``make test`` runs the whole list in the
simulator and then again in Verilator, where each testbench is built once
with line, branch and user coverage into ``build/coverage/TOP``. The same
run gives the Verilator verdict and the coverage data of every test
(``build/coverage/data/TEST.dat``), which ``make coverage`` reads. ``make
verilator`` runs the list in a build without coverage in
``build/verilator/TOP``. You can run single tests in either build:

.. code-block:: text

   python3 dv/run_tests.py --coverage top_pio_out fabric_tx_retry
   python3 dv/run_tests.py --verilator top_pio_out

The runner sets the number of parallel jobs from ``QTM_JOBS`` and stops a
test after ``QTM_TEST_TIMEOUT`` seconds (900 unless set), which counts as a
failure. Every build and every test prints its wall and CPU time. A
testbench that is newer than its sources and was built by the same command
is kept.

A Verilator build is costly, because the test tasks of ``tb_top`` and
``tb_fabric_tx`` become coroutines of tens of thousands of lines, which the
C++ compiler optimizes slowly. The runner therefore writes each testbench
as separate C++ files, compiles the files that evaluate the design at
``-O2`` and the testbench's processes and the code that runs once without
optimization. The smallest testbench is built first and compiles
Verilator's own library, which the other builds copy. The largest build
gets half the jobs, and the tests of a testbench start as soon as it is
built, longest first by the CPU time of the last run
(``build/coverage/times.txt``).

The long random seeds are listed in ``dv/soak.list``: the thirteen seeds of
20,000 ops (``top_random_seed1`` runs about 840,000 cycles and takes about
500 s in the Verilator coverage build) and the fourteen seeds of 3,000 ops,
which run 128,000 to 186,000 cycles each (``top_random_long_seed11`` to
``_seed16`` and ``top_random_story_seed21`` to ``_seed28``). ``make test`` and
``make coverage`` leave them out, and ``make soak`` runs them in both
simulators, outside CI, with a limit of 3,600 s a test. ``make verilator``
runs the whole list, the soak tests included.

A run of ``.ci/run`` on a clean clone, with an empty ``HOME`` and no other
job on the machine, took 35 minutes. Its simulator part ran 279 tests in 565 s, and its Verilator
part built ``tb_top`` in 362 s and ran the same 279 tests.

Verilator models two states only. A test whose DUT column names a module
starts from random values in every variable without an initial value, the
testbench's included, and a test with ``-`` starts from zero. The runner
raises the error limit, so a test goes on to its own verdict after the first
``$error``.

The expected result in ``dv/tests.list`` is one of the following:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Expected
     - Meaning
   * - ``pass``
     - the test must pass in both simulators (printed ``PASS`` or ``FAIL``)
   * - ``xfail``
     - the design fails the test, in both simulators. The runner prints
       ``XFAIL``, or ``XPASS`` if it passed, and does not count it
   * - ``vxfail``
     - the test must pass in the simulator and is expected to fail in
       Verilator only. The Verilator run prints ``XFAIL-V``, or ``XPASS-V``
       if it passed, and lists the test at the end as expected to fail in
       Verilator only
   * - ``fires``
     - a fault-injection test (section *Mutation tests*), judged the
       same way in both simulators and printed ``PASS`` or ``FAIL``

Every ``xfail`` and ``vxfail`` test has its reason in *Known issues*.

Unknown values
~~~~~~~~~~~~~~

An unknown valid, ready, flag or halt fails a test in both simulators.
Every unit has a bound ``qtm_known_checker`` (``rtl/UNIT/*_known_bind.sv``)
that asserts, outside reset, that the valids and readies of its interfaces,
its event valid and its fatal flag are known. ``tb_top`` asserts the same
of the hub's control outputs once ``rst_ni`` is high: ``halt_o``,
``irq_o``, every ``tvalid`` and ``tready`` that the hub drives, the memory
ports' ``awvalid``, ``wvalid``, ``arvalid``, ``bready`` and ``rready``, the
PIO subordinate's readies and valids, and ``pready`` and ``pslverr``. The
agents of ``dv/env`` and every unit testbench report such a signal as an
error when it is unknown, before their monitors test it with ``if``, which
would take it as false.

The simulator runs the module of the DUT column in two states from a random
start, so these checks see an unknown made inside the design only in the
tests whose DUT column is ``-``. These top-level tests run the whole hub in
four states, from unknown values through reset, each with the stimulus of
the test it is named after:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``top_pio_out_four_state``
     - ``top_pio_out`` at seed 1: outbound writes, interrupts, PIO remote
       reads, register accesses and invalid ops
   * - ``top_random_brief_four_state``
     - ``top_random_brief`` at seed 5: 600 ops with PIO remote reads,
       inbound writes and reads, ``INTERRUPT`` packets, rendezvous rounds,
       register accesses, a vote-out by lag and one by divergence
   * - ``top_join_four_state``
     - ``top_join``: a soft reset and a join under inbound writes,
       interrupts and a rendezvous
   * - ``top_reset_global_four_state``
     - ``top_reset_global``: a global reset in mid-traffic
   * - ``top_link_stall_four_state``
     - ``top_link_stall``: a link stall that marks port 0 down, and the
       packets moved to port 1
   * - ``top_dmr_halt_four_state``
     - ``top_dmr_halt``: a halt by a miscompare in DMR

All six run in the simulator in ``make test``. Every bound
``qtm_known_checker``, the checks of ``tb_top`` and the agents' checks then
see the hub's own unknowns, and any failed check fails the test. Verilator
keeps two states and starts these tests from zero, so no unknown can show
there, and its run checks only that the hub works from an all-zero start
before reset. ``top_pio_out_four_state`` fails on the design
before the buffer took a client's ready from its grants in all banks: the
known checkers of the buffer and of the read comparator fired in every
cycle after reset.

Differences between the simulators
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These differences between Verilator and the simulator were found by running
the full list in both, and the last three by running the fault-injection
tests and ``read_cmp_rails``. The testbenches were changed so that they hold
in both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Difference
     - Where it showed and what the testbench does
   * - Verilator randomizes the testbench's variables and interface signals
       at the start, where the simulator randomizes the DUT only and leaves
       the testbench at X
     - ``slice_port``: the upstream memory request signals of the unit's
       interfaces started high, so a W beat without an AW reached the unit
       after reset and ``a_wlast_agrees`` failed. The testbench now starts
       them low
   * - ``'x`` reads as zero in Verilator, so ``$isunknown`` on an ``'x``
       default is false there
     - ``rdv_irq``: a rendezvous word without a new live mask set the live
       mask to zero, and the checker then saw completions that were never
       handed out. The task now takes -1 for "keep the live mask"
   * - A variable declared with an initial value inside a loop of an
       ``always`` or ``initial`` block is initialized once in Verilator, as
       the standard says for a static block, and at every pass in the
       simulator
     - ``buf``: the allocation checker read port 0 three times per cycle and
       reported slots allocated twice. ``replicator`` had the same pattern
       when a slice leaves. Both now assign the value apart from the
       declaration
   * - Verilator inlines every task into its caller, so the test dispatch of
       ``tb_top`` and ``tb_fabric_tx`` became one C++ function of 17 MB that
       took most of the build
     - The test tasks carry ``/*verilator no_inline_task*/``, which the
       simulator reads as a comment. They then read testbench variables from
       a function of their own, which Verilator flags as IMPURE and the
       runner waives. ``tb_fabric_tx``'s ``test_parity`` stays inline,
       because Verilator refuses its blocking writes into design registers
       from a separate function
   * - Verilator's solver cannot add an inline constraint on ``kind`` to
       the ``dist`` of ``qtm_pio_op``. It warns ``UNSATCONSTR`` and leaves the
       op unconstrained
     - ``top_read_after_write``: the read that must follow the inbound write
       became another access, which was answered before the write's B. The
       test now sets the kind, peer and size after a plain ``randomize()``
   * - ``randomize()`` runs about a hundred calls a second in Verilator
     - long programs draw their ops with ``$urandom``
   * - ``get_coverage()`` returns zero in Verilator
     - the covergroup summary at the end of a test reads 0% there, and the
       functional cover points below are ``cover property`` statements
   * - Verilator does not check the sequence operators ``or``, ``within``
       and ``[->N]``
     - the testbench and the checkers do not use them
   * - ``$urandom`` gives other values than in the simulator for the same
       seed
     - a test at one seed is a different stimulus in the two tools
   * - A loop forked by a task does not see a later write by that task to
       one of its local variables in Verilator, with ``join_any`` and
       ``join_none`` alike. Writes in the other direction are seen
     - ``top_pio_latency_rsp_load``: the read load never stopped, so the test
       waited for its reads until the runner stopped it.
       ``top_read_deep_lossy``, the ``top_read_voteout_busy`` tests and
       ``top_join_stall_rate`` have the same pattern. The flag of those loops
       is now the testbench variable ``loading``. ``top_read_open_writes``
       and ``_short`` were written later with a flag of their own, so their
       peers kept 16 reads in flight and a write every 200 cycles after the
       measurement, and the cycle watchdog ended both. They use ``loading``
       as well
   * - A RAM word that was never written is unknown in the simulator, but
       random or zero in Verilator, and the buffer's SECDED code, which
       folds in the address, finds no zero word valid
     - ``read_cmp_contend``: the contending clients read words that no slice
       had written, and Verilator raised the buffer's fatal flag, which the
       simulator left unknown and the testbench's ``if`` took as false. The
       test now writes every buffer word first
   * - Two processes woken by the same clock edge run in another order. At
       a rising edge the simulator ran the rail monitor before the test
       task, and Verilator ran the task first
     - ``read_cmp_rails``: the forced compare copy turns the rails bad two
       cycles after the force (forced at cycle 45, bad from 47), and the
       task judged at the rising edge of cycle 47, before Verilator's
       monitor had counted them. The force itself reached the copy's
       register in both. The task now releases and judges at falling edges
   * - Verilator forces an input port only as a whole, and a force from an
       automatic variable of a task is refused
     - ``replicator_fault_address_seen`` forces the sequence checker's whole
       address input from a module variable
   * - Verilator reads a comment that begins with the word Verilator as a
       directive and stops on an unknown one
     - comments are worded so that they do not begin with it
   * - A local virtual interface variable of a task is shared by every call
       that runs at the same time in Verilator, whether it is set in its
       declaration or apart from it. Local integers are not shared
     - ``top_dest_reset_rsp_held``: two watchers forked from one loop, one
       for each transmit channel, both followed port 1, so the test saw no
       packet on port 0. One process now watches both channels. The
       watchers ``watch_port_use`` (``top_rebind_wait``,
       ``top_link_stall_pio_reads``, ``top_failover_pio_latency`` and
       ``top_ack_burst_pio_latency``) and ``watch_old_incarnation``
       (``top_handoff_dest_reset``) have the same pattern. They are not
       changed and were not run with a check of this, and in Verilator both
       of their processes can be expected to watch port 1

``replicator_four_state`` runs in Verilator, but it checks nothing more than
``replicator`` there, because Verilator has no unknown values.

The whole list was run in the Verilator coverage build in four parts,
each with ``QTM_JOBS=3`` or less on a machine loaded by other jobs,
because the first was stopped to run the long tests last and three tests
were run again after a testbench fix: ``python3 dv/run_tests.py
--coverage`` with the names of each part. The failures that came from the
testbenches are the differences in the table above and are fixed. The
tests marked ``vxfail`` are listed with what was seen in *Known issues*:
``top_both_links_stall``, which passes in the simulator. The
fault-injection tests and ``read_cmp_rails``, which then failed in
Verilator, now run there (section *Mutation tests* and the table above).

Coverage
~~~~~~~~

``make coverage`` merges the coverage data of every test that passed in the
Verilator coverage run with ``verilator_coverage``, and runs that run first
if it is missing or older than any source. It reports lines and
branches per RTL folder and fails if any folder is below 90% of either. Only
the design files of ``rtl/qtm.f`` and the macro models count. The checkers
and bind files of ``rtl/qtm_sva.f`` and all testbench code are left out of
the line coverage by ``dv/cover/coverage.vlt``. Verilator counts the
statements of ``always`` blocks and their branches, not continuous
assignments. A line counts as hit only when every coverage point on it was
hit, summed over all instances. An exclusion is a line range in
``dv/cover/exclusions.txt`` with its reason, and the report lists every
exclusion and fails on one that no longer matches. The report is written to
``build/coverage/report.txt``, and every missed line and branch to
``build/coverage/missed_lines.txt``.

``make coverage`` passed on the results of that run in parts, which it
took as one run: 242 of the 258 tests passed and count, and the 16 that
failed or were expected to fail do not. ``rtl/pkg`` and ``rtl/top`` hold
no statements that Verilator counts.

.. list-table:: Coverage per RTL folder (``make coverage``)
   :header-rows: 1
   :widths: 30 35 35

   * - Folder
     - Lines hit
     - Branches hit
   * - ``rtl/access_table``
     - 44 of 44 (100.0%)
     - 46 of 46 (100.0%)
   * - ``rtl/buf``
     - 91 of 91 (100.0%)
     - 50 of 50 (100.0%)
   * - ``rtl/common``
     - 103 of 103 (100.0%)
     - 72 of 72 (100.0%)
   * - ``rtl/common/macros``
     - 8 of 8 (100.0%)
     - 24 of 24 (100.0%)
   * - ``rtl/csr``
     - 294 of 294 (100.0%)
     - 140 of 140 (100.0%)
   * - ``rtl/fabric_rx``
     - 56 of 56 (100.0%)
     - 68 of 70 (97.1%)
   * - ``rtl/fabric_tx``
     - 851 of 866 (98.3%)
     - 382 of 390 (97.9%)
   * - ``rtl/membership``
     - 32 of 32 (100.0%)
     - 34 of 34 (100.0%)
   * - ``rtl/pio_voter``
     - 314 of 323 (97.2%)
     - 173 of 174 (99.4%)
   * - ``rtl/rdv_irq``
     - 144 of 144 (100.0%)
     - 54 of 56 (96.4%)
   * - ``rtl/read_cmp``
     - 279 of 281 (99.3%)
     - 130 of 130 (100.0%)
   * - ``rtl/replicator``
     - 119 of 119 (100.0%)
     - 114 of 114 (100.0%)
   * - ``rtl/rx_accept``
     - 111 of 119 (93.3%)
     - 61 of 62 (98.4%)
   * - ``rtl/selfcheck``
     - 13 of 13 (100.0%)
     - 10 of 10 (100.0%)
   * - ``rtl/slice_port``
     - 88 of 95 (92.6%)
     - 81 of 82 (98.8%)
   * - all
     - 2,547 of 2,588 (98.4%)
     - 1,439 of 1,454 (99.0%)

In the same report 69 of the 76 cover points below were hit. The seven that
were not are listed in *Known issues*, with the later run that hit them.

The functional cover points are ``cover property`` statements in
``dv/cover/qtm_cover.sv``, bound into ``qtm_top`` by
``dv/cover/qtm_cover_bind.sv``. They watch the top's ports, and read by name
the live, joining and probation masks, the voter's decided op, the event
records of membership, the voter, acceptance and the interrupt unit, and the
inputs of the read comparator's first verdict copy. The report prints each
point as hit or missed, with the first test in list order that hit it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Points
     - Condition
   * - ``c_MODE_KIND``
     - a voted op of each kind (remote write, remote read, interrupt, local
       write, local read, invalid) in TMR, DMR and simplex, by the number of
       live slices
   * - ``c_voteout_REASON``
     - a vote-out event of each reason (miscompare, skew, memory timeout,
       memory error, software, join failure)
   * - ``c_probation_set``, ``c_probation_clear``
     - a probation bit rises or falls
   * - ``c_lag_out_others_agree``
     - a skew vote-out from three live slices
   * - ``c_dmr_miscompare_probation``, ``c_dmr_miscompare_halt``
     - a miscompare vote-out from two live slices, and a voter miscompare
       that halts with two live slices
   * - ``c_verdict_ROW``
     - each row of the verdict table of a first fetch, counted from the
       live and matching slices and the probation bits at the verdict, and
       the replay rules (majority, fetch once more, error, simplex)
   * - ``c_hub_resend_same_port``, ``c_hub_resend_other_port``
     - a hub packet leaves again with the same destination, incarnation and
       sequence number, on the same port or on the other
   * - ``c_late_original_after_failover``
     - a packet sent on both ports is acknowledged first on the port of the
       resend and later on the port of the first copy
   * - ``c_peer_resend_same_port``, ``c_peer_resend_other_port``
     - a peer packet arrives again on the same port or on the other
   * - ``c_acc_parity``, ``c_acc_parity_mid_burst``
     - acceptance drops a packet for an access-table parity error, and does
       so while a receive channel is inside a packet
   * - ``c_join_write_stall``, ``c_join_dropped_on_write``
     - a joining slice stalls on a write for 64 cycles, with its AW or W
       channel held low or with no B while a write is owed, and a joining
       slice is dropped by its memory timeout. The drop counts when the
       vote-out event comes up to a few cycles after the joining bit has
       cleared, which is when the hub records it
   * - ``c_ring_full``
     - the interrupt unit reports a ring overflow
   * - ``c_write_cross_4k_portN``, ``c_read_req_cross_4k_portN``
     - a ``WRITE`` or ``READ_REQ`` whose range crosses a 4 KB boundary
       arrives on each port
   * - ``c_txN_TYPE``, ``c_rxN_TYPE``
     - every packet type in both directions on both ports

Environment
-----------

The environment is the package ``qtm_env_pkg`` in ``dv/env``. It contains
plain classes that talk through queues, and one ``randomize()`` call is made
per PIO op. Payloads are drawn with ``$urandom``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Class
     - Job
   * - ``qtm_env_cfg``
     - Node IDs, limits, windows and every knob of the models
   * - ``qtm_pio_op``
     - One op of the program: remote write, interrupt or read, hub register
       access, or one of the invalid forms of the specification
   * - ``qtm_slice_agent``
     - Replays the program on one PIO port with its own skew and stalls.
       It never presents a read while a write has no B, nor a write while a
       read has no R, and it records every response and handshake cycle
   * - ``qtm_mem_agent``
     - 256-bit AXI4 subordinate with a configurable latency and random
       backpressure on every channel. It records every write burst in order
       and checks the burst rules of the specification (``INCR``, size 5,
       32-byte aligned, no 4 KB crossing, ``awid`` 0, ``arid`` 1)
   * - ``qtm_stream_sink``, ``qtm_stream_source``
     - The fabric streams. The sink applies random ``tready`` and checks the
       stream rules, ``tkeep`` and that no idle beat falls inside a packet.
       The source sends packets back to back or with gaps between them
   * - ``qtm_peer``
     - A remote node with its own sequence and incarnation state in both
       directions. It sends ``WRITE`` packets, answers ``READ_REQ`` with
       ``READ_RSP``, acknowledges the hub's packets and checks everything it
       receives (CRC through zlib, header fields, sequence order per pair,
       sync rules, ACK echo fields and port)
   * - ``qtm_apb_agent``, ``qtm_configurator``
     - APB4 transfers and the register set-up with the names of
       ``qtm_reg_pkg``. The agent also notes each ``DEST_CMD`` and the cycle
       in which the hub takes it
   * - ``qtm_ref_model``
     - The logical processor's view: the outcome of every op under the
       voting rules, the packets that must leave, the read values and the
       response each slice must get
   * - ``qtm_scoreboard``
     - The three invariants, described below
   * - ``qtm_coverage``
     - The cover points listed at the end of this document

Faults are injected by knobs. A slice can present different data for one op
or an extra op of its own, or stall past the skew limit. A peer can drop,
corrupt (one bit flipped anywhere in the packet), duplicate or delay its own
packets on either port, drop packets and ACKs that the hub sends, send
packets with out-of-window sequence numbers, drop a sync packet or an ACK of
the hub's, hold every copy that arrives on one port, answer a read with an
error flag, a wrong length or too late, restart its stream, and lay a packet
on any ``tkeep`` mask per beat. A memory
model can hold its B responses or answer one with ``SLVERR``.

Checks
------

Three invariants are checked in every test.

No byte leaves without a majority. Every packet that starts on a transmit
channel for the first time (its first beat, because a packet stuck on a
stalled port completes late) must be the next packet that the reference model
expects to that destination, with the same type, address, length and
payload, and its first beat must come after every live slice that was not
voted out has presented the op. A resent packet must be identical to its
first copy. At the end every expected packet must have been delivered to its
peer exactly once, unless the hub halted or the test makes the hub fail it.

Every live slice sees one inbound order. Each slice's write log is matched
byte by byte against the packets that the peers sent, in sequence order per
source. The order in which packets complete must be the same on every
slice, a slice that was voted out holds a prefix of it, and every packet
that the hub acknowledged must reach every slice that is live at the end.

Every packet is delivered exactly once. A packet that the hub acknowledged
must appear in slice memory once. A packet that must not be accepted (a
corrupted copy, an out-of-window probe, a denied write) must never appear.
Only across a global reset may an acknowledged packet be lost or written
again, because the hub holds no state across it.

No copy of a failed packet starts after the failure. Each peer model keeps
the failure points of the hub's stream to its node, each with the
incarnation that fails there, as in the table below.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Failure
     - Failure point
     - Failed incarnation
   * - ``DEST_CMD`` reset
     - the first cycle in which ``BUSY`` is clear after the write that the
       APB agent saw
     - the one in use before the reset
   * - ``ACK DENIED`` or ``ACK RESYNC`` applied
     - 50 cycles after the ACK's last beat on the receive channel
     - the ACK's
   * - retries run out
     - not derived
     -

The testbench top feeds ``BUSY`` of ``DEST_CMD`` to the APB agent every
cycle, as the register holds it. A test that reads ``BUSY`` itself sees it
clear a few cycles later. The specification gives no time from an ACK to
the destination going down, so the allowance in the table is the one that
the ``top_stale_ack_*`` tests give the hub to act on any ACK. The
incarnation in use is
the last one seen on the wire, advanced by one for every reset taken since.

An ACK is applied, and so can take the destination down, only when it is
the first ACK to reach the hub for a packet that the hub started before it,
with that packet's tag. A later ACK of the packet is stale, and so is one of
an incarnation that has already failed. When an ``ACK OK`` of the same
packet reaches the hub in the same cycle on the other port, the failure is
withdrawn, because the hub may apply the two in either order.

The peer model then reports every packet to its node whose first beat
becomes valid after a failure point and whose incarnation is the failed one
or older. A packet whose first beat was already valid at the failure point
may still complete. Packets of the new incarnation, resends among them, are
not flagged, and neither are the hub's ACKs, which have no sequence of their
own. A ``READ_RSP`` that had started and was not yet acknowledged ``OK``
when the destination failed is itself failed, so a later copy that answers
the same request (by its sequence number, tag and request in the read
scoreboard) is reported under any incarnation. A
``READ_RSP`` that the model delivers after starting past a failure point is
reported once more, as a failed response delivered as a good one. A
``DEST_CMD`` that is never taken fails the test.

The point at which a destination's retries run out is not derived. The
hub's count of resend rounds is not visible at the ports, because a round
that its ACK withdraws before it leaves still counts, a copy dropped on a
down port never starts, and a rebind moves the count from one limit to the
other, and the timeout itself is only known to within one tick. A stream
whose retries ran out is therefore checked only from the next ``DEST_CMD``
reset of its destination on.

The responses of every slice are checked as well: ``OKAY`` or ``SLVERR`` as
the specification gives it, the echoed ID, B and R in issue order, one R
beat per ``arlen`` + 1, zero data with ``SLVERR``, and the read value with
zero on the lanes not read. A slice that is voted out may see ``OKAY`` for
ops already queued, and ``SLVERR`` from its first refused op on.

Where a scenario fixes the outcome, the test also reads the event counters
over APB: ``EVT_SKEW_TIMEOUT``, ``EVT_MISCOMPARE``, ``EVT_MEM_TIMEOUT`` and
exactly one ``EVT_VOTE_OUT`` after a vote-out, ``EVT_HALT`` and
``HALT_CAUSE`` after a halt, ``EVT_RESYNC_SENT`` after the global reset,
``EVT_DENIED_SENT`` after a denial, ``EVT_OUT_OF_WINDOW`` after the probes,
and no ``EVT_MALFORMED`` or ``EVT_BAD_DST`` where none was sent. Every test
prints the event counters that are not zero at its end.

Assertions in ``tb_top`` check that no port accepts or presents a transfer
in any cycle in which ``rst_ni`` is low, the first cycle of each reset
included, that both transmit channels are idle two cycles
after ``halt_o`` rises, and that ``irq_o[s]`` is high only for a live or
joining slice and rises only two or three cycles after a ring entry of
slice *s* completes, or as slice *s* starts to join, because a joining slice
can still hold entries from before it left. At the end of each test
``STATUS`` and ``halt_o``
must match the live mask and halt state that the reference model predicts.
The reset checks leave out the power-up interval ahead of the first clock
edge, in which the hub holds its random or unknown start state, because
every test would otherwise fail there. The plusarg ``+power_up_quiet`` adds
that interval, and ``top_reset_power_up`` runs with it.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it does
   * - ``top_pio_out``
     - 120 random ops from three skewed slices with random stalls, to both
       bound ports, with 20% backpressure on the transmit channels
   * - ``top_pio_skew``
     - 150 writes with the slices 600 and 1,500 cycles apart and long
       random stalls, so that the leader runs up to its op queue limit,
       with inbound writes from both peers. Nobody may be voted out. The
       test prints the longest AW and W waits of each slice
   * - ``top_pio_latency``
     - 40 remote writes and interrupts on idle ports with ``tready`` high.
       It prints the cycles from the last live slice's W handshake (or AW,
       if later) to the first beat, and fails above 12 cycles
   * - ``top_pio_latency_busy``
     - The same measurement while both peers stream short writes, so that
       ACKs share the transmit ports. It fails above 12 cycles plus 34
       beats
   * - ``top_local_regs``
     - Mostly slice-visible register accesses of every size: ``HUB_ID``
       reads and writes (a write is answered ``OKAY`` and changes nothing),
       ``SCRATCH`` with partial strobes, the join, ring consumer and
       rendezvous registers with no slice joining and no ring entry (they
       read zero, a consumer write past the producer index is ignored, and
       rendezvous writes are compared on address and strobes only) and
       unlisted offsets (read ``SLVERR`` after the vote)
   * - ``top_inbound_writes``
     - Remote writes of 1 to 512 bytes at every alignment from both peers,
       half of them across a 4 KB boundary, plus short (at most 16 bytes)
       and staged payloads at all 32 word alignments
   * - ``top_ack_faults``
     - Drops, corruption, duplicates and delays in both directions, lost
       ACKs, out-of-window probes, back-to-back packets from one source on
       both ports. Checks that ``EVT_CRC`` counts corrupted packets
   * - ``top_crc_errors``
     - 48 packets with one bit flipped at a chosen header or payload bit,
       one at a time on both ports. ``EVT_CRC`` must rise by exactly one for
       each. Then corrupted copies among good packets, back to back on both
       ports, where the count must equal the number of corrupted copies
   * - ``top_rx_partial_keep``
     - Sync ``WRITE`` packets of 24 bytes on both ports whose CRC is right
       over the bytes that ``tkeep`` marks, in seven shapes that the stream
       protocol allows and the packet layout does not: a partial beat before
       the last, a null beat in the middle, a partial middle beat with a
       full last beat, a null byte inside a beat, a last beat that is not a
       run from byte 0, a null first byte and a null last beat. Each must
       raise ``EVT_MALFORMED`` by one, leave ``EVT_CRC`` alone, get no ACK
       and reach no slice. A packet per port in the allowed shape is then
       delivered and acknowledged
   * - ``top_backpressure``
     - Random backpressure on every AXI channel and both stream directions,
       with a memory latency of 60 to 100 cycles
   * - ``top_reset_global``
     - Global reset in mid-traffic. In the first cycle after it an APB read
       of ``ID`` and a PIO write (answered ``SLVERR`` by the disabled hub).
       The disabled hub must not acknowledge packets. The peers keep
       sending across the reset, are answered ``RESYNC`` and restart with a
       sync packet, and the hub starts a new incarnation
   * - ``top_soft_reset``
     - Slice 2 holds its B responses, is voted out by its memory write
       timeout, and is soft reset. ``SOFT_RESET`` and ``BUSY`` must stay set
       until the responses return. An access follows as soon as the
       completion is read and is answered ``SLVERR``
   * - ``top_force_clear``
     - As above, but the responses never return and ``FORCE_CLEAR``
       completes the soft reset
   * - ``top_mem_error``
     - Slice 1's memory answers one replicated write with ``SLVERR``. Slice 1
       is voted out (``EVT_MEM_ERROR``) and the inbound writes go on to the
       other two in one order
   * - ``top_acc_parity``
     - Peer 0's window is committed with inverted parity while its writes
       are in flight. Its packets are dropped without an ACK
       (``EVT_ACC_PARITY``) until the entry is read back, which must show
       the parity error, and committed again. The peers' retries then
       succeed, nothing is lost or duplicated, and peer 1 is not held up
   * - ``top_cfg_parity``
     - A limit register is written with ``TEST.CFG_PARITY_INJECT`` set. The
       hub must halt with ``HALT_CAUSE`` showing a fatal configuration parity
       error and ``EVT_PARITY_FATAL``, answer a PIO write ``SLVERR`` and
       acknowledge no packet
   * - ``top_cfg_parity_mask``
     - With the hub disabled, ``SKEW_LIMIT`` and then, after a reset,
       ``RETRY_LIMITS`` are written with ``TEST.CFG_PARITY_INJECT`` set.
       20 cycles after the halt, ``HALT_INFO`` and ``FIRST_ERR_INFO`` must
       hold the register's bit of the parity mask, ``HALT_CAUSE`` and
       ``FIRST_ERR`` code 22, and ``EVT_PARITY_FATAL`` one report (two are
       allowed for ``SKEW_LIMIT``, which the voter checks as well). The two
       runs must differ. The mask takes the registers in the order of
       *Configuration parity*, so ``SKEW_LIMIT`` is bit 3 and
       ``RETRY_LIMITS`` bit 8
   * - ``top_lag_timeout``
     - Slice 2 stalls past the skew limit while slices 0 and 1 agree. It is
       voted out and the op executes
   * - ``top_lag_within``
     - Slices 1 and 2 each lag by 80% of the skew limit once. No packet may
       leave before the last live slice has presented its op, and nobody is
       voted out
   * - ``top_back_to_back``
     - 240 short packets (1 to 16 bytes) from both peers, back to back with
       no idle cycle, each source alternating at random between the ports
   * - ``top_peer_reset``
     - Peer 0 loses its state in mid-traffic and restarts its own stream
       with a newer incarnation. Software resets the destination before the
       hub sends to it again, so the hub's next packet is a sync packet of
       the next incarnation
   * - ``top_tmr_diverge``
     - One random slice presents different data for one write. The majority
       copy leaves and the dissenter is voted out
   * - ``top_dmr_probation``
     - Two live slices miscompare and the dissenter has the probation bit.
       It is voted out and the hub runs on in simplex
   * - ``top_dmr_halt``
     - Two live slices miscompare with no probation bit. The hub halts and
       the op never leaves
   * - ``top_lone_write``
     - In TMR one slice issues an extra write while the other two are silent
       past the skew limit. The presenter is voted out and nothing is sent
   * - ``top_dmr_lone_presenter``, ``top_dmr_lone_absent``,
       ``top_dmr_lone_none``
     - A lone presenter in DMR with the probation bit on the presenter, on
       the absent slice, or on neither
   * - ``top_vote_absent_reason``, ``_dmr``, ``_agree``
     - One remote write with a skew limit of 100 cycles and one slice that
       presents nothing. In TMR, slices 0 and 1 differ with slice 1 on
       probation and simplex allowed: slice 2 must be voted out for skew and
       slice 1 for miscompare. In DMR with no probation bit the hub halts
       with ``EVT_SKEW_TIMEOUT`` and no ``EVT_MISCOMPARE``. In TMR with
       slices 0 and 1 agreeing, slice 2 goes for skew alone. The test reads
       the counters, the vote-out entries in the rings of the slices that
       stay live and ``FIRST_ERR``, whose code must be one of the events of
       the case
   * - ``top_sync_loss``
     - The peers drop the first sync packet after enable and again after a
       destination reset over ``DEST_CMD``. The hub must recover by retry,
       send nothing else to that destination until the sync packet is
       acknowledged, and never be answered ``RESYNC``
   * - ``top_dest_reset_outstanding``
     - The peer loses every copy of one ``WRITE``, and software resets the
       destination while it is unacknowledged. The packet must be failed and
       never sent again, and the next packet must be the sync packet of the
       next incarnation
   * - ``top_dest_fail_check``, ``_resync``
     - Peer 0 sends two reads, and port 0 holds ``tready`` low after the
       first beat of the first response, so the second response waits
       behind it. Software then resets node 0x20 and port 0 lets go 100
       cycles later. With ``+resync`` the peer answers the held response
       ``ACK RESYNC`` instead, and port 0 lets go 150 cycles after the ACK
       was taken. The first response may complete, and the second must
       never start. The failure-point check of *Checks* catches it if it
       does
   * - ``top_failover_late``
     - Peer 0 holds every copy that arrives on the bound port for 6,000
       cycles. The hub retries on that port up to its limit, fails over,
       and the copy on the other port is delivered. The late copies then
       arrive as duplicates and their ACKs are stale. With
       ``+exact_retry`` (``top_failover_retry_count``) ``EVT_RETRY`` must
       equal the number of resends seen on the wire
   * - ``top_link_stall``
     - The transmit channel of port 0 holds ``tready`` low for 5,000 cycles
       with a link stall limit of 2,000. The port must be marked down once
       and every packet delivered exactly once
   * - ``top_link_stall_queued``
     - Port 0 stalls while the hub owes peer 0 an ACK on it, and six writes
       to peer 0 are then voted. Once the port is marked down, the queued
       writes must start on port 1 in sequence order
   * - ``top_dest_down``
     - The peer loses every copy of two writes until the retries run out.
       The destination goes down, both packets fail, a later PIO read to it
       returns ``SLVERR`` to every slice without a ``READ_REQ`` on the wire,
       and after a destination reset the next writes are delivered
   * - ``top_read_errors``
     - Four PIO remote reads of 1, 2, 4 and 8 bytes. The peer answers one
       with the error flag, two normally, and one only after the PIO read
       timeout. The failed reads must return ``SLVERR`` to every slice and
       count ``EVT_PIO_READ_FAIL``, and the late answer must not reach a
       slice. ``top_read_rsp_length`` answers the second read with one byte
       too many, which must also fail. ``top_read_rsp_late_count`` also
       requires the late answer to be counted as ``EVT_RX_DROP``
   * - ``top_inbound_unsupported``
     - Peer 1 sends one ``INTERRUPT`` and peer 0 one ``READ_REQ`` among their
       writes. The ``INTERRUPT`` must leave exactly one ring entry in every
       slice, and the ``READ_REQ`` must be acknowledged and answered once
       with the slices' bytes
   * - ``top_dest_down_read``
     - The peer loses every copy of a ``READ_REQ`` until the retries run
       out. The pending PIO read must return ``SLVERR`` to every slice, and
       after a destination reset the next writes are delivered
   * - ``top_denied_ack_lost``
     - A peer writes a window that refuses it and drops the ``DENIED`` ACK.
       The retry must be denied again, and the peer's next incarnation must
       be accepted
   * - ``top_read_after_write``
     - An inbound write is followed by the value of a PIO remote read from
       the same peer, with slice 1's memory 400 cycles slow. Each slice must
       get its R only after its own B of that write

Remote read tests
-----------------

The remote read tests send ``READ_REQ`` packets from the peers into windows
with the read right and check every ``READ_RSP`` that the hub sends back.
They are in ``dv/top/tb_top_read_tests.svh`` and use the read scoreboard
``qtm_read_sb``.

The memory models log every read burst: its AR cycle, the bytes that each R
beat carried and the bytes that the memory held there when the beat was
taken. A memory model can have its own read latency, leave idle cycles after
every R beat, stall its R channel before a chosen beat of a chosen burst,
answer R beats with ``SLVERR``, and return wrong data for one burst, either
in every byte or in one byte of the first, the last or a middle beat.

.. list-table:: Read checks, made in every test
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - majority
     - Each ``READ_RSP`` payload must equal the bytes that at least two slices
       returned for one fetch of the request's range, and the bytes that
       their memories held at that time. One slice is enough when only one is
       live, and in the tests that expect the hub to fall to simplex. The
       fetch must lie between the request, or the first beat of the latest
       copy that started before this one, and the first beat of this copy. A
       copy held partway on a down port starts before the resend that
       overtakes it, so it is checked against the fetch before its own start.
   * - error responses
     - An error ``READ_RSP`` (error flag, length 0, no payload) is allowed
       only on a resend, and only when no two slices returned the same bytes
       in their latest fetch.
   * - header and order
     - The request's sequence number and tag are echoed, address bits
       [30:22] are zero, and a successful response has the request's length.
       With no failover in the test, the response leaves on the requester's
       bound port, and first copies to one requester leave in request order.
       A request gets one sequence number from the hub, however often it is
       resent.
   * - fetch shape
     - A fetch is split at 4 KB boundaries of the slice address and nowhere
       else. No slice has more than 32 reads outstanding.
   * - one inbound order
     - No AR is issued to a slice while one of its writes has no B, and no AW
       while one of its reads has not had its last R beat. Every live slice
       gets the same W and R bursts in the same order, and a slice that left
       holds a prefix of them.
   * - exactly once
     - Every acknowledged request reaches its requester exactly once. A
       request whose sender gives up after every retry is an error, unless
       the test spoiled every send of the packet the sender gave up on. A
       denied request gets no ``READ_RSP``.

.. list-table:: Remote read tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it does
   * - ``top_read_basic``, ``_seed2``, ``_dmr``, ``_simplex``
     - 48 reads from each peer of 1 to 512 bytes at any start, one in three
       across a 4 KB boundary, mixed with writes and a PIO program, in TMR,
       DMR and simplex (``+live=MASK``). Memory latency 40 to 70 cycles and
       30% backpressure on every slice memory channel and on both transmit
       channels. Nobody may be voted out and every request must be answered
   * - ``top_read_throughput``, ``_deep``, ``_short``, ``_128``
     - Both peers keep 12 reads of 512 bytes in flight (16 in ``_deep``,
       ``+window=N``), each peer bound to its own port, every slice memory
       at 200 cycles latency with no backpressure. After 60 responses per
       port the test counts the ``READ_RSP`` payload bytes of the next 1,000
       responses on each port and fails below 14.4 bytes per cycle. With 16
       per requester the two requesters fill the 32 slots, so the test also
       fails unless 32 reads are acknowledged and unanswered at one moment,
       and if any ``READ_REQ`` is refused (``EVT_NO_RESOURCE`` or
       ``EVT_RX_DROP``). ``_short`` and ``_128`` do the same with 64-byte
       and 128-byte reads (``+len=N``), for which no rate is specified, so
       they print the rate and check completion, order and the slots
   * - ``top_pio_latency_rsp_load``
     - 60 PIO writes and interrupts to both peers and the spare node while
       peer 0 keeps 12 reads of 512 bytes in flight, so port 0 is busy with
       responses and port 1 is idle. It fails above 12 cycles on port 1. On
       port 0 the limit follows *Limits* of the interface specification.
       The port does not show in which of the 12 cycles after the last W
       handshake the packet became ready, so the test takes the largest
       limit over those cycles: 12 cycles, 34 more if the port presented a
       beat in that cycle, and 34 for each response to the same node that
       started after it and before the packet. It also fails if more than
       two responses to the node started 12 cycles or more after the W
       handshake and before the packet, or if no packet waited behind one
   * - ``top_read_diverge`` and three variants
     - Slice 2 returns wrong data for one read of 200 bytes, as the reference
       (the fastest memory) or as another slice (the slowest), in every
       byte, the first word, the last word or a middle word
       (``+role``, ``+mode``). Slice 2 must be voted out and only the
       majority data may leave. ``EVT_MISCOMPARE`` and exactly one
       ``EVT_VOTE_OUT``, no halt
   * - ``top_read_lag_timeout``
     - The reference delivers each beat 1,500 cycles apart with a read
       timeout of 2,000, while the other slices wait ahead of it with
       ``RREADY`` low. Nobody may be timed out, and the waiting slices must
       be seen waiting. Then slice 2 stops its R channel while slices 0 and
       1 agree. Slice 2 alone is voted out (``EVT_MEM_TIMEOUT``) and every
       read is answered
   * - ``top_read_probation``, ``_reference``, ``_none``
     - DMR, slice 1 returns wrong data for one read. With slice 1 on
       probation as the other slice, it is voted out and the read released.
       With slice 1 on probation as the reference, it is voted out and the
       read fetched again from slice 0. Without a probation bit the hub must
       halt, the read must never be answered, and no slice may get a new
       burst from two cycles after the halt on
   * - ``top_reference_stall``
     - A slow reference as in ``top_read_lag_timeout``, then the reference
       stalls its R channel before beat 3 of a 320-byte read while the
       others, two cycles behind it, wait ahead. Only the reference may be
       timed out, no halt, and the slot is released by the promoted slice.
       The test fails if slice 0 did not return the slot's first beat first
   * - ``top_reference_promotion``
     - TMR with slice 1 on probation. The reference stalls mid-slot and is
       timed out, then slices 1 and 2 mismatch in the last word. Slice 1 is
       voted out and only slice 2's data may leave, released or fetched
       again. Exactly two ``EVT_VOTE_OUT``, no halt
   * - ``top_refetch_order``
     - A ``READ_REQ`` and then a ``WRITE`` to the same 96 bytes from one peer.
       Slice 0, the reference, returns corrupt data, so it is voted out and
       the slot is fetched again. The response must carry the written bytes
   * - ``top_replay_mismatch``, ``_tmr``
     - The peer loses the ACK of a ``READ_RSP``. The bytes are then written
       again and slice 1 returns different data on the replay. In DMR
       without probation the replay must be an error response, in TMR the
       new majority data. Both keep the sequence number and tag. No vote-out
       and no halt
   * - ``top_read_write_order``
     - Peer 0 writes 64 bytes and peer 1 reads them through a read-only
       window, the read queued 6 cycles before to 6 cycles after the write.
       Each response must hold either the old or the new bytes, both orders
       must occur, and every slice must see the same order. Then one peer
       reads before and after its own write, which must read old and new
       bytes
   * - ``top_read_lossy``, ``_seed2``
     - 40 reads and 13 writes from each peer with drops, corruption,
       duplicates and delays on both ports and in both directions, so that
       responses are replayed. No vote-out and no halt
   * - ``top_read_mem_error``
     - Slice 1 answers one R beat with ``SLVERR`` and is voted out
       (``EVT_MEM_ERROR``). The reads go on in DMR
   * - ``top_read_dest_down``
     - Peer 0 loses every response of the hub's while 8 of its reads are in
       flight, so the hub retries them until peer 0 goes down
       (``EVT_DEST_DOWN``). None of them may be delivered later. After
       software resets the destination, 40 more reads from each peer, more
       than the 32 slots, must all be answered, which fails if a failed
       response kept its slot
   * - ``top_read_denied``
     - Peer 0 reads through a window that grants it the write right only.
       The request must be answered ``DENIED`` with no ``READ_RSP`` and no
       read of any slice, and the peer's next incarnation must read normally

Deep reads, inbound faults and joins under load
-----------------------------------------------

These tests are in ``dv/top/tb_top_read2_tests.svh``. They load the read path
and the inbound path to their limits and raise a fault or a membership
change on top. The transmit sinks of the read tests here count idle beats
inside a packet instead of failing on them, because the stream protocol
allows them, and print the count.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it does
   * - ``top_read_deep_lossy``, ``_seed2``, ``_seed3``
     - 160 reads of 512 bytes per requester with 16 in flight each, while
       3% of the peers' packets are dropped and 3% duplicated, 3% of the
       hub's packets and of the peers' ACKs are lost, and every 300 to 900
       cycles the next ACK of the hub's to one peer is lost. A peer whose
       oldest packet is already being resent is skipped, because the lone
       ACK of each resend would otherwise be lost as well. Every read must
       be answered exactly once, no peer may give up and no destination may
       go down
   * - ``top_read_slots_full``
     - Every slice holds its R channel while each peer sends 16 reads of 512
       bytes. All 32 must be acknowledged. Six writes of 17 to 512 bytes from
       each peer then need a slot. None may be acknowledged while the slots
       are held, and refused copies must be counted. Once the R channels
       resume, every read and write must complete exactly once
   * - ``top_read_open_writes``, ``_short``
     - Both peers keep 16 reads of 512 bytes in flight, so that the reads
       can fill the 32 slots, and each sends an inbound write every 200
       cycles on the same stream, below the range that the reads cover.
       Slice memory answers in 200 cycles. In ``top_read_open_writes`` the
       writes are 17 to 512 bytes and need a slot. In ``_short`` they are 1
       to 16 bytes and slice 2 returns its B after 400 cycles. Over 8,000
       cycles after a warm-up of 2,000 the test prints the ``READ_RSP``
       payload rate of each port, the rate at which the writes reach slice
       0, the range of reads open and the copies refused at acceptance
       (``EVT_NO_RESOURCE``) and at the receivers (``EVT_RX_DROP``). Every
       read and write must complete once, the three memories must match and
       no peer may give up. No rate is specified for this mix, so the test
       does not fail on the figures
   * - ``top_read_voteout_bank``, ``_software``, ``_seed3``,
       ``top_read_promote_bank``, ``_software``, ``_seed3``
     - Reads of 33 to 512 bytes and writes of 17 to 512 bytes from both peers
       keep the buffer banks busy, with slices 1 and 2 leaving an idle cycle
       after every R beat so that slice 0 stays the reference. In the middle
       of a burst slice 1 (``voteout``) or slice 0, the reference
       (``promote``), is voted out by an R beat answered ``SLVERR`` or by
       software. The hub must not halt, exactly one ``EVT_VOTE_OUT`` is
       counted and every read is answered from the remaining slices. The
       bank wait itself cannot be seen at the ports, so the rows run at
       several seeds
   * - ``top_ring_stream_events``, ``_seed2``
     - Both peers send 8-byte writes back to back with no idle beat, so
       that acceptance takes about one packet a cycle (the test fails below
       0.8). A software vote-out, an ``INTERRUPT`` from a third node into a
       window stored with bad parity and a rendezvous round raise inserted
       entries. In slice 0's write log no more than three packets whose last
       beat reached the hub more than 12 cycles after the event may precede
       its entry (27 for the rendezvous-done entry, behind the eight
       reflection ops). No overflow entry may appear
   * - ``top_join_replay``
     - A read's first ``READ_RSP`` loses its ACK, and slice 2's joining bit is
       set from 4 cycles before to 11 cycles after the hub's ACK timeout runs
       out, one round each, so that the join starts while the response is
       fetched again. The join must start, the joining slice must get no read
       and the response must carry the live slices' data. Software drops the
       joining slice and resets it between rounds
   * - ``top_join_stall_rate``
     - Slice 2 joins under steady writes of 64 to 512 bytes from both peers
       and then holds its B responses. It must be dropped within the memory
       write timeout (3,000 cycles). Slice 0 must never go longer than the
       write timeout plus the peers' ACK timeout and 500 cycles without a
       write, its rate
       after the drop must reach 80% of the rate before, and nothing may be
       lost. The test prints the three rates

The cover group ``cg_read`` of the read scoreboard counts responses by
length (1, 2 to 31, 32, 33 to 511, 512), word-aligned start, 4 KB crossing,
port, error flag and resend, with length crossed with alignment and with
port.

Random and liveness tests
-------------------------

``top_random`` runs every feature of this release at once on one long
program, and checks it with the three invariants above. Three slices replay
20,000 ops of every kind (remote writes, interrupts and reads, hub register
accesses, invalid accesses) with random skew and stalls, while both peers
send 1,200 inbound writes each of 1 to 512 bytes, half of them across a 4 KB
boundary. Both peers drop, corrupt, duplicate and delay 1% of their packets
and lose 1% of the hub's packets and ACKs, 20% of their packets go to the
other port, and both directions of both ports see backpressure. Six slices
lag within the skew limit. One slice diverges on a remote write and is voted
out for the miscompare, and another lags past the skew limit and is voted out
for skew. The seed picks the two slices and which leaves first, and the
slice that leaves second has its probation bit set, so the hub ends in
simplex without halting. The test prints the op, packet and inbound write
counts and the cycles taken, and requires exactly two ``EVT_VOTE_OUT``, one
``EVT_MISCOMPARE``, one ``EVT_SKEW_TIMEOUT`` and no ``EVT_DEST_DOWN``. A peer
may give up on the hub only as described in `Transmitter tests`_, where the
seeds 3 to 10 are listed.

Three more features are switched on by plusargs, and none draws a random
number while it is off, so a seed without them runs the same stimulus as
before they were added.

Inbound remote reads
   Each inbound write brings a ``READ_REQ`` from the same peer into its own
   window with the given chance, of 1 to 512 bytes and crossing a 4 KB boundary
   half of the time. The read scoreboard checks every ``READ_RSP`` against the
   slices' fetches, and the test waits until every read is answered. A response
   needs two agreeing slices while at least two are live and one in simplex.

Inbound interrupts
   Each inbound write brings an ``INTERRUPT`` of 1 to 8 bytes with the given
   chance. The hub is brought up with a ring of 4,096 entries, which never
   fills. At the end every slice that stayed live must hold the same ring, and
   a slice that was voted out a prefix of it. Each peer's ``INTERRUPT`` entries
   must appear exactly once, in its send order, with their payload, length and
   window. Every other entry must be a vote-out hub event or a rendezvous-done
   entry, the indices must count up from zero, and ``EVT_RING_OVERFLOW`` must
   stay at zero. The ring entries are taken from each slice's write log, so
   an entry that the ring overwrote after the consumer moved is checked too.

Rendezvous rounds
   Rounds of four full-word writes to ``RENDEZVOUS`` replace program ops at
   evenly spaced places, and each slice writes its own words. The program's
   other rendezvous accesses become scratch accesses, so every round that
   completes is a planned one. Every reflection block in a slice's memory log
   must carry the next round number, a live mask that holds that slice, the
   words each slice in that mask wrote for the round, and zeros elsewhere. The
   slices that stay live must see every round, and the last rendezvous-done
   entry must carry the last round's number.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Knob
     - Effect
   * - ``+random_ops=N``
     - program length (20,000)
   * - ``+random_writes=N``
     - inbound writes per peer (1,200)
   * - ``+fault_percent=N``
     - rate of each fault kind on the fabric (1)
   * - ``+lags_within=N``
     - lags within the skew limit (6)
   * - ``+no_diverge``, ``+no_lag_out``
     - leave out a vote-out
   * - ``+inbound_reads=N``
     - percent of inbound writes followed by a ``READ_REQ`` (0)
   * - ``+interrupts=N``
     - percent of inbound writes followed by an ``INTERRUPT`` (0)
   * - ``+rendezvous=N``
     - rendezvous rounds per 1,000 program ops (0)
   * - ``+joins``
     - the first slice to leave joins again, see below
   * - ``+corners``
     - an access-table parity error and a late failover at random times
   * - ``+ring_size=N``
     - a ring of *N* entries, which fills
   * - ``+dmr_halt``
     - no probation bit, so the second vote-out halts the hub
   * - ``+halt_last``
     - with ``+joins``, the vote-outs come before the joins and the run ends
       in a DMR miscompare without a probation bit, see below

``top_random`` is listed at seeds 1 to 4, and ``top_random_noreads_seed4``
leaves out the PIO remote reads (``+read_weight=0``). ``top_random_short``
runs 2,000 ops and ``top_random_brief`` 600. The new features run at these
rates:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Reads (%)
     - INTERRUPTs (%)
     - Rounds per 1,000 ops
   * - ``top_random_seed1`` to ``_seed4``
     - 5
     - 4
     - 1
   * - ``top_random_short``
     - 6
     - 8
     - 2
   * - ``top_random_brief``
     - 10
     - 10
     - 5
   * - ``top_random_noreads_seed4``
     - 0
     - 0
     - 0

``top_random_noreads_seed4`` runs without them because it fails without
them too (see the known issues).

Four more knobs add the membership changes and the corner cases of the
requirements. None draws a random number while it is off.

Joins (``+joins``)
   Two join commits replace program ops between the two vote-outs, each
   behind a ``SCRATCH`` read. The live slices wait before each commit, and
   the testbench starts a join only once that read has returned to each of
   them, so every earlier op has executed and no op runs while the join
   starts. After the commit without a marker they also wait until the join
   has failed. The reference model places each join between two ops, as
   described in `Reference model of the random test`_, and the program's own ``JOIN`` and
   ``HUB_ID`` accesses stay in it. At each join start the live mask in
   ``STATUS`` must be the model's. Once the first slice has left, its link
   controller stops and its port is soft reset. It then joins three times.
   The first join stalls on a replicated write (the slice's memory holds its
   B) and must be dropped by the memory write timeout, which is 4,000
   cycles here. The second join is committed by the live slices but gets no
   marker, so it must fail after the skew limit. The third succeeds. The
   testbench copies the survivor's memory once the join has started, then
   the live slices commit and the joining slice writes its marker and runs
   the rest of the program. At the end the joined slice must hold exactly the
   survivor's memory and stay live, and ``EVT_VOTE_OUT`` must count the two
   dropped joins as well. Its own responses are checked against the
   survivor's, but the inbound order checks leave it out, because it missed
   the writes while it was out.

Corner cases (``+corners``)
   At a random op in the first third, one peer's window is committed with
   bad parity while that peer sends writes, and repaired once
   ``EVT_ACC_PARITY`` counts. At a random op in the middle half, one peer
   holds every copy that reaches it on its bound port for two ACK timeouts
   more than the same-port retries take, so the hub fails over and the
   retry on the other port is delivered. The late copies then arrive as
   duplicates. ``EVT_ACC_PARITY``, ``EVT_FAILOVER`` and ``EVT_STALE_ACK``
   must count, and the ring may hold access-table parity events. Responses
   may leave on the other port after the failover.

Ring filling (``+ring_size=N``)
   The program's consumer writes write values that the hub must ignore until
   the testbench has seen the first overflow entry, which must therefore
   take the last place of the ring. After that they consume entries, and the
   ring can fill again. ``EVT_RING_OVERFLOW`` must count. The ``INTERRUPT``
   entries must appear in each peer's send order, with the dropped ones
   left out, and the rendezvous-done entries are checked only for their
   order, because a full ring holds them back.

Halt (``+dmr_halt``)
   The second slice to leave has no probation bit, so its miscompare or
   skew timeout in DMR halts the hub. The peers stop at the halt, the test
   checks ``EVT_HALT`` and the responses and ends without the completion
   checks.

Whole story (``+halt_last``)
   Every corner case of the requirements in one run, each at a random op.
   One slice lags past the skew limit in the first quarter of the program
   while the other two agree. A second slice, the only one with a probation
   bit, then writes other data than the third in DMR and is voted out, which
   leaves the hub in simplex. The first slice joins three times as described
   above, with both commits placed between that miscompare and the last
   tenth of the program. The parity error comes in the first quarter. The
   bad entry is staged first and committed once the first beat of a
   ``WRITE`` of 256 bytes or more from that peer has been taken, and that
   write must still be on its receive channel when the commit has been
   taken. The late failover comes before the last tenth. Every slice is then held before a
   write at 85% to 90% of the program, the peers stop sending, and once the
   traffic has settled the joined slice must hold the survivor's memory, the
   ring must be full and alike on both live slices, and every rendezvous
   round before the hold must have been reflected. The slices are released,
   and one of the two live slices writes other data on that write. With no
   probation bit the hub must halt there. The test then requires four
   ``EVT_VOTE_OUT`` (skew, miscompare, the dropped and the failed join), at
   least two ``EVT_MISCOMPARE``, and ``EVT_SKEW_TIMEOUT``,
   ``EVT_MEM_TIMEOUT``, ``EVT_ACC_PARITY``, ``EVT_FAILOVER`` and
   ``EVT_STALE_ACK``, and ``HALT_CAUSE`` must name membership. The reference
   model takes the joined slice back as live after the successful commit.

The other two corner cases of the requirements, a slice that lags past the
skew limit while the other two agree and a two-slice miscompare with a
probation bit, are the two vote-outs of every seed. Without ``+halt_last``
the first slice is back before the second vote-out, which then finds three
live slices, so only the seeds without joins cover the probation case. In
``top_random_long_seed15`` the halt can come before the late failover is
due, and the failover then never happens. Every run ends with a seed summary
of the cycles taken and the event counts behind each case. The long seeds
run 3,000 ops, 100,000 to 200,000 cycles each:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Knobs
   * - ``top_random_long_seed11``, ``_seed12``
     - joins, corners
   * - ``top_random_long_seed13``
     - joins, corners, a ring of 16 entries
   * - ``top_random_long_seed14``
     - corners, a ring of 32 entries
   * - ``top_random_long_seed15``
     - corners, halt
   * - ``top_random_long_seed16``
     - joins, a ring of 16 entries
   * - ``top_random_story_seed21`` to ``_seed28``
     - joins, corners, a ring of 16 entries, halt_last, 5% inbound reads,
       10% ``INTERRUPT``, 2 rendezvous rounds per 1,000 ops

The eight story seeds ran 147,637 to 170,176 cycles each to the halt and
took 56 to 101 seconds each in the simulator, measured with ``QTM_JOBS=2
python3 dv/run_tests.py`` (the runner behind ``make test``) on a shared,
loaded machine. For comparison, ``top_random_seed1`` and
``top_random_lossy_seed3`` ran 830,320 and 827,430 cycles in 147 and 153
seconds the same way, with neither joins nor the corner cases.

``top_read_fast_answer`` is a directed companion: 400 PIO remote reads that
the peers answer at once, with no gaps on the receive channels and, with
``+busy``, short inbound writes from both peers at the same time. No read may
fail and no ``READ_RSP`` may be counted as ``EVT_RX_DROP``.
``top_read_during_retry`` sends its PIO remote reads to one peer while the
other peer loses the hub's packets for 10 to 60 cycles every 1,000 to 2,500
cycles, so that the other transmitter resends in bursts. Again no read may
fail, no ``READ_RSP`` may be dropped, and no destination may go down.

The liveness tests stall the transmit channels and check that every packet is
delivered or failed, in order, and never sent after it was failed.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it does
   * - ``top_both_links_stall``, ``_lose_sync``
     - Writes to both peers and a PIO remote read are in flight when both
       transmit channels are held for 40,000 cycles, with the peers losing
       everything from then on. The peers start to lose packets when slice 0
       reaches op 12 (``_lose_sync``: once the first packet to peer 0 has
       started, so that peer 1 never acknowledges its sync packet). The
       links are held once the ``READ_REQ`` has left, and the test fails if
       the read is answered first. The read must return ``SLVERR`` to every
       slice within the PIO read timeout of its last AR (plus 64 cycles).
       Once the links resume, every voted packet must be either delivered
       once or failed, counted by ``EVT_DEST_DOWN``, with one
       ``EVT_PIO_READ_FAIL`` and two ``EVT_LINK_STALL``
   * - ``top_rebind_stall_order``
     - One retry on the bound port. The peer loses every copy for 700
       cycles, then port 0 is held for 3,000 cycles, below the link stall
       limit, while writes to the peer keep coming. The timed-out packets
       rebind the destination to port 1. New packets must still start in
       sequence order, and every packet must be delivered exactly once. Run
       at seeds 1 and 2
   * - ``top_handoff_dest_reset``
     - The peer loses four packets, port 0 is then held for good, their
       retries stall there until the port goes down, and port 1 is held
       short of its own limit so that the retries wait for it. The
       destination is then reset. From the cycle in which the command has
       been taken, no packet of the old incarnation may start on either
       port. ``EVT_DEST_DOWN`` must count each of the four lost packets once.
       A lost packet whose first beat was valid on a port when the command
       was taken may reach the peer once, and each that does must be matched
       by a stale ACK. No other lost packet may reach the peer. The test can
       only see the command taken when it reads ``DEST_CMD.BUSY`` clear (or
       ``EVT_DEST_DOWN`` counted), a few cycles after the hub took it, so a
       packet that started in those cycles is not caught.
       ``top_handoff_dest_down`` takes the destination down with an ``ACK
       RESYNC`` instead, and resets it afterwards
   * - ``top_port_return``
     - Port 0 is held past the link stall limit with traffic on it and then
       recovers. ``PORT_CMD`` must read port 0 down, and after software
       writes its return bit, up. Software binds the peer to port 0 again,
       and every packet first sent to it from then on must leave on port 0.
       Port 0 is then held for good: it goes down again, and a return
       written while it still stalls must take it down once more after the
       limit (``EVT_LINK_STALL`` reaches 3). The ACK timeout is longer than
       the stall limit, so no packet times out while the port stalls
   * - ``top_ack_timer_backpressure``
     - 400 writes to both peers, 3% of the hub's packets lost. Every 150 to
       500 cycles one port is held, either before a packet or right after
       its first beat, for up to 1,000 cycles. Every resend must start at
       least the ACK timeout (600 cycles) after the last beat of the copy
       before it. The test fails if no packet was resent or none was held
       past the ACK timeout

Reference model of the random test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model walks the program once before the run. It keeps the
live mask and the joining mask at every op. A join that the test starts
takes effect before the op it is placed at, and the first voted write to
``JOIN`` after it commits it. With the marker the slice is live from the
next op on, and without it the join fails and the slice stays out. A
join dropped by the write timeout changes no op. A ``HUB_ID`` read
returns the live mask at its op, after any vote-out that the op itself
causes. A ``HUB_ID`` write is answered ``OKAY`` to every live slice and
changes nothing, as *Hub registers for slices* in the interface
specification gives, so later ``HUB_ID`` reads are checked against the
unchanged value.

The program drives the ring as software does. Half of the program's
``RING_CONSUMER`` reads read ``RING_PRODUCER`` instead, and each
``RING_CONSUMER`` write writes the producer value of the last
``RING_PRODUCER`` read ahead of it, or, one write in four, a value 0x4000
to 0x7FFF beyond it. The first slice to present the write fixes its
value, taken from the answer the hub gave to that read, and the other
slices present the same. The producer index depends on when the peers'
``INTERRUPT`` packets arrive, so the model does not predict it. It takes
the value the hub returned and requires that every slice read the same
value, that the values never decrease in op order and are never behind
the consumer index, and that each slice got its value only after the B of
its own ring entries below it. A consumer write up to a producer value
read earlier must take effect and one 0x4000 or more beyond must be
ignored. A ``RING_CONSUMER`` read must return the consumer index at its
op.

While the run goes on, ``irq_o[s]`` must be low once slice *s* has no
entry with its B beyond the lowest consumer index the hub can have, which
is known once a later read has returned to a slice. It may stay high for
two cycles more. No ring entry may be placed more than *N* - 2 entries
beyond the highest consumer index that a slice had presented by then
(*N* - 1 for an overflow entry). Once the traffic has settled, at the end
or at the hold of ``+halt_last``, ``irq_o`` must be high exactly for the
live slices with entries beyond the consumer index, counting for each slice
the entries that the hub wrote to it.

Transmitter tests
-----------------

These tests are in ``dv/top/tb_top_tx_tests.svh``. They check resend order,
exactly-once delivery across ports and replays, and the PIO latency limits of
*Limits* on the port that stays live while the other port's packets move over.
Every test also checks the three invariants above.

The peer model keeps a log of every packet start from the hub, first copies
and resends, and of the cycle in which each of its ``ACK OK`` reached the hub.
A test can turn on the resend order check, under which a resend must not
overtake an older packet to the same node that is still unacknowledged and
was last sent before the resend's previous copy. A test can also make the
peer lose given copies of the hub's packets, or its ACKs of them, by sequence
number.

The PIO latency tests measure each PIO write from the W handshake of the last
live slice (or its AW, if later) to the first beat of its packet, with
``tready`` high on the measured port. The limit is 12 cycles if the port
presented nothing from the handshake until the packet could have started, and
12 cycles plus 34 beats otherwise (the packet in progress and one ACK).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it does
   * - ``top_resend_order``, ``_seed2``
     - Six bursts of 24 writes to each peer on its own port, the first three
       back to back and the last three spread over several ACK timeouts with
       either port held now and then for up to 1,200 cycles. The peers lose
       the k-th packet, its ACK, or two copies of one packet, an ACK and
       another packet of one burst, at a random k. In the last burst each
       peer holds every copy on the bound port until the hub has failed over,
       then lets the held copies arrive late as duplicates. The peers' own
       writes are dropped, corrupted, duplicated and delayed. The resend order
       check is on, every packet must arrive once and in order, and
       ``EVT_FAILOVER`` must reach two with no ``EVT_DEST_DOWN``
   * - ``top_link_stall_pio_reads``, ``_seed2`` to ``_seed4``
     - Peer 0 keeps twelve 512-byte reads in flight when port 0 is held for
       good past the link stall limit (1,500), so its responses and credits
       move to port 1. 80 PIO writes to peer 1 on port 1 are measured against
       the limits, and at least one must meet a busy port
   * - ``top_link_stall_rsp_resume``, ``_seed2`` to ``_seed4``
     - Peer 0 keeps eight 512-byte reads in flight, and port 0 is held after
       the first beat of its next ``READ_RSP``, past the link stall limit, so
       the response is fetched again and sent on port 1. Once every read has
       been answered the link is let go, and the rest of the first copy must
       arrive on port 0 as one duplicate. Each copy must carry the data of a
       majority fetch that completed before its own first beat
   * - ``top_failover_pio_latency``, ``_stall``
     - Two of every three PIO writes go to peer 0 and one to peer 1. Peer 0's
       copies are lost for 1,300 cycles until the hub fails it over to port 1
       (``_stall``: port 0 is held for 5,000 cycles past the link stall
       limit). The writes to peer 1 are measured while port 1 also carries
       peer 0's packets. Each write to peer 1 is issued with no pause right
       behind one to peer 0, so that once peer 0 is on port 1 the older
       packet is on port 1 within 12 cycles of the write's W handshake. The
       test fails if no write to peer 1 met a busy port.
       In ``_stall`` peer 1 also sends a short write every
       8 cycles from the stall on, so that the hub's ACKs keep port 1 busy
       and writes to peer 1 meet a busy port
   * - ``top_ack_burst_pio_latency``
     - Peer 1 keeps six 512-byte reads in flight on port 1. 200 PIO writes go
       to the spare node, rebound to port 1, and are measured. The slices
       hold each write until a response starts on port 1, then issue it, and
       peer 1 sends three one-byte writes at the same time, so that the PIO
       packet and three ACKs wait behind that response.
       From 12 cycles after its W handshake a PIO packet is waiting, and at
       most one ACK may start ahead of it from then on. The test prints how
       many ACKs started between each PIO packet and the packet before it,
       and fails if no PIO packet that waited was followed at once by two or
       more ACKs, that is, passed a boundary with ACKs queued
   * - ``top_late_ack_replay``
     - Peer 0's ``READ_RSP`` is held until the repeated fetch shows at the
       slices' memory, then let through 0, 60, 150 and 250 cycles later, so
       that its ``ACK OK`` arrives during the fetch. No copy may start after
       the ACK reached the hub, and ``EVT_STALE_ACK`` may count only ACKs of
       copies already sent
   * - ``top_rsp_rebind_order``, ``top_rsp_rebind_port``
     - Eight rounds of three 512-byte reads from peer 0 with a slow memory.
       When the first response starts, software rebinds peer 0 to the other
       port. In ``_order`` a PIO write to peer 0 is voted just after, and
       peer 0 must drop nothing as out of window, with no ``EVT_RETRY``. In
       ``_port`` (seeds 1 to 4) every response that starts more than 12
       cycles after ``BUSY`` of ``DEST_CMD`` clears must leave on the new
       port, unless the old port's notice waited for a request in its queue
       register, which the test reads from the destination table and prints
   * - ``top_rebind_wait``
     - Writes alternate between peers 0 and 1 on their own ports. Peer 0
       holds the copies that reach it on port 0 for 400 cycles, and while
       they are held software rebinds it to port 1. Peer 0 must drop nothing
       as out of window, with no ``EVT_RETRY``. Every write to peer 1 after
       the rebind must meet the PIO latency of *Limits*. It is in
       ``dv/top/tb_top_order_tests.svh``
   * - ``top_stall_partial_order``, ``_down``
     - Peer 0 loses the first two copies of one write, then port 0 stalls
       after the first beat of its next packet. The write's next timeout
       fails peer 0 over to port 1 (``_down``: only the first copy is lost,
       and the link stall limit takes port 0 down). No later packet may start
       on port 1 before the stuck packet, and every packet must arrive within
       60,000 cycles while the link is still held
   * - ``top_retry_dest_reset``
     - Peer 1 loses four writes. Just before their timeout port 1 is held with
       an ACK presented, so the retries wait behind it, and software resets
       the destination. No packet of the old incarnation may start after the
       command has been taken
   * - ``top_dest_reset_rsp_rebound``, ``top_dest_reset_rsp_rebound2``
     - Every slice memory answers 300 to 310 cycles after the AR handshake,
       and the registers keep their reset values but ``LINK_STALL_LIMIT``
       (0x20000). Peer 0 sends one 512-byte read (``2``: two) 60 cycles
       after a read from peer 1, and software rebinds peer 0 to port 1 as
       soon as its reads are acknowledged. Port 1's link then holds
       ``tready`` low, so peer 1's response waits there with its first beat
       valid and peer 0's responses wait in the hub behind it. After 1,500
       cycles software resets peer 0, and the link moves again 20 cycles
       after ``BUSY`` of ``DEST_CMD`` clears. The test fails if that case is
       not reached, if a packet to peer 0 of the old incarnation starts on
       either port after ``BUSY`` cleared, or if peer 1's response does not
       arrive once. ``EVT_DEST_DOWN`` must count one per read of peer 0, with
       no ``EVT_STALE_ACK``, ``EVT_RETRY`` or ``EVT_LINK_STALL``. A new read
       from peer 0 must then be answered on port 1 by the sync packet of the
       next incarnation. The tests are in
       ``dv/top/tb_top_dest_fail_peer_tests.svh``
   * - ``top_dest_down_rsp_rebound``, ``_resync``
     - The same case, with a PIO write to peer 0 sent ahead of the reads and
       its ACK held by the peer. Instead of the software reset, peer 0
       answers the write ``ACK DENIED`` (``_resync``: ``ACK RESYNC``), and
       the failure is taken at the first read of ``EVT_DEST_DOWN`` that is
       not zero. ``EVT_DEST_DOWN`` must count the write and the read.
       Software resets peer 0 once the link has moved, before the new read
   * - ``top_dest_reset_rsp_held``, ``_held2``, ``top_dest_down_rsp_held``
     - Peer 0 and the spare node are both bound to port 0. Every slice memory
       answers 300 to 310 cycles after the AR handshake, and the limits keep
       their reset values but for a link stall limit of 0x20000. Peer 0 reads
       16 bytes, the spare node takes a PIO write, and peer 0 then sends a
       512-byte ``READ_REQ`` on port 1. From the cycle after its ``ACK OK``,
       port 0 holds ``tready`` low with the next PIO write to the spare node
       presented, so the response waits behind it. 1,500 cycles later
       software resets peer 0 with ``DEST_CMD``, and port 0 is released 20
       cycles after ``BUSY`` reads clear. In ``_held2`` a second 512-byte
       read from peer 0 is in its fetch at the reset. In
       ``top_dest_down_rsp_held`` peer 0 instead answers ``DENIED`` to a PIO
       write that it took before the stall and has not acknowledged, and
       port 0 is released 50 cycles after the hub took that ACK. The test
       fails unless the response was fetched by every slice and not started
       when the destination failed, with the held write on port 0. No packet
       to peer 0 of the old incarnation may start after the failure, the
       held write must arrive, and a new read from peer 0 must be answered
       once, with a sync packet of sequence 0 in the next incarnation on
       port 0. ``EVT_DEST_DOWN`` must rise by one for every response that
       peer 0 never got and, after the ``DENIED``, for the write, and
       ``EVT_STALE_ACK`` must stay at zero. A response still in its fetch at
       the reset reaches the destination table after it, so *Destination down*
       sends it in the new incarnation, and ``_held2`` accepts it failed or sent
       that way, prints which, and requires the count to match.
       The tests are in ``dv/top/tb_top_dest_fail_tests.svh`` and check the
       transmit channels themselves, apart from the scoreboard
   * - ``top_dest_fail_states`` (seeds 1 to 3, the last two in the soak)
     - Sixteen phases in random order, each on peer 0 or 1. In each phase
       the node's port is held with ``tready`` low from a packet boundary
       until a packet waits on it (an ``ACK``, or a ``READ_RSP`` to the node),
       and packets to the node are queued behind it: up to four fetched
       ``READ_RSP`` packets, one more still being fetched with every slice's
       R channel held, a PIO ``WRITE``, ``INTERRUPT`` and ``READ_REQ``, the
       resend of a ``WRITE`` or of a ``READ_RSP`` whose ACK the peer held, or
       packets that moved to the other port, held as well, when software
       rebound the node. The node then fails by a ``DEST_CMD`` reset, by an
       ``ACK DENIED`` or ``ACK RESYNC`` for a packet whose ACK the peer held,
       or by its retries (``ACK_TIMEOUT`` 2,000 and both retry limits 1,
       with every packet lost). Once the node has failed over, a new
       packet to it waits in the destination table while the old port's
       transmitter holds the lost write, so in two retry phases the
       responses and PIO packets wait there. In the third, three lost
       packets are resent on the new port, which is held from the last beat
       of the first, so that the third resend waits behind the second. The
       failure is taken as the cycle in which an APB read sees
       ``BUSY`` of ``DEST_CMD`` clear, 50 cycles after the hub took the ACK
       (the specification gives no latency for it), or 50 cycles after the
       latest run-out of the last copy's timeout. The ports are let go 150
       cycles later. No packet to the node may start after the failure with
       the old incarnation, and none may start while the node is down. A
       response that had started by the failure must not start again in the
       next incarnation. A read whose response had not started by the failure
       is accepted either way: failed, so that its response never starts, or
       answered exactly once in the next incarnation after ``BUSY`` of the
       reset clears, with the sync flag if it is the first packet there.
       The test prints for each phase how many such reads went each way, and
       tells the read scoreboard which of them failed only once the phase has
       settled, so that a later delivery of one is an error.
       ``EVT_DEST_DOWN`` must rise by the number of packets the phase put in
       the hub less the reads answered in the next incarnation,
       ``EVT_PIO_READ_FAIL`` by one for the PIO read, which every slice must
       get as ``SLVERR``, and the interrupt ring must gain one
       destination-down entry unless software reset the node. Every packet
       that waits on a held port when it is let go must end there. After the
       reset the next PIO write and ``READ_REQ`` must complete in the new
       incarnation. From a rebind or failover until the node is bound home
       again and its traffic has settled, the read scoreboard checks neither
       the port nor the order of read responses, because a response sent in
       the next incarnation before the rebind home leaves on the port the
       node is bound to then. At the end 32 reads must be open at once with
       every R channel held. ``+sweep_phase=NAME`` runs only the phases whose
       names begin with NAME. The test is in
       ``dv/top/tb_top_dest_fail_sweep_tests.svh``
   * - ``top_random_lossy_seed3`` to ``_seed10``
     - ``top_random`` at eight more seeds with its default faults (1% drop,
       corruption, duplication and delay of the peers' packets on both ports,
       1% of the hub's packets and ACKs lost), PIO and inbound reads,
       interrupts and rendezvous rounds. Each seed took 160 to 260 seconds
       with ``python3 dv/run_tests.py`` on a shared, heavily loaded machine

A peer gives up on the hub when the oldest of its packets has been sent as
often as its limit allows. The peer counts, for each packet, the sends that
the test spoiled: the copy was dropped, corrupted or delayed, the hub's ACK
of it was dropped, or it went out behind an older packet whose latest copy was
spoiled, so that the hub had to drop it as out of window. A give-up is
allowed only when every send of the packet was spoiled, and the test fails
otherwise. When every send of a packet was lost outright, the peer must have
given up on it. ``top_random``, ``top_resend_order`` and
``top_ack_burst_pio_latency`` apply this rule.

The transmitter unit testbench (``dv/unit/fabric_tx``) has tests for
rebinds and stalls that the top level cannot time. In ``fabric_tx_read_rebind_wait`` a
write to a node bound to port 0 loses three copies, and a response to the
same node is held at port 0's table input until the write's next timeout has
failed the node over to port 1. The response must then be sent on port 1
only. In ``fabric_tx_read_stall_fetch`` port 0 stalls with a response to one
node scheduled, so that the response is fetched again for port 1 once the
link stall limit marks port 0 down, and the fetch is answered after 400
cycles. A write to another node queued on port 0 during the fetch must leave
on port 1 within 100 cycles. With ``+own`` a write to the response's node is
queued first and must not leave before the fetch is answered, and must not
reach port 1 ahead of the response. In ``fabric_tx_read_stall_behind`` a
second response and then a write to the same node are queued on port 0
while the first response is fetched again, and all three must arrive on
port 1 in sequence order. In ``fabric_tx_read_rebind_live`` three 512-byte
responses to one node go to port 0, and software rebinds the node to port 1
when the first one starts. The second has its slot read begun and the third
waits in the response register. No response to the node may start on port
0 more than 12 cycles after the command is taken, the other two must leave
on port 1 in order, and no packet may be sent again. The last two tests and
the ``+own`` test run at four seeds each. In
``fabric_tx_rebind_register`` writes to another node fill port 0's new packet
registers behind a stalled link, a write to node 2a waits in port 0's queue
register of the destination table, and 2a is rebound to port 1. The next
write to 2a must not arrive ahead of it. In ``fabric_tx_hold_reset`` a write
to 2a waits in the destination table after a rebind while the old port's
ACKs are held, and software resets 2a. The waiting write must be failed and
counted, and must not leave in the new incarnation. In
``fabric_tx_read_reset_waiting`` a write to 7c has its first beat valid on
a stalled port 0, two 512-byte responses to 7a of port 0's table wait
behind it, one with its slot read begun and one in the response register,
and software resets 7a. Then 7b is rebound to port 0, a response of port
1's table to 7b waits in port 0's response register behind a response to
7e, and software resets 7b. Once the link resumes, no packet of either
node's old incarnation may arrive, the two and the one responses must be
counted as failed, and every slot must be freed. In
``fabric_tx_read_reset_stalled`` port 0 stalls once a 64-byte response of
port 1's table to 7b is in its CRC stages behind a 512-byte response, two
responses to 7a of port 0's table wait with their slot read begun and in the
response register, and writes to 7e fill port 0 until one waits in its queue
register of the destination table. Software then resets 7b and 7a, and the
second command must be taken within 20 cycles while the write still waits.
Then a response of port 1's table to 7b waits with its slot read begun on
port 0 when 7b is reset again. Last, 74 is reset 40 times at a random point
of a stream of six responses to it on a running link. No first beat of a
node's old incarnation may become valid on either port after the first
cycle in which ``BUSY`` would read 0, the cycle after the destination table
takes the command. Every response must be delivered or counted as failed,
and every slot must be freed. The test prints how many cycles after that
cycle the latest old first beat of 74 became valid, and in how many rounds
it was exactly that cycle.

In ``fabric_tx_reset_register`` writes to 2e fill port 0 behind a held link
until a write to 2a waits in port 0's queue register of the destination
table, and software resets 2a. In ``fabric_tx_reset_register_read``
(``+read``) the waiting request is a PIO read. The transmitters must take
the reset in the cycle after the table takes the command, while the request
still waits. A write to 2a follows, and the link is released 200 cycles
later. Port 0 must take the waiting request failed and the write live.
``EVT_DEST_DOWN`` must count one failure, a read must be reported failed
once and a write not at all, and every entry must be freed. The write must
leave with the next incarnation, ``sync`` set and sequence 0, and no first
beat of 2a's old incarnation may become valid after the cycle in which the
transmitters take the reset. In ``fabric_tx_reset_after_denied`` node 2a has
a PIO read whose copy the peer lost. An ``ACK DENIED`` for it arrives, and a
software reset of 2a is presented 0, 1, 2 or 3 cycles later. At +3 the
destination table takes the transmitter's down first and the reset one
cycle later. The read must be counted and reported failed once, and a write
to 2a issued 40 cycles after the reset must leave in the new incarnation
with no further ``EVT_DEST_DOWN``. The test prints when the table takes the
down from the transmitter. It is listed as ``xfail``, because the design
fails it at +1 and +2 (see *Known issues*).

In ``fabric_tx_read_past_held`` (four seeds) every ACK from node 2d is lost, so
its second write waits in the destination table for the sync ACK. A PIO read
to 2c, bound to the other port, must then start within 200 cycles while
that write is still held, and the third report to the voter must name the
read's sequence and tag. A read to 2d must wait behind the held write and be
reported only once the ACKs are let through. In
``fabric_tx_relay_order`` (four seeds) every copy to 2a is lost and the
same-port retry limit is 1. A second write, sent half an ACK timeout after
the first, then waits for the first one's next round, and 32 more writes are
issued in that time. Thirty of them are held in port 0's table without a
first send, and the rest wait in the destination table because the table is
full. The next round fails 2a over to port 1, and the copies are let through
from then on. The first write waiting at port 0's input becomes a relay to
port 1, and it must not start before any of the held writes.
``fabric_tx_relay_other`` (four seeds) starts the same way with eight held writes to 2a,
then holds port 0's link until its input stops taking writes to node 2c, and
queues one more write to 2a and one to 2c. The write to 2a waits at port 0's
input and becomes a relay at the failover, when the link is released. The
write to 2c behind it must be taken by port 0 while port 0 still holds at
least one older write to 2a, waiting for a first send or a resend, besides
the relay. The test prints how many cycles after the failover it was taken.
``fabric_tx_read_rate_short`` releases 40 responses of 64 bytes to each
port back to back and prints the payload rate on each port. It checks every
beat and payload, but sets no bound on the rate, because *Limits* gives the
throughput target for 512-byte reads only, which ``fabric_tx_read_rate``
checks.
In ``fabric_tx_node_parity`` node 35 is marked down and eight PIO writes to
it fail. The parity bit of its entry is inverted in the cycles
that fail the second and the sixth write. The destination table must log
eight ``EVT_DEST_DOWN`` and one ``EVT_PARITY_FATAL``, with bit 16 and
node 35 in its information word.

Three tests fail node 2c while a ``READ_RSP`` to it waits in a transmitter
behind another packet whose first beat is held on a link with ``tready``
low. The link stall limit is 0, so the port is never marked down. In
``fabric_tx_fail_held_rsp`` port 0's link holds the first beat of a write
to 2e, 2c has a ``READ_REQ`` whose copy the peer lost, and a response to 2c
from port 0's own table is released behind the write. Node 2c then fails by
a software reset, or by an ``ACK DENIED`` or ``ACK RESYNC`` for the lost
read. Each cause is applied at twelve cycles relative to the response's
slot read: before the read begins (also with port 0's slot reads held for
2, 5 and 10 cycles past the failure), in the cycle it begins, while it runs
(512-byte responses) and after it has ended. In
``fabric_tx_fail_rebound_rsp`` the response is reserved in port 0's table,
and software rebinds 2c to port 1 before it is fetched. In one arrangement
the response waits in port 0's response register behind a 512-byte
response to 2e held on port 0, and 2c fails by a software reset or by an
``ACK DENIED`` for its lost read. In the other the response is released
only after the rebind, and 2c is reset. Port 1 fetches the response behind
a write to 2d held on its link. In ``fabric_tx_fail_retry_rsp`` every copy
to 2c is lost and the retry limits are 1 on each port. The link that
carried the lost read's last send is then held on a write to another node,
so the response's replay for that round is fetched and waits there when the
read's timeout takes 2c down.

In every case the links stay held for 100 cycles after the failure. In that
time the response's slot must be returned exactly once. No first beat of a
packet of 2c's failed incarnation may become valid after the failure.
``EVT_DEST_DOWN`` must count every failed packet, and a failed
``READ_REQ`` must be reported once with its sequence number and tag. A
write to 2c after the failure must then leave with the next incarnation,
``sync`` set and sequence 0. Each test prints where the slot read stood at
each failure, and it fails if a place was never reached with the response
fetched and not yet started. The tests run at two seeds each.

``fabric_tx_drain`` runs the response drain on its own
(``dv/unit/fabric_tx/tb_tx_drain.sv``), with a buffer model that answers
each read four cycles after it is granted. It first takes back a response
whose slot read is done, with its slot freed, while the response before it
streams and that response's last word arrives in the cycle in which the next
job is taken. The third job must keep its slot until it starts or is taken
back. Then 3,000 random responses of 1 to 512 bytes are started or taken
back, with or without their slots, under random buffer grants and link
stalls. Every slot must be freed exactly once, only after its packet started
and all its words were read, or after a take-back that frees it, and every
started packet must end.

Interrupt, rendezvous, join, reset and self-check tests
--------------------------------------------------------

These tests are in ``dv/top/tb_top_ring_tests.svh``,
``dv/top/tb_top_replay_tests.svh`` and ``dv/top/tb_top_check_tests.svh``.
Every test also checks the three invariants above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and expected outcome
   * - ``top_interrupt_order``
     - An ``INTERRUPT`` right behind a long ``WRITE`` from the same source,
       with one slice's memory slow. Every slice must have the write's B
       before its ring entry is written, and ``irq_o[s]`` must rise only after
       the entry's own B and fall within two cycles of the consumer write.
   * - ``top_ring_full``
     - The ring fills while a PIO remote read is pending. Nothing may be
       refused, the overflow entry must appear in the reserved last entry and
       the read must complete.
   * - ``top_hub_events``
     - A vote-out, a destination going down and an access-table parity error
       must each leave one ring entry with the specified kind, code and
       information.
   * - ``top_rendezvous``
     - Rendezvous rounds in TMR and DMR, with the words of the slices far
       apart in time and a slice voted out while a round is pending. The
       reflection block's proposals, sequence number and live mask and the
       rendezvous-done entry are checked against the model.
   * - ``top_ring_event_order``, ``top_ring_event_burst``
     - Continuous short writes on both ports with a vote-out and a
       rendezvous round: the event and the reflection must not wait without
       bound. A burst of events with the ring nearly full must not lose the
       rendezvous-done entry.
   * - ``top_ring_producer_order``, ``top_ring_reflect_capture``
     - A voted read of ``RING_PRODUCER`` must never name an entry that is not
       yet in the inbound order, and a vote-out during a reflection must not
       mix the live mask of one moment with the proposals of another.
   * - ``top_reg_read_after_write``
     - An inbound ``WRITE`` accepted one cycle before a voted register read,
       with one slice's memory slow. Each slice's R must follow its own B of
       the write.
   * - ``top_join``, ``top_join_force_clear``
     - A voted-out slice is soft reset (force-cleared in the variant) and
       joins under inbound writes, interrupts and a rendezvous. The
       testbench copies memory after join-started, the live slices commit,
       the slice writes its marker and then votes normally. Its memory must
       match the others' at the end.
   * - ``top_join_stall``
     - A joining slice stalls on a replicated write. It must be dropped and
       the live slices must carry on unharmed.
   * - ``top_join_fail_commit_first``, ``top_join_fail_marker_first``
     - Commit and marker more than the skew limit apart, in both orders. The
       join must fail with reason 5.
   * - ``top_join_read_open``
     - A join commits while remote reads are open. No slice may be voted out.
   * - ``top_reset_global_idle``, ``top_reset_soft_idle``,
       ``top_reset_soft_traffic``, ``top_reset_force_clear_idle``,
       ``top_reset_force_clear_traffic``, ``top_reset_dest_idle``,
       ``top_reset_dest_traffic``
     - A global reset, a slice soft reset, a force-clear and a destination
       reset, each alone and in mid-traffic, each with an access in the first
       cycle after it ends.
   * - ``top_replay_slot_starve``
     - Two requesters on different ports lose their sync ``READ_RSP`` and
       keep reading until the slots run out. Every response must arrive and
       no destination may go down.
   * - ``top_replay_late_ack``
     - A ``READ_RSP``'s ACK arrives after its replay started, and a
       destination reset comes during a replay. No packet may carry another
       packet's data and every slot must come back.
   * - ``top_voter_fault_leader_choice``, ``top_voter_fault_read_select``,
       ``top_voter_fault_op_number``, ``top_voter_fault_state_update``,
       ``top_voter_fault_request``
     - A fault is forced into one copy of the voter's duplicated control.
       Both fabric outputs must freeze and ``halt_o`` rise within two cycles,
       and no flit may leave after it.
   * - ``top_node_state_parity``
     - The parity bit of a destination table entry is inverted for one
       cycle as a request is decided from it in mid-traffic. The hub must
       halt, and ``EVT_PARITY_FATAL`` must count one. ``HALT_CAUSE`` and
       ``FIRST_ERR`` must hold code 22 from source 13 with ``MORE`` clear,
       and ``HALT_INFO`` and ``FIRST_ERR_INFO`` bit 16 and the node.

Global reset and duplicate ACK tests
------------------------------------

These tests are in ``dv/top/tb_top_reset_tests.svh``. The reset tests
sample the global reset bin of ``cg_reset``, and each checks the middle of
every cycle with ``rst_ni`` low: every valid, ready and interrupt output of
the hub must be low there, the first reset cycle included. After each reset
they access the hub in the first cycle (an APB read of ``ID`` and a PIO write
answered ``SLVERR``), read ``STATUS`` for no live slice and no halt, wait
until every peer has given up the packets it sent before the reset, and
configure the hub again with a new incarnation base. The traffic after the
last reset is checked by the scoreboard to the end. A global reset comes
only while the slices have no PIO op open, because the slice models cannot
abandon one.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and expected outcome
   * - ``top_reset_valids``, ``top_reset_valids_seed2``
     - Both peers send 512-byte ``WRITE`` packets while every slice memory
       holds ``wready`` low in 40% of the cycles. A global reset of four
       cycles starts at the edge after a cycle in which some
       ``s<s>_mem_wvalid`` is high and its ``wready`` low, so that the valid
       would still be high in the first reset cycle. Then 20 PIO ops and
       inbound writes from both peers.
   * - ``top_reset_valids_read``
     - As above, with six 512-byte ``READ_REQ`` packets from peer 0 and the
       reset in a cycle after a held ``s<s>_mem_arvalid``. The reads open at
       the reset fail, and two more reads after it must be answered.
   * - ``top_reset_valids_transmit``
     - As above, with inbound writes of any length, ``tready`` low in 60% of
       the cycles, and the reset in a cycle after a held ``f<f>_tx_tvalid``.
   * - ``top_reset_one_cycle``, ``top_reset_one_cycle_seed2``,
       ``top_reset_one_cycle_seed3``
     - One remote write is executed with three live slices, then ``rst_ni``
       is low for exactly one cycle. Three more one-cycle resets follow, each
       up to 1,500 cycles after a program of 10 writes, while both peers
       send. No bound assertion may fire, and the hub must come out of each
       reset disabled.
   * - ``top_dup_ack``
     - Six PIO writes to peer 0, which answers every packet with two ``ACK
       OK`` beats back to back on port 0. Each write must be delivered once,
       ``EVT_STALE_ACK`` must count 6, and ``EVT_RETRY``, ``EVT_FAILOVER``,
       ``EVT_DEST_DOWN``, ``EVT_DUPLICATE``, ``EVT_CRC``, ``EVT_MALFORMED``,
       ``EVT_BAD_DST``, ``EVT_RX_DROP`` and ``EVT_NO_RESOURCE`` must stay 0.
       The test counts the ACK pairs on the receive channel to make sure that
       the stimulus was sent as intended.
   * - ``top_stale_ack_resend``, ``top_stale_ack_resend4``
     - After its sync packet, peer 0 gets three PIO writes (four with
       ``+packets=4``), and port 0 holds ``tready`` low from the cycle
       after the last of them, so that their resends wait, with
       ``ACK_TIMEOUT`` 2,000. 2,400 cycles after each first copy the peer
       answers with two ``ACK OK`` back to back, and ``EVT_STALE_ACK`` must
       count one for each packet 20 cycles after the last ACK, while the
       port is still held. Once the port lets go, each write must arrive
       once, no packet may leave more than twice, the ACK of every later
       copy must count stale too, the hub must go quiet, and
       ``EVT_DEST_DOWN``, ``EVT_FAILOVER`` and ``EVT_LINK_STALL`` must stay 0.
   * - ``top_stale_ack_states`` (seeds 1 to 3, the last two in the soak)
     - Writes to three nodes in 16 phases in random order. In each phase
       the peer answers every packet with two ACKs, while its timer runs,
       while its resend waits at a held port, after the resend has left,
       after a link stall, and after a failover by retry limit. The pairs
       are ``OK`` and ``OK``, ``OK`` then ``DENIED`` or ``RESYNC``, the
       reverse, and on the other port, also in one cycle on both ports.
       After each phase ``EVT_STALE_ACK`` and ``EVT_DEST_DOWN`` must equal
       the rule of *Received ACKs* applied to the ACKs the hub took,
       ``EVT_RETRY`` must lie between the resends seen and the rounds that
       could have been decided, and ``EVT_FAILOVER`` and ``EVT_LINK_STALL``
       must match the phase. Every write must be delivered once and in
       order, no copy may start after its ACK unless a timeout had already
       decided it, and the next write to the node must go out once.
   * - ``top_reset_power_up``
     - ``top_reset_global_idle`` with ``+power_up_quiet``, so that the reset
       checks also cover the power-up interval ahead of the first clock edge.

The peer model's knob ``ack_copies`` sets how many copies of each ACK it
sends. The copies are queued together, so a source with ``back_to_back``
set sends them on consecutive beats. ``ack_delay`` holds each ACK back by a
number of cycles, ``hold_acks`` keeps them for the test to send itself
with a status and port of its choice, and the link sink's
``hold_after_node`` and ``hold_after_seq`` hold ``tready`` low from the
cycle after a named packet. ``top_stale_ack_states`` is in
``dv/top/tb_top_stale_tests.svh``.

Probation, verdict and join stall tests
---------------------------------------

These tests are in ``dv/top/tb_top_cover_tests.svh``. The probation,
reference and replay tests reach verdict and probation cover points that the
longer tests did not reach. The write stall tests reach a slice that stops
answering under inbound traffic (*Design review*, row 23), and
``top_join_write_stall`` also reaches the two join stall cover points. Each
checks the outcome that the specification gives at the ports, and every
test also checks the three invariants above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and expected outcome
   * - ``top_probation_clear``
     - DMR with the probation bit of slice 1 set at bring-up and cleared
       over APB before any op. ``PROBATION`` must read back both values.
       Slice 1 then miscompares on a write, and the hub must halt, as for a
       DMR miscompare with no probation bit, with no vote-out
   * - ``top_reference_left``, ``top_reference_left_dmr``
     - Slice 0 is the reference of a 128-byte read and returns every word
       wrong. The other live slices stop before their third beat, and
       software votes slice 0 out. No survivor has matched a stored word, so
       none may be promoted, the slot must be fetched again (a second read
       burst on every survivor) and the response must carry the survivors'
       data without the error flag. One vote-out, no halt. Run in TMR (two
       survivors) and in DMR (one)
   * - ``top_replay_reference``
     - The ACK of a ``READ_RSP`` is lost, the bytes are rewritten, and on
       the replay slice 0, the fastest and so the reference, returns other
       data than slices 1 and 2. The replay must be fetched once more (three
       bursts on every slice) and carry the rewritten bytes with its
       sequence number and tag. No vote-out, no halt
   * - ``top_replay_reference_simplex``
     - The same in simplex with slice 0 alone. The replay must be fetched
       once (two bursts) and carry the rewritten bytes
   * - ``top_join_write_stall``
     - The joining slice withholds its B responses under inbound traffic. It
       must be dropped within the memory write timeout (plus 300 cycles for
       polling) of its first write owed, the live slices must take writes
       meanwhile, and its port must complete a soft reset once it answers
       again. The vote-out entry must give a memory timeout of slice 2, with
       one ``EVT_MEM_TIMEOUT`` and two ``EVT_VOTE_OUT``
   * - ``top_join_write_stall_channel``
     - The same with the joining slice holding ``awready`` and ``wready``
       low instead, timed from the first AW or W that it is offered
   * - ``top_live_write_stall``
     - Slice 2, live in TMR, withholds its B responses while both peers send
       300 writes each. The memory timeouts are at their reset value of
       8,192 cycles, and the peers give up after seven sends 4,096 cycles
       apart, as with the reset values. Slice 2 must be voted out within the
       write timeout (plus 300 cycles for polling) of its first B owed, no
       peer may give up, and every acknowledged write must reach slices 0
       and 1 in one order
   * - ``top_live_write_stall_channel``
     - The same with slice 2 holding ``awready`` and ``wready`` low instead,
       timed from the first AW or W that it is offered

Protocol model cases
--------------------

Every case for directed tests in *Protocol models*, section Cases for
directed tests, has a test:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Test
   * - duplicate after a receiver reset
     - ``top_quiet_enable``: a sync ``WRITE`` is delivered and acknowledged,
       the hub is reset, and a copy of the packet arrives while software
       keeps the hub disabled. The copy must get no ACK and the ``WRITE``
       must reach the slices once
   * - lost DENIED
     - ``top_denied_ack_lost``
   * - lost first packet
     - ``top_sync_loss``, with the hub as sender, after enable and again
       after a destination reset
   * - same source, one, two, three and four cycles apart
     - ``top_accept_pairs``: a peer sends the sync ``WRITE`` of a new stream
       on port 0 and the same packet on port 1, 1, 2, 3 and 4 cycles later,
       each case in a new incarnation. Each ``WRITE`` must reach the slices
       once, both copies must be acknowledged ``OK`` and ``EVT_DUPLICATE``
       must count four. A denied stream start with its copy three cycles
       later must be denied twice

The cycle distance is set at the receive ports. Both receivers have the same
pipeline, so the headers reach acceptance the same distance apart, but the
test cannot observe the acceptance stage itself.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Group
     - Bins
   * - ``cg_op``
     - op kind, size (1, 2, 4, 8 bytes), byte lane, size-aligned or
       bus-aligned form, and kind crossed with size
   * - ``cg_local``
     - slice-visible register (``HUB_ID``, ``SCRATCH``, join, ring,
       rendezvous, unlisted) crossed with read or write, and access size
   * - ``cg_hub_pkt``
     - packet type from the hub (``WRITE``, ``READ_REQ``, ``INTERRUPT``,
       ``ACK``) crossed with port, length, sync flag
   * - ``cg_in_pkt``
     - peer ``WRITE`` length (1, 2 to 15, 16, 17 to 31, 32, 33 to 255, 256 to
       511, 512) crossed with port, start offset within a 32-byte word (all
       32), 4 KB crossing
   * - ``cg_fault``
     - injected fault (none, drop, corrupt, duplicate, delay, lost on the
       way to the peer) crossed with port
   * - ``cg_ack``
     - ACK direction crossed with status (OK, DENIED, RESYNC) and with port
   * - ``cg_stall``
     - channel (PIO AW and B, memory AW, W, AR, fabric transmit and receive)
       crossed with stalled or not
   * - ``cg_vote``
     - vote outcome (agree, majority, skew vote-out, lone presenter,
       probation, halt, simplex, invalid op) and the number of live slices
   * - ``cg_reset``
     - global reset, soft reset, force-clear
   * - ``cg_retry``
     - peer retry on the same or the other port
   * - ``cg_latency``
     - measured latency within 8 cycles, within 12, above 12

Known issues
------------

Tests that the design fails are listed as ``xfail`` in ``dv/tests.list`` and
described, with every other known issue, in *Known issues*.

Mutation tests
--------------

The mutation tests check that the tests catch real faults. Each row of
``dv/mutants/mutants.tsv`` is a one-line fault in the RTL, given as the file,
the line, the old and the new text, its kind (control or data), the test
that must catch it and a note. These faults are deliberate test bugs. Each is
applied to its own copy of the tree in ``build/mutants/ID``, never to the
design, and the copy is run against the test of its row.

You draw rows with ``dv/mutants/draw_mutants.py``. It lists the candidate
lines, orders them with ``shuf`` seeded from a fixed word and the unit or
file name, and takes the fault from fixed lists of control and data
operators:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Rows drawn
   * - ``draw_mutants.py UNIT``
     - the unit's first share, alternating control and data
   * - ``draw_mutants.py --add UNIT KIND``
     - one more row of the given kind for a unit that has rows
   * - ``draw_mutants.py --checker FILE``
     - one row in a bound checker module (``rtl/UNIT/*_checker.sv``)
   * - ``draw_mutants.py --file FILE KIND``
     - one more row of the given kind in one RTL file of a unit that has
       rows

New rows are committed before they are run. A row leaves the table only if
its copy does not build or its line is gone, and later draws only add rows.
A unit must have at least two rows, one control and one data, and every
checker module one row.

``make mutants`` runs the whole table. To run some rows, name them, for
example ``QTM_JOBS=2 python3 dv/mutants/run_mutants.py M32 M33``. Each row
ends in one of these results:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - ``KILLED``
     - the test failed on the copy, by its own checks, an assertion or its
       cycle watchdog
   * - ``WAIVED``
     - the test passed and the note begins with ``waived`` and gives the
       reason (at most two rows in all)
   * - ``SURVIVED``
     - the test passed, which fails the run
   * - ``NOBUILD``, ``STALE``, ``TIMEOUT``
     - the copy did not build, the line is gone, or the wall-clock limit
       was reached. None of them is a kill, and each fails the run

A fault that makes a checker stricter is killed by any test in which the
assertion then fires. A fault that weakens a check is killed only by a test
that makes the checked fault happen. Such a fault-injection test forces the
fault into the design with every checker on, and is listed with the
expectation ``fires`` and ``+fires=MODULE``. It passes, in either simulator,
when the testbench's own checks pass, the named checker module fires, and
every failure that the run prints comes from that module. In the simulator
the run must also exit 1. The fault-injection tests are:

.. list-table::
   :header-rows: 1
   :widths: 32 26 42

   * - Test
     - Checker
     - Injected fault
   * - ``membership_fault_policy``
     - ``qtm_membership_checker``
     - both update copies apply a requested vote-out of one of two live
       slices, with the simplex policy off and no halt
   * - ``csr_fault_force_clear_live``
     - ``qtm_csr_checker``
     - the fence check is forced open and live slice 0 is force-cleared
   * - ``csr_fault_access_code``
     - ``qtm_code_check_checker``
     - a ``SCRATCH`` write from the voter is offered with a bad parity over
       the access, then with a bad parity of slice 1's data, then with its
       second valid low. The register block must hold each with its ready
       low and a non-code word on the check's pair in each of 8 cycles,
       leave ``SCRATCH`` unchanged, and apply a good write after them
   * - ``csr_fault_event_copy``
     - ``qtm_copy_check_checker``
     - a voter event is raised for 4 cycles while its second copy differs
       in one bit. It must not be passed on or counted, the check's pair
       must show a non-code word, and the same event with a matching copy
       must then be counted once
   * - ``slice_port_fault_pio_blocked``
     - ``qtm_slice_pio_checker``
     - AR ready is forced high while the PIO side is blocked
   * - ``slice_port_fault_mem_blocked``
     - ``qtm_slice_mem_checker``
     - the upstream AW ready is forced high while the memory side is blocked
   * - ``slice_port_fault_ready_copy``
     - ``qtm_copy_check_checker``
     - while an op is offered, the second copy of the voter's ready is
       inverted for 8 cycles with the ready low and 8 with it high. The op
       must stay queued with a non-code word on the check's pair in every
       cycle, and leave once the readies agree
   * - ``fabric_tx_fault_stream``
     - ``qtm_fabric_tx_checker``
     - one data bit of a beat held by ``tready`` low is flipped for a cycle
   * - ``fabric_tx_fault_pass_same``
     - ``qtm_tx_queue_checker``
     - while both new packet registers hold writes to one node, the older
       one is shown as not ready and may be passed
   * - ``fabric_tx_fault_request_code``
     - ``qtm_code_check_checker``
     - a PIO request is offered with a bad parity, then with its second
       valid low. The destination table must hold it with a non-code word
       on the check's pair in each of 8 cycles, and take it unchanged once
       the code is good
   * - ``fabric_tx_fault_txq_code``
     - ``qtm_code_check_checker``
     - the parity of a PIO write is inverted for 8 cycles between the
       destination table and its transmitter. The transmitter must refuse
       it with a non-code word on its check's pair in every cycle, and the
       packet must be delivered unchanged once the parity is mended
   * - ``buf_fault_moved_request``
     - ``qtm_buf_checker``
     - three writes meet in one bank, and one that waits is moved to another
       word of the bank before its grant
   * - ``rdv_irq_fault_consumer_past``
     - ``qtm_rdv_irq_checker``
     - a consumer index write puts the consumer half the index space past
       the producer
   * - ``rdv_irq_fault_queue_upset``
     - ``qtm_rdv_evq_proof_checker``
     - a write pointer bit of the event queue is inverted and its parity
       error is forced low
   * - ``rdv_irq_fault_read_value_code``
     - ``qtm_code_check_checker``
     - a read value from the voter is offered with a bad parity, then with
       its second valid low. The unit must hold it with its ready low and a
       non-code word on the check's pair in each of 8 cycles, and take it
       once the code is good
   * - ``replicator_fault_address_seen``
     - ``qtm_replicator_proof_checker``
     - the checker's own copy of slice 1's third write address is changed,
       while the slices and the scoreboard see correct traffic
   * - ``replicator_fault_plan_upset``
     - ``qtm_replicator_checker``
     - the parity bit of the plan at the head of slice 0's beat queue is
       inverted while its slice holds W ready low
   * - ``replicator_fault_payload_upset``
     - ``qtm_replicator_checker``
     - the stored parity of the short payload that slice 0's data walker
       holds is inverted
   * - ``replicator_fault_plan_stale``
     - ``qtm_replicator_checker``
     - the place in the inbound order of the plan at the head of slice 0's
       beat queue is changed together with its parity, as a stale entry
   * - ``replicator_fault_walker_upset``
     - ``qtm_replicator_checker``, ``qtm_repl_writer_checker``
     - a bit of slice 0's data walker pointer is inverted for four cycles
       while the writer is idle
   * - ``pio_voter_fault_majority``
     - ``qtm_pio_majority_checker``
     - a wrong leader FIFO read in the first control copy makes the voter
       execute an op that no slice presented, before self-check halts it
   * - ``pio_voter_fault_entry_write``
     - ``qtm_pio_majority_checker``
     - the op of a leader write in the second generation goes to the wrong
       FIFO entry, so the head read finds the op of the last generation
       under a good op number. The folded parity must freeze the hub within
       three cycles of the decision
   * - ``pio_voter_fault_exec_load``
     - ``qtm_pio_voter_checker``
     - the first execution copy loads the next op while its request waits
       for the transmit side, so both of its request registers change
       together. The comparison with the second copy must freeze the hub
       within three cycles
   * - ``pio_voter_fault_stage_hold``
     - ``qtm_pio_majority_checker``
     - in simplex, slice 0's input stage keeps its old op while it loads the
       next one, and all ops share one parity. The toggle of the second
       stage must freeze the hub within three cycles of the decision
   * - ``pio_voter_fault_inputs``
     - ``qtm_pio_voter_input_checker``
     - one line of a checked input is broken while three slices agree: the
       second op valid of slice 1, the complement of one live bit or one
       probation bit, the second halt line, the second join hold, the stored
       parity of the skew limit, and the output of the second configuration
       check. The hub must freeze within two cycles, within three for the
       configuration check's output and within four for the parity line,
       which raises no assertion
   * - ``pio_voter_fault_exec_inputs``
     - ``qtm_pio_voter_input_checker``
     - while writes execute, the second ready line of the request is raised
       while no request is offered, the second ready lines of the register
       access and the read value are held low, and one allocation result,
       one response and one failure each arrive with bad parity. The hub
       must freeze within two cycles for a ready line, three for the
       allocation result and four for the response and the failure
   * - ``pio_voter_fault_request_code``
     - ``qtm_code_check_checker``
     - one data bit of a request, its parity and its second valid are each
       inverted for a cycle on the way to the testbench's copy of the
       destination table's check. The request must not be taken in that
       cycle, the wrong request never, and the hub must freeze within three
       cycles

No test switches assertions off by scope, because Verilator takes a
scoped ``$assertoff`` as one without scope. A checker that a test must
silence has an enable input, which its bind ties high and the testbench
forces low. Two have one, ``qtm_pio_voter_checker`` and
``qtm_pio_majority_checker``, which the voter's control-copy fault tests
silence. Every fault-injection test was run in both simulators and passed.

One more test was added for a checker fault. ``common_crc32_reset_mid_packet``
resets the CRC engine after the first one or two beats of a packet while the
source goes on to the packet's last beat, then sends whole packets. The
tail's result must come at its latency, with any value, and every later
result must be correct.

The table holds 72 rows. Rows M32 to M42 were drawn for the membership,
access table, register, receiver and slice port units and their checkers,
and were run with ``run_mutants.py`` (the script behind ``make mutants``).
Seven were killed by the existing unit tests. Four weakened a check and
survived, and each is killed by one of the fault-injection tests above. The
last full ``make mutants`` run, made after the transmitter and read-path
changes, gave 40 killed and 2 waived as equivalent (M10 and M28). In it M25
and M29 were first reported stale because their statements had moved. Both
rows were moved to the new line of the same statement and then killed, and
the other rows' line numbers were brought up to date. After the hand-over
changes of the transmitters, M25 and M27 were moved again to the new lines
of their statements, and each was run alone with ``run_mutants.py`` and
killed. After the change of the retired entries (*Design review*, rows 151
to 154), M25, M27, M49, M87, M89, M90 and M104 were moved to the new lines
of their statements, and the eight rows in the changed transmitter files
(those and M47) were run with ``run_mutants.py`` and killed.

Rows M43 to M50 were drawn for the transmitters after their tables were
split: M43 and M44 in the resend-round selection and M45 in the parking
logic, each with ``--file``, and one row in each of the output, credit,
drain, destination table and outstanding table checkers. The first data
draws of the output and outstanding table checkers were equivalent (an
increment turned into a decrement of a counter that is only compared for
equality, and a vector widened past the bits that are ever set), so those
two checkers were drawn at odd row numbers, which draw a control fault. All
eight rows were run with ``run_mutants.py M43 M44 M45 M46 M47 M48 M49 M50``.
Six were killed by their tests. M45 marks the wrong entries as held in the
new packet registers, which only delays parked responses, and it survived
``fabric_tx_read_lossy`` until the outstanding table checker gained
``a_in_np``, which compares that mark with the registers. M47 weakens the
output checker's stream check, and it survived until
``fabric_tx_fault_stream`` was added. Both were then killed.

Rows M51 to M65 add a second row for the rendezvous and interrupt unit and
one row in each of the 14 checker modules of the buffer, the common blocks,
the rendezvous and interrupt unit, the read comparator, the replicator and
acceptance. The checker draw skips declarations and matches operators
outside string literals, so that no row changes only a message or the width
of a declaration. All 15 rows were run with ``run_mutants.py``. Ten were
killed by the existing tests. Five weakened a check and survived, and each
is killed by one of the fault-injection tests above or by
``common_crc32_reset_mid_packet`` (M54). The five new tests kill their rows
in a second run. M63 also showed that the replicator's op sequence checker
did not compare two slices that take the same item in the same cycle, so it
now does.

Rows M66 to M68 are one row in each of the three checker modules added with
the voter's majority checker and the outstanding table proof
(``qtm_pio_majority_checker``, ``qtm_tx_alloc_proof_checker`` and
``qtm_tx_entries_proof_checker``). All three are killed by the unit tests
named in their rows. A last run of M51 to M68 together killed all 18.

Rows M69 to M72 give self-check its second row and put one row in each of the
voter's, the join logic's and self-check's checker modules. M71 is run
against ``top_join_fail_commit_first``, because the voter's unit testbench
does not contain the join logic.

Rows M73 to M75 put one row in each of the transmitters' queue, response
and replay arbiter checkers. They were drawn with ``draw_mutants.py
--checker`` and committed before they were run with ``run_mutants.py M73
M74 M75``. M74 and M75 were killed by the tests named in their rows. M73
turns the queue checker's pass check into one whose condition never holds,
and it survived ``fabric_tx_latency``, because the design never lets a
packet pass an older one to its own node. ``fabric_tx_fault_pass_same`` was
added for it, and a second run killed all three.

Rows M76 to M82 weaken one check each of the voter's self-check redesign,
and each is killed by its fault test: the head's folded parity check (M76,
``pio_voter_fault_entry_write``), the pair of the two execution copies'
requests (M77, ``pio_voter_fault_exec_load``), the toggle pair of the op
stage (M78, ``pio_voter_fault_stage_hold``), the timer pairs (M79,
``pio_voter_fault_timer``), the toggle pair of the buffer of decided ops
(M80, ``pio_voter_fault_decided_hold``), and the phase inversion of the state
tree and the phase pair of the compare tree (M81 and M82,
``pio_voter_fault_tree_stuck``). These three tests are not of the ``fires``
kind, because no bound checker sees a wrong deadline, a stale decided op or
a stuck tree rail. Each judges its own case. ``pio_voter_fault_timer`` moves
the first core's timer ahead while slice 2 lags within the skew limit and
requires a freeze within three cycles and before any vote-out.
``pio_voter_fault_decided_hold`` keeps the old op in the buffer of decided
ops while it loads the next and requires a freeze within three cycles of the
wrong request. ``pio_voter_fault_tree_stuck`` holds one output rail of each
of the voter's three trees, and one input rail of the state tree, at its
present value during fault-free traffic, and requires a freeze within three
cycles, or within one period of the slow phase plus three for the state
tree. Each row was run alone with ``run_mutants.py``.

Rows M99 to M102 are in the transmitters' ACK timers after they moved to
shared ticks. M99 starts a timer two ticks short, M100 makes every tick
about twice as long, M101 lets a timer run out in any cycle of its eighth
tick instead of at the ninth tick, and M102 keeps a timer due after its
entry leaves the sent state. M99 is killed by the lower bound of
``fabric_tx_retry`` and by ``a_timer_not_early`` of
``qtm_tx_timer_checker``, M100 by ``a_tick_period`` and the upper bound of
``fabric_tx_ack_timer``, M101 by ``a_timer_not_early`` in
``fabric_tx_resend_round`` and M102 by ``a_timer_due_sent`` in
``fabric_tx_dead_links``. M102 survived ``fabric_tx_lossy`` and
``fabric_tx_resend_round``, in which no due timer outlives its sent state,
and was moved to ``fabric_tx_dead_links``, where failed entries are freed
while due. The four rows were run with ``run_mutants.py M99 M100 M101
M102``.
Row M103 loads the read comparator's second flush flag (the one that R
ready reads) with 0 in place of the flush. It is killed by
``read_cmp_shapes``, whose unaligned reads flush, through the checker's
``a_flush_copy`` and the fetch's fatal check. It was run alone with
``run_mutants.py``.
Row M61 stops the read comparator's AR hold check from being disabled by a
reset without a halt or by a halt out of reset. It is killed by
``read_cmp_reset_held_ar``, which resets the comparator for one and for four
cycles while slice 1 holds an AR and then checks that fresh reads complete.
The unit keeps its AR valid until the reset edge, and only the cases that
also force AR low while the reset is low, as the hub's slice ports show it,
make the mutant fire. ``read_cmp_halt_held_ar`` raises the halt with an AR
held and cannot kill the row, because the check's own halt term passes.
Rows M110 to M114b remove one check each of the remaining checked outputs
and their codes: the register block's access check (M110) and event
comparison (M111), the rendezvous unit's read value check (M112), the slice
port's ready comparison (M113), the write flag in the voter's parity of the
register access (M114), the error flag in its parity of the read value
(M114a) and the transmitter's refusal of a packet with a bad parity
(M114b). Each is killed by the test in its row. M114 first dropped the
strobes from the parity and survived ``pio_voter``, because every register
access of that testbench has an even number of strobes, so the row was
moved to the write flag. All seven rows were run with ``run_mutants.py``.
The moved M114 reached the wall-clock limit of 600 s on the loaded machine
in its first run, which is no kill, and was killed by ``pio_voter`` in a
second run with ``QTM_TEST_TIMEOUT=1800``.
Rows M91 to M94 remove one check each of the voter's checked inputs: the
pair of the two op valid lines (M91), the pair of a probation bit and its
complement (M92), the fatal flag of the configuration's parity (M93) and the
pair of the two join hold lines (M94). Each is killed by
``pio_voter_fault_inputs``, the first and the last because the second core's
own pairs flag the fault a cycle later than the input pair does. The pairs
of the live mask and of the halt have no row. The second core's live mask
and accept are compared with the first core's in the same cycle, so by
reading the design, removing either input pair would not change the freeze
time in this test. No mutant of them was run.
Rows M105 to M109a remove one check each of the execution stage's inputs:
the pairs of the request's, the register access's and the read value's two
ready lines (M105 to M107), and the parity checks of the allocation result
(M108), the response (M109) and the failures (M109a). Each is killed by
``pio_voter_fault_exec_inputs``, in which the hub no longer freezes within
the limit of the case that breaks that input, and each other case still
freezes in time. The six rows were run with ``run_mutants.py M105 M106 M107
M108 M109 M109a``.


What is not tested
------------------

The following are not covered by these tests:

* that a joining slice gets no inbound read and no PIO read value until it
  is live, beyond ``top_join_read_open``;
* a stalled slice that keeps the inbound queue full while peers send
  (review row 23 of *Design review*);
* a global reset, a slice-port soft reset or a halt other than the
  probation case in the middle of a remote read;
* a replay that finds the requester down, and a replay under a link stall;
* which slice is promoted when two slices qualify, because it is not
  visible at the ports. ``top_reference_promotion`` accepts either outcome;
* a waiting slice's read timer beyond the reference's own timeout. A slice
  can only wait longer than the timeout while the reference is silent for
  longer, which times the reference out, so ``top_reference_stall`` checks
  the pause only in that case, with the waiting slices two cycles behind;
* the self-check halt causes other than configuration parity (two-rail
  disagreement, buffer ECC, control-state parity), which cannot be caused
  from the ports;
* a global reset in the middle of a PIO read, because the slice models
  cannot abandon a read that the reset never answers. The tests of
  *Global reset and duplicate ACK tests* reset only while no PIO op is
  open, so a reset during a PIO write is not tested either;
* the power-up interval ahead of the first clock edge, outside
  ``top_reset_power_up``;
* a copy of a failed packet that starts in the few cycles between the
  failure and the register read that shows it. ``top_dest_reset_rsp_rebound``
  and ``top_dest_down_rsp_rebound`` take the failure at the ``DEST_CMD`` read
  that shows ``BUSY`` clear, or at the first read of ``EVT_DEST_DOWN`` that
  is not zero, because the ports show nothing earlier. In
  ``top_dest_down_rsp_rebound`` the ports also do not show whether peer 0's
  response waits behind peer 1's response or for the ACK of the held write.
* that a destination failure frees the buffer slot of a failed response,
  and the hub event entry of a destination that a ``DENIED`` takes down.
  ``top_dest_reset_rsp_held`` and its variants read neither.

A soft reset is checked as soon as software sees it complete, which is a few
cycles after the port completes it, not in the exact first cycle.
