Measured results
================

These are the hub's figures against the requirements' targets, each with
the make target that measured it and the commit it was measured on. The
README gives the same table in short. What was not run is said with each
figure, and the known issues give the reasons for every missed target.

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
     - Measured
     - Make target
   * - PIO write to first flit, idle port
     - at most 12 cycles
     - 12 cycles, worst and mean of 40 packets
     - ``make test`` (``top_pio_latency``)
   * - read throughput, 512-byte reads, both ports busy, 200-cycle slice memory
     - at least 14.4 ``READ_RSP`` payload bytes per cycle per port (90% of 7.2 GB/s)
     - 15.06 on each port with 12 reads per requester, and 15.06 with 16 per requester (32 open)
     - ``make test`` (``top_read_throughput``, ``top_read_throughput_deep``)
   * - remote reads open at once
     - 32
     - 32 open with 16 per requester, none refused
     - ``make test`` (``top_read_throughput_deep``, ``top_read_slots_full``)
   * - standard-cell area
     - at most 0.05 mm²
     - 0.0540 mm² (53,976 µm², 413,120 cells), missed, on commit ``b4520ac`` (the RTL of this release); by unit in *Known issues*
     - ``make synth``
   * - SRAM macros
     - at most 28 KB (28,672 bytes)
     - 28,312 bytes in 35 macros (16,276 µm²), on commit ``b4520ac``
     - ``make synth``
   * - clock
     - 450 MHz (2,222 ps) at the slow corner
     - met with 12 ps to spare by the layout estimate of synthesis, in the same flat run on commit ``b4520ac`` (-984 ps at worst with ideal clocks, before repair, from ``rst_ni`` into the read comparator's state parity)
     - ``make synth``
   * - layouts of the hub's units
     - every unit that ``qtm_top`` instantiates, 21 layouts with the parameter values of their instances
     - met: all 21 passed the layout checks below in one run on a clean clone of commit ``b4520ac`` (the RTL of this release), with the stated clock and both delays on every port; the hub itself went through placement only, on an earlier design
     - ``make pnr``
   * - setup after layout, slow and fast corner
     - no negative slack at 2,222 ps
     - met in the 21 layouts, at least +32.3 ps (WC) and +388.7 ps (BC), both in ``qtm_buf``
     - ``make pnr``
   * - hold after layout, slow and fast corner
     - no negative slack
     - met in the 21 layouts, at least +5.0 ps (WC, ``qtm_tx_replay_arb``) and +2.8 ps (BC, ``qtm_buf``)
     - ``make pnr``
   * - DRC violations after routing
     - none
     - 0 in the 21 layouts
     - ``make pnr``
   * - every net routed
     - no signal net without a wire, and the router's check passes
     - 0 unrouted in the 21 layouts (90,739 signal nets in ``qtm_fabric_tx-u_fabric_tx1``, the largest), router's check passed in each
     - ``make pnr``
   * - routed netlist equal to the RTL
     - equivalence passes (exit 0)
     - passed for the 21 layouts
     - ``make pnr``
   * - routed unit netlist in its unit test
     - passes from unknown values
     - passed for ``access_table``, ``fabric_tx_replay_arb`` and ``rx_accept`` on the routed netlists of their units from the ``make pnr`` run on commit ``b4520ac``
     - ``make gate-unit``
   * - synthesized hub netlist in a top-level test
     - passes from unknown values
     - ``top_pio_out`` passed on the netlist of commit ``b4520ac`` (the RTL of this release)
     - ``make gate``, inside ``make pnr``
   * - control outputs after reset from unknown values
     - every control output known
     - all known from the second reset cycle on, and 24,887 register bits with a reset known after reset and after configuration (289 payload bits left out with reasons), on the netlist of commit ``b4520ac``
     - ``make gate-reset``, inside ``make pnr``
   * - stuck-at fault coverage of the voter and its checkers
     - at least 99% masked or flagged
     - missed: 93.7% (±1.0%) of an evenly spaced sample of 2,062 of the 282,756 collapsed faults, on commit ``5af299a`` (the RTL of this release); the run of every fault has not been made
     - ``make faultsim FAULTSIM_ARGS="--limit 2047" FAULTSIM_JOBS=6``
   * - line and branch coverage
     - at least 90% of lines and branches in every RTL folder
     - met: every RTL folder at 93.0% of lines and 96.6% of branches or more (98.8% and 98.9% over the whole design), over the 367 tests that passed in the Verilator part of ``make test`` on commit ``99a5ad0``
     - ``make coverage``
   * - functional cover points
     - every cover point of the test plan
     - met: 76 of 76 hit in the same run
     - ``make coverage``


The clock figure is the estimate that synthesis makes with wires, clock tree
and port buffers. Its report with ideal clocks and no buffering
(``build/syn/paths.txt``) shows -984 ps at worst, on paths from ``rst_ni``
into the read comparator. The area and clock figures are from ``make synth``
on a clean clone of commit ``b4520ac``, whose RTL is that of this release,
and equal those of the earlier run on commit ``220e95a`` with the same RTL.
The run took 4.0 minutes, with the run that keeps the hierarchy. *Known
issues* gives the area of each unit and the units that would
have to change.

The layout figures come from one run of ``make synth`` and then ``make pnr``
with its defaults (two threads a layout, four layouts at once) on a clean
clone of commit ``b4520ac``, whose RTL is that of this release, on the
8-core machine. ``make synth`` took 4.0 minutes and ``make pnr`` 26.7
minutes, and each unit took 1.9 to 13.1 minutes for layout and equivalence
together (``tools/logs/pnr_units.txt``). The gate-level test and the reset
check ran inside ``make pnr`` on the flat netlist of that ``make synth``.
*Known issues*, section *Layout*, gives the table of every layout with its
figures and what the run showed about the reset paths, hold, area and macro
placement. On commit ``c4bd547``, with the checks of its settings and its
lock added, ``make pnr`` passed again with the same figures in 45.2 minutes
on four cores, two layouts at once. ``make pnr`` on a two-core machine has
not been timed. The hub
itself went through synthesis and placement only (``make pnr-unit
PNR_TOP=qtm_top PNR_TARGET=place PNR_CORES=2``, 29 minutes, on an earlier
design), and missed setup by 13.9 ps at the slow corner before the clock tree
(``tools/logs/pnr_qtm_top.txt``). ``make
gate-check``, run on an earlier netlist, confirmed that the reset check fails
on each of its two deliberate test bugs.

``.ci/run`` passed on a clean clone of commit ``c4bd547`` with an empty HOME
in 2,232 s (37 minutes) on four cores (``taskset -c 0-3``), while ``make pnr``
ran on the other four. It has not been timed on two cores since the
measurement below.

``.ci/run`` was measured on two cores (``taskset -c 0,1``) of this eight-core
machine, on a clean clone of commit ``7c24840`` with an empty HOME, while the
other six cores ran other work at a load average of 20 to 55. It passed in
5,942 s (99.0 minutes), against a goal of 100 and a limit of 120. ``make
formal`` took 245 s (18 runs), the simulator's part of ``make test`` 326 s,
and its Verilator coverage part 4,723 s, in which the builds took 4,065 s and
the tests 4,012 s of CPU time (``tb_top`` alone 1,705 s to build). Lint,
elab, ``make mutants`` and ``make coverage`` took the remaining 648 s. An
earlier measurement, of commit ``fa467e7``, gave 99 minutes with ``make
model``, which has since left CI.

Because the tests added after ``7c24840`` take that margin, fifteen more
seeds moved from ``make test`` to ``dv/soak.list``: seeds 2 to 4 of
``top_join_replay``, ``top_ack_burst_pio_latency`` (whose stimulus does not
change with the seed), ``top_read_open_writes_short``,
``top_link_stall_pio_reads`` and ``top_read_open_writes``, which took 545 s
of CPU time in that run's Verilator part. Their first seeds stay in CI.
The tests added since include six top-level tests that run the hub in four
states, the fault tests of the voter's new checks, the replicator's beat
queue tests and the transmitter's relay test. The two-core run has not been
repeated after these changes.

On commit ``daed51a``, with the RTL of the release before this one,
``.ci/run`` passed on a clean clone with an empty HOME in 1,662 s (28
minutes) and 9,998 s of CPU time on eight cores, with builds of 4,411 s and
tests of 2,935 s of CPU time in its Verilator part. The six seeds that
moved to ``dv/soak.list`` just before (seeds 2 to 4 of
``top_both_links_stall_lose_sync``, seeds 2 and 3 of
``top_reset_one_cycle`` and seed 2 of ``top_reset_valids``, 223 s of CPU
time) passed in both simulators in ``.ci/run`` on commit ``aef68d0``. From
the CPU times of the two-core run above and of that one, ``.ci/run`` was
estimated at about 95 minutes on two cores.

On commit ``99a5ad0``, whose RTL and tests are those of this release,
``.ci/run`` passed on a clean clone with an empty HOME in 1,724 s (29
minutes) on six cores (``taskset -c 0-5``), while the other two cores ran
the two-core run below. ``make formal`` passed its 23 runs (65 s), ``make
mutants`` killed 137 of its 138 faults, which are deliberate test bugs, and
waived one with its reason in the table. In ``make test`` the simulator
passed all 203 tests that it runs there, and Verilator passed 367 of the
371 tests of the list that are not soak tests. The other four,
``top_failover_pio_latency_stall`` at four seeds, fail as expected (*Known
issues*). Its builds took 3,830 s and its tests 2,718 s of CPU time, 1,204 s
in all. ``make coverage`` counted the 367 tests that passed.

At the same time, ``.ci/run`` ran on another clean clone of ``99a5ad0``
with an empty HOME on the other two cores (``taskset -c 6,7``). It passed
in 4,061 s (68 minutes), against the goal of 100 and the limit of 120, with
the same results. ``make formal`` took 165 s, the simulator's part of
``make test`` 358 s, and its Verilator part 2,822 s, in which the builds
took 2,869 s and the tests 2,387 s of CPU time. The six-core run shared the
machine for its first 29 minutes, and nothing else ran on it.

The two-core run was repeated on a clean clone of commit ``0538a0d``, which
has the tests of ``daed51a``, on cores 6 and 7 (``taskset -c 6,7``) of this
machine while other work ran on all eight cores at a load average of 25 to
48. It passed in 6,244 s (104 minutes), over the goal of 100 and under the
limit of 120. ``make formal`` took 81 s, the simulator's part of ``make
test`` 294 s, and its Verilator part 5,287 s, in which the builds took
4,053 s and the tests 2,754 s of CPU time. That part had the use of 1.3 of
its two cores, so the run measures the load as much as the suite.

``make test-sim-long`` passed 74 of its tests and failed the three later seeds
of ``top_failover_pio_latency_stall`` (now expected to fail), in 4,062 s of CPU
time, when the list held 77 tests. The other top-level tests that the list
now holds passed in the simulator in ``.ci/run`` on commit ``daed51a``, or,
for the three added with this release (``top_stale_ack_resend``,
``top_stale_ack_resend4`` and ``top_stale_ack_states``), by
``dv/run_tests.py`` with their names on the RTL of this release. The soak
run is given below.
Every test that is expected to fail has its reason in *Known issues*.

Soak run
--------

``make soak`` ran on commit ``fa467e7`` (the design as committed). Its two
commands were run in parts, by test name, under ``taskset -c 2-7`` with two
jobs in all and a limit of 2,400 s or 3,600 s a test, on a shared
machine whose load average was 15 to 39, so the wall times are two to three
times the CPU times. Verilator used the optimized build of ``tb_top``, not the
coverage build. The run was cut short at its time budget, so the table marks
the tests that were not run in each simulator. Every test that ran passed,
except ``top_random_noreads_seed4`` in Verilator, which fails as listed in
*Known issues*. Its Verilator figures come from a separate run of
the same build on the same commit. The simulator's figures for
``top_random_lossy_seed6`` were read from its log and its process, because the
runner was stopped while it ran. A seed draws a different stimulus in each
simulator, so the cycle counts of one seed differ between the two.
``top_random_lossy_seed3`` took 920 s of CPU time in Verilator, past the
runner's default limit of 900 s a test, so ``make soak`` now sets a limit of
3,600 s.

.. list-table::
   :header-rows: 1

   * - Test
     - Simulator
     - Cycles
     - Wall s
     - CPU s
     - Verilator
     - Cycles
     - Wall s
     - CPU s
   * - ``top_random_seed1``
     - pass
     - 885,693
     - 322
     - 244
     - not run
     - 
     - 
     - 
   * - ``top_random_seed2``
     - pass
     - 809,331
     - 258
     - 219
     - not run
     - 
     - 
     - 
   * - ``top_random_lossy_seed4``
     - pass
     - 858,883
     - 533
     - 226
     - not run
     - 
     - 
     - 
   * - ``top_random_lossy_seed5``
     - pass
     - 867,303
     - 735
     - 302
     - not run
     - 
     - 
     - 
   * - ``top_random_lossy_seed6``
     - pass
     - 824,412
     - 660
     - 262
     - not run
     - 
     - 
     - 
   * - ``top_random_lossy_seed7``
     - pass
     - 882,066
     - 698
     - 352
     - not run
     - 
     - 
     - 
   * - ``top_random_lossy_seed8``
     - pass
     - 858,755
     - 535
     - 242
     - not run
     - 
     - 
     - 
   * - ``top_random_lossy_seed9``
     - not run
     - 
     - 
     - 
     - not run
     - 
     - 
     - 
   * - ``top_random_lossy_seed10``
     - not run
     - 
     - 
     - 
     - not run
     - 
     - 
     - 
   * - ``top_random_lossy_seed3``
     - pass
     - 860,362
     - 505
     - 217
     - pass
     - 843,228
     - 2,245
     - 920
   * - ``top_random_noreads_seed4``
     - pass
     - 344,812
     - 326
     - 155
     - fails (expected)
     - 371,138
     - 880
     - 368
   * - ``top_random_long_seed11``
     - pass
     - 170,059
     - 184
     - 91
     - pass
     - 172,077
     - 417
     - 201
   * - ``top_random_long_seed12``
     - pass
     - 164,316
     - 228
     - 109
     - pass
     - 173,359
     - 474
     - 194
   * - ``top_random_long_seed13``
     - pass
     - 186,517
     - 297
     - 125
     - pass
     - 179,973
     - 431
     - 204
   * - ``top_random_long_seed14``
     - pass
     - 159,578
     - 221
     - 82
     - not run
     - 
     - 
     - 
   * - ``top_random_long_seed15``
     - pass
     - 146,638
     - 220
     - 95
     - not run
     - 
     - 
     - 
   * - ``top_random_long_seed16``
     - pass
     - 173,719
     - 233
     - 103
     - not run
     - 
     - 
     - 
   * - ``top_random_story_seed21``
     - pass
     - 171,076
     - 294
     - 118
     - not run
     - 
     - 
     - 
   * - ``top_random_story_seed22``
     - pass
     - 160,727
     - 262
     - 112
     - not run
     - 
     - 
     - 
   * - ``top_random_story_seed23``
     - pass
     - 160,739
     - 339
     - 137
     - not run
     - 
     - 
     - 
   * - ``top_random_story_seed24``
     - pass
     - 148,832
     - 267
     - 109
     - not run
     - 
     - 
     - 
   * - ``top_random_story_seed25``
     - pass
     - 169,175
     - 253
     - 107
     - not run
     - 
     - 
     - 
   * - ``top_random_story_seed26``
     - pass
     - 160,714
     - 187
     - 78
     - not run
     - 
     - 
     - 
   * - ``top_random_story_seed27``
     - pass
     - 164,569
     - 196
     - 97
     - not run
     - 
     - 
     - 
   * - ``top_random_story_seed28``
     - pass
     - 167,864
     - 226
     - 112
     - not run
     - 
     - 
     -
