# Qomolangma-TMR

Qomolangma-TMR is a voting I/O hub that makes three loosely synchronized
compute slices one self-checked logical processor. Each slice runs the same
instruction stream on its own clock and reaches the system fabric only through
the hub. A PIO operation leaves on the fabric only when a strict majority of
the live slices wrote the same bytes, and every inbound operation is written
to every live slice in one order. The hub runs on one 450 MHz clock in ASAP7.

```
            slice 0                slice 1                slice 2
       PIO sub   mem mgr      PIO sub   mem mgr      PIO sub   mem mgr
   +------v---------^-----------v---------^-----------v---------^------+
   |  qtm_slice_port x3: op queue, PIO responses, memory manager, timers |
   +------+--------------------^---------------------^-----------------+
          | ops                | reads               | writes, values
   +------v--------+   +-------+-------+   fetches   +-------+----------+
   | qtm_pio_voter |   | qtm_read_cmp  |<------------+ qtm_replicator   |
   | (duplicated   |   | (duplicated   +------------>| one writer/slice |
   |  control)     |   |  verdict)     |  repeated   +-------^----------+
   +--+---------+--+   +-------+-------+  fetches            | ordered ops
      | local   | voted ops    | released slots      +-------+----------+
   +--v------+  |   +----------v-----+               | qtm_rdv_irq      |--> irq_o
   | qtm_csr |  +-->| qtm_tx_node    |               | ring, rendezvous |
   +---------+      | 256 dest.      |               +-------^----------+
      APB           +--+----------+--+                       | accepted ops
                       |          |                  +-------+----------+
                  +----v---+ +----v---+              | qtm_rx_accept    |
                  | fab_tx0| | fab_tx1|              | seq state, access|
                  +----+---+ +----+---+              +---^----------^---+
                       v          v               +------+--+ +-----+---+
                   fabric 0    fabric 1           | fab_rx0 | | fab_rx1 |
                      tx          tx              +----^----+ +----^----+
                                                   fabric 0 rx  fabric 1 rx
```

The shared buffer `qtm_buf` (16 KB, SECDED, seven client ports) holds staged
payloads and read slots for the receivers, the replicator, the read
comparator and the transmitters. `qtm_membership` holds the live and joining
masks, and `qtm_selfcheck` collects every check and raises `halt_o`.

## Features

- Three slice ports with 64-bit AXI4 PIO subordinates (16-entry parity
  queue, one address a cycle, posted writes, invalid accesses answered SLVERR
  after the vote) and 256-bit AXI4 memory managers (32 reads outstanding,
  read and write timers, soft reset and force-clear).
- The PIO voter: leader FIFO of 16 ops, dissent register, programmable skew
  limit up to 1 ms, the outcome table for TMR, DMR and simplex with the
  probation vector, one read value to every slice behind the read-value
  fence. Its compare, decision, leader choice, FIFO read select and state
  update are duplicated and checked by two-rail checkers.
- Remote reads: acceptance reserves a buffer slot and a transmitter entry,
  the read takes its place in the inbound order, and the read comparator
  fetches it from every live slice, keeps the reference copy, compares the
  others word by word through duplicated compare and verdict logic, promotes
  a matching slice when the reference leaves, fetches again where the
  verdict table says so and releases the slot to its transmitter in
  acceptance order. Lost responses are fetched and voted again.
- Two fabric transmitters with a shared 256-node destination table:
  sequence numbers, incarnation and sync, 32 unacknowledged packets each
  (four kept for PIO), CRC-32, read responses drained from the buffer with
  byte parity checked to the output, retry on the same port then the other,
  destination down, link stall failover and return to service over APB.
- Two fabric receivers and the acceptance pipeline: CRC check, header
  checks, payload staging, duplicate rejection with per-source state for 256
  nodes, RESYNC and DENIED answers, the 512-window access table with parity.
- The shared 16 KB buffer with address-folded SECDED, seven client ports and
  32 slots, and the replicator that writes every inbound op to every live
  and joining slice in one order, with byte parity checked to the slice.
- The rendezvous and interrupt unit: per-slice rendezvous registers
  reflected into every slice's memory, the interrupt ring with its reserved
  overflow entry, hub event entries and `irq_o`.
- Membership (live and joining masks, probation, policy, vote-out
  serialization, joins with commit and marker), self-check (freeze of both
  fabric outputs within two cycles, sticky `halt_o`), and the APB4 register
  block with counters and first-error capture. The C register header is
  `include/qtm_regs.h`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | the specification: ports, packets, protocol, voting, registers |
| `doc/registers.rst` | the register map (included in the specification) |
| `doc/design_review.rst` | faults found in the plan and in later work, their fixes and the tests that cover them |
| `doc/protocol_models.rst` | the rumur models of the link protocol and the acceptance pipeline |
| `doc/test_plan.rst` | the top-level tests and cover points |
| `doc/known_issues.rst` | known issues, missed targets and weaknesses |
| `tools/README.rst` | the tools behind each make target and their versions |

## Running

The test command is `make lint test elab`, which `.ci/run` calls together
with `make formal`, `make mutants` and `make coverage`. The protocol models
(`make model`), the soak tests and the simulator's run of the long tests
run outside CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design with and without its assertions, and the register header check |
| `make test` | every test of `dv/tests.list` but the soak tests of `dv/soak.list` in Verilator, in one coverage build of each testbench, and before that every one of them but the long tests of `dv/sim_long.list` in the simulator, all with assertions on. A fault-injection test passes in both when its own checks pass and only its named checker fires, and an unknown valid, ready, flag or halt fails any test |
| `make test-sim-long` | the simulator's run of the tests of `dv/sim_long.list` (every top-level test but a short set of twelve), which `make test` runs in Verilator only (outside CI) |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv`, each against its test (`dv/mutants/run_mutants.py ID...` runs chosen rows) |
| `make model` | the rumur models of the link protocol, the resend rounds and the acceptance pipeline, with variants that must fail (outside CI) |
| `make formal` | the SymbiYosys proofs of `doc/formal.rst` and their planted faults |
| `make verilator` | every test of `dv/tests.list` in Verilator without coverage (outside CI) |
| `make soak` | the seeds of `dv/soak.list` (the 20,000-op seeds, the longest of the other random seeds and the nine longest seeds of other tests) in both simulators, with a limit of 3,600 s a test (outside CI) |
| `make coverage` | line and branch coverage per RTL folder against 90% and the functional cover points, from the Verilator run of `make test` (it starts that run if it is missing or older than a source) |
| `make synth` | full-size synthesis at the ASAP7 slow corner, flat and with the hierarchy kept (outside CI) |
| `make synth-unit` | synthesis of one unit alone (`UNIT=`, the transmitter by default) with its parts' area and its worst paths between registers (outside CI) |
| `make faultsim` | stuck-at fault simulation of the voter and its checkers in kyupy, described in `faultsim/README.rst` (outside CI, it takes hours) |
| `make faultsim-check` | the fault simulation flow against its deliberate test bugs (outside CI) |
| `make macros` | the macro models and RAM tiles against the macros' LEF and Liberty views |
| `make pnr` | synthesis of one unit and layout by the stock OpenROAD flow, then the layout summary (outside CI) |
| `make pnr-report` | the layout summary of the last `make pnr` run |
| `make pnr-eq` | equivalence of the last routed netlist against its RTL (outside CI) |
| `make pnr-all` | `make pnr` and `make pnr-eq` for every unit of the hub in turn, and one table of their figures (outside CI) |
| `make gate-unit` | a unit test on the routed netlist of the last `make pnr` of its unit, from unknown values (outside CI) |
| `make gate` | `top_pio_out` on the synthesized hub netlist from unknown values (outside CI) |
| `make gate-reset` | the reset check on the synthesized hub netlist from unknown values (outside CI) |
| `make gate-check` | the reset check against its deliberate test bugs in `dv/gate/planted.tsv` (outside CI) |

The tools each target uses are listed in `tools/README.rst`.

## Layout

`make pnr` runs the stock OpenROAD flow scripts for ASAP7 (`FLOW_HOME`,
`/opt/orfs/flow` by default) from one configuration, `syn/pnr/config.mk`,
and one set of constraints, `syn/pnr/constraints.sdc`. The flow's own
synthesis is replaced by the project's, and the router runs every flow
stage from floorplan to the final report. The hub synthesizes to about
400,000 cells, so it is laid out unit by unit, as the requirements allow
for a block past 40,000 cells. You choose the unit with `PNR_TOP`, which is
the module name of the unit, and every unit uses the same configuration and
constraints. `PNR_TOP=qtm_top` lays out the whole hub.

```
make pnr PNR_CORES=2                         # qtm_read_cmp_desc, to GDS
make pnr PNR_TOP=qtm_fabric_tx PNR_CORES=2   # one fabric transmitter
make pnr PNR_TOP=qtm_top PNR_TARGET=place PNR_CORES=2
make pnr-eq PNR_TOP=qtm_fabric_tx
```

`PNR_TARGET` is the flow's make target (`finish` by default) and `PNR_CORES`
the number of threads. The flow's logs, reports and results are written to
`build/pnr/UNIT/`. Each run starts from an empty folder. `make pnr` first runs
`make macros`, and at the end prints the worst setup and hold slack at both
corners, the DRC count after routing, the utilization, the core and die area
and the standard-cell area without fill. A missing report or section fails
it, and so does negative setup or hold slack at either corner or a DRC
violation, after the whole summary has been printed.
`make pnr-eq` writes a reference from the unit's RTL and proves the routed
netlist of the last run equal to it, with the macros compared at their
pins. Only exit 0 of the equivalence checker passes.

Right after detailed routing, `syn/pnr/route_check.tcl` counts the signal
nets of two or more pins that carry no wire, and asks the router whether
every pin is joined, which also finds an open inside a wire. It writes both
to `reports/.../5_route_nets.rpt`, and `make pnr` fails when a net is
unrouted, when the router says the design is not routed, or when the report
or one of its lines is missing.

`make pnr-all` runs `make pnr` and then `make pnr-eq` for each unit that
`qtm_top` instantiates, one unit after the other. The units are read from the
instances of the top file (`syn/pnr/pnr_units.py`), so a new unit is taken
without a change to the Makefile. `PNR_UNITS` runs a subset, and may also
name a unit further down, such as `qtm_read_cmp_desc`. Each unit's output
goes to `build/pnr-all/UNIT.log`, and at the end one table gives a row per
unit.

```
make pnr-all PNR_CORES=2
make pnr-all PNR_CORES=2 PNR_UNITS="qtm_read_cmp_desc qtm_access_table"
```

| Column | Source |
|---|---|
| stage | last flow stage whose log was written (`final` when the final report ran) |
| WC setup, WC hold, BC setup, BC hold | worst slack in ps at each corner, from `6_corner_slack.rpt` |
| DRC | violations after detailed routing, from the flow's metrics |
| unrouted | nets without a wire, from `5_route_nets.rpt` (`open` is added when the router's check fails) |
| cells um2, macros um2 | standard-cell area without fill and macro area, from the final report |
| equivalence | `equal` for exit 0 of `make pnr-eq`, otherwise its exit code |

`make pnr-all` fails when the layout or equivalence run of any unit fails,
when a slack is negative, a DRC violation or an unrouted net remains, or
when any figure of the table is missing. A unit with parameters is laid out
with its default values, which for some units differ from the hub's (see
*Layout* in *Known issues*).

The configuration and the constraints hold these settings.

| Setting | Value |
|---|---|
| clock `clk_i` | 2,222 ps, 60 ps uncertainty for setup and 20 ps for hold |
| data inputs | max delay 555.5 ps, min delay 40 ps |
| data outputs | max delay 555.5 ps, min delay -15 ps |
| `rst_ni` | untimed, because the reset is not buffered before placement |
| corners | WC (SS, 0.63 V, 100 °C) for setup and BC (FF, 0.77 V, 25 °C) for hold |
| macros | every macro of `syn/macros.txt`, 2 µm halo |
| floorplan | 40% core utilization, aspect ratio 1, 2 µm core margin, placement density 0.60 |
| hold repair | 10 ps margin, and a second pass after the clock tree that may add buffers up to 60% of the instance count (`syn/pnr/hold_repair.tcl`) |

Hold is launched and captured on the same clock edge, so the jitter that the
60 ps setup uncertainty covers does not apply to it. The 20 ps that remain
cover skew between the launch and capture branches, which the two corners
do not model. The minimum delays stand for a register of the neighbouring
unit at each port. An input changes no earlier than the clock-to-Q of the
smallest flip-flop at the fast corner (about 34 ps at a light load) plus 5 ps
of wire. An output must stay stable for the hold time of the capturing
flip-flop, up to 15 ps at the fast corner for clock and data transitions up
to 40 ps, with no credit for the wire. A hold time enters the constraints
as a negative minimum output delay, so the value is -15 ps. The flow's own hold repair stops at buffers for 20%
of the instance count, which left the paths from input ports to the end of a
unit's clock tree short of hold, so the second pass raises that limit.

`make macros` reads the LEF and Liberty views of every macro that the RAM
tiles can instantiate and compares them with the behavioral models in
`rtl/common/macros/`: port names, directions and widths, and a read that
is registered on the clock of the Liberty arc. It also elaborates each tile
setting in Verilator, which fails on a port of the wrong width. It found no
mismatch in the seven macros. `fakeregfile_64x64` is not in
`syn/macros.txt`, because no memory of the hub uses it, so synthesis and
layout would lack its views if one did.

## Gate-level test and reset check

`make gate` runs `top_pio_out` on the flat netlist of the whole hub that
`make synth` writes (`build/syn/qtm_top.v`), with the kit's standard-cell
Verilog models from `FLOW_HOME` and the behavioral macro models of
`rtl/common/macros/`. The netlist is synthesized first when the RTL is newer.
The testbench, `dv/gate/tb_gate.sv`, drives the hub through the same
environment as `tb_top` but reaches no signal inside the hub, and the
simulator runs it in four states with every register starting unknown and
the cells' timing checks off. Throughout the run, it requires every
handshake, halt and interrupt output to be known from the second reset cycle
on, and every payload field to be known while its valid is asserted (the
data bytes of a memory write or transmit beat only where their strobe or
keep bit is set). `GATE_TEST` chooses another test of the gate testbench and
`GATE_NETLIST` another netlist of `qtm_top`.

`make gate-reset` holds reset for 10 cycles from unknown values, leaves the
inputs idle for 200 cycles, configures the hub through the register block,
and fails on any unknown control output in that time. It also lists every
register bit that synthesis built with a synchronous reset (its name carries
`$_SDFF`) and fails when one of them is unknown 200 cycles after reset or
after configuration. Some such registers hold payload next to a valid or
enable bit and are loaded on every cycle, so their payload bits can stay
unknown. These fields are listed with their reasons in
`dv/gate/reset_payload.tsv` and left out of the check, which compares every
other bit. Registers without a reset (the data of queues, tables and
pipelines) are not checked.

`make gate-unit` runs one test of `dv/tests.list` on the routed netlist of
the last `make pnr` of a unit (`6_final.v`), from unknown values, with the
same cell and macro models. The unit's RTL file and every assertion file
list of the test are left out, because the assertions bind to signals inside
the unit that the netlist no longer has. The routed module is renamed and
wrapped in the RTL module's own header, which joins a flattened interface
port such as `prog.commit` to its interface member, so the testbench runs
unchanged. A test that reaches inside the unit cannot run this way, and a
unit with parameters is refused, because its netlist has the default values.
The target fails when the netlist, the test or the test's `TEST PASSED` line
is missing.

```
make pnr PNR_TOP=qtm_access_table PNR_CORES=2
make gate-unit PNR_TOP=qtm_access_table GATE_UNIT_TEST=access_table
```

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| PIO write to first flit, idle port | at most 12 cycles | 12 cycles, worst and mean of 40 packets | `make test` (`top_pio_latency`) |
| read throughput, 512-byte reads, both ports busy, 200-cycle slice memory | at least 14.4 `READ_RSP` payload bytes per cycle per port (90% of 7.2 GB/s) | 15.06 on each port with 12 reads per requester, and 15.06 with 16 per requester (32 open) | `make test` (`top_read_throughput`, `top_read_throughput_deep`) |
| remote reads open at once | 32 | 32 open with 16 per requester, none refused | `make test` (`top_read_throughput_deep`, `top_read_slots_full`) |
| standard-cell area | at most 0.05 mm² | 0.0540 mm² (53,954 µm², 415,629 cells), missed, on commit `94070e5` with the voter's checked inputs and two checked outputs in; by unit in `doc/known_issues.rst` | `make synth` |
| SRAM macros | at most 28 KB (28,672 bytes) | 28,312 bytes in 35 macros (16,276 µm²) | `make synth` |
| clock | 450 MHz (2,222 ps) at the slow corner | met with 2 ps to spare by the layout estimate of synthesis, in the same flat run (-544 ps at worst with ideal clocks, before repair) | `make synth` |
| setup after layout, slow and fast corner | no negative slack at 2,222 ps | met in the three units laid out: +325.5 ps and +700.6 ps (`qtm_read_cmp_desc`), +56.6 ps and +569.9 ps (`qtm_fabric_tx`), +87.8 ps and +562.0 ps (`qtm_pio_voter`); the hub went through placement only, -13.9 ps at the slow corner before the clock tree | `make pnr PNR_CORES=2` |
| hold after layout, slow and fast corner | no negative slack | met in the same units: +55.9 ps and +21.0 ps (`qtm_read_cmp_desc`), +30.3 ps and +10.2 ps (`qtm_fabric_tx`), +54.3 ps and +13.2 ps (`qtm_pio_voter`) | `make pnr PNR_CORES=2` |
| DRC violations after routing | none | 0 in all three units, and 0 in `qtm_read_cmp_desc` and `qtm_access_table` on the design as committed | `make pnr PNR_CORES=2`, `make pnr-all PNR_CORES=2` |
| every net routed | no signal net without a wire, and the router's check passes | 0 of 2,790 nets (`qtm_read_cmp_desc`) and 0 of 3,791 (`qtm_access_table`), router's check passed in both; not measured in other units | `make pnr-all PNR_CORES=2` |
| routed netlist equal to the RTL | equivalence passes (exit 0) | passed for all three units, and for `qtm_read_cmp_desc` and `qtm_access_table` on the design as committed | `make pnr-eq`, `make pnr-all PNR_CORES=2` |
| routed unit netlist in its unit test | passes from unknown values | `access_table` passed on the routed `qtm_access_table` (7,272 lookups) | `make gate-unit PNR_TOP=qtm_access_table` |
| synthesized hub netlist in a top-level test | passes from unknown values | `top_pio_out` passed (3,402 cycles) | `make gate` |
| control outputs after reset from unknown values | every control output known | all known from the second reset cycle on, and 23,078 register bits with a reset known after reset (297 payload bits left out with reasons) | `make gate-reset` |
| stuck-at fault coverage of the voter and its checkers | at least 99% masked or flagged | missed: 94.6% (±1.0%) of an evenly spaced sample of 2,059 collapsed faults with three of the voter's outputs checked, 94.0% (±1.0%) with the first checked inputs, and 94.1% (±1.0%) of 2,060 with the stored phase bits of the leader FIFO, deadline entries and dissent copy, each measured without the others; the design with all of them and the run of every fault have not been measured | `make faultsim FAULTSIM_ARGS="--limit 2047" FAULTSIM_JOBS=2` |
| line and branch coverage | at least 90% of lines and branches in every RTL folder | met: every RTL folder at 92.6% of lines and 96.4% of branches or more (98.6% and 98.9% over the whole design), over the 314 tests that passed in the Verilator part of the last `make test` | `make coverage` |
| functional cover points | every cover point of the test plan | met: 76 of 76 hit in the same run | `make coverage` |

The clock figure is the estimate that synthesis makes with wires, clock tree
and port buffers. Its report with ideal clocks and no buffering
(`build/syn/paths.txt`) shows -544 ps at worst. The area and clock figures
are from `make synth` on commit `94070e5`. The merges after it (the
transmitter's one-hot ACK entry and flat allocation pick, the early report of
PIO writes and the check of the voter's request in the destination table)
have not been synthesized together. `make synth` on the first of them alone
gave 53,876 µm², the layout estimate met by 43 ps and -544 ps with ideal
clocks (`doc/known_issues.rst`, *Clock*).
`doc/known_issues.rst` gives the area of each unit and the units that would
have to change.

The layout figures are those of three units, each taken to GDS by `make
pnr` on two threads of a shared machine: `qtm_read_cmp_desc` (1,175 cells,
four register-file macros) in 5 minutes, with 271 µm² of standard cells
without fill on a 1,741 µm² die, `qtm_fabric_tx` (60,566 cells, three
macros) in 11 minutes, with 10,283 µm² of standard cells on a 22,569 µm²
die, and `qtm_pio_voter` (28,920 cells, no macro) in 6 minutes, with
4,975 µm² of standard cells on an 11,062 µm² die. The same figures came out
of the first runs with the output minimum delay at +10 ps, made on a more
heavily loaded machine in 10, 22 and 11 minutes. The hub
itself went through synthesis and placement (`make pnr PNR_TOP=qtm_top
PNR_TARGET=place PNR_CORES=2`, 29 minutes) and not further, so its summary
fails for want of the later reports. After placement it has 459,633
instances and 62,534 µm² of standard cells on a 0.194 mm² die, and misses
setup by 13.9 ps at the slow corner before the clock tree
(`tools/logs/pnr_qtm_top.txt`). `make gate` and `make gate-reset` ran on the
flat netlist of `make synth` (392,761 cells) in 2 minutes and 1 minute.
`make pnr-all` ran on `qtm_read_cmp_desc` and `qtm_access_table` only, on
the design as committed, in 21 minutes for both, and `make gate-unit` ran the
`access_table` test on the routed netlist of `qtm_access_table`. No other
routed netlist has been simulated. `make gate-check` confirmed that the
reset check fails on each of its two deliberate test bugs.
`doc/known_issues.rst` lists what the layout runs showed about hold, area
and macro placement.

`.ci/run` was measured on two cores (`taskset -c 0,1`) of this eight-core
machine, on a clean clone of commit `fa467e7` with an empty HOME, while the
other six cores were loaded. Lint, elab, `make formal` and `make mutants`
took 13 minutes. `make model`, then part of CI, stopped its message and
pipeline models at their five-minute limit, so the run failed there. `make
test` and `make coverage`, run after it on the same two cores, took 86
minutes: the simulator's 126 tests 330 s, and the Verilator coverage part
4,813 s, of which the builds took 4,314 s and the tests 4,266 s of CPU time.
Without the models the run would have taken about 99 minutes, against a goal
of 100 and a limit of 120. Since then `make model` runs outside CI, as the
requirements ask, and the nine seeds that took longest on two cores moved to
`dv/soak.list`, which saves about 13 minutes of CPU time. The tests added
since add some back. The two-core run has not been repeated on the design
as committed.

On the design as committed, `make lint`, `make elab` and `make formal` (18
runs, 85 s of wall time and 334 s of CPU time on eight jobs) passed in
`.ci/run` on a clean clone, one commit before the last fixes of the formal
harness and the mutant tests. `make mutants` on the design as committed, run
alone, killed 107 of its 109 faults, which are deliberate test bugs, and
waived 2 as equivalent with their reasons in the table. `make test` and
`make coverage` have not been run in full on it. In Verilator, without
coverage, the 149 unit tests of the list that are not soak tests all
passed on it, and so did 21 top-level tests (the latency, voter fault,
both-links stall, rebind, failover, join, throughput and deep-loss tests). The Verilator runs that were made are listed under
*Verification* in `doc/known_issues.rst`. The last full run of `.ci/run`
that passed was on an earlier design, in 45 minutes on eight cores.

`make test-sim-long` passed 74 of its tests and failed the three later seeds
of `top_failover_pio_latency_stall` (now expected to fail), in 4,062 s of CPU
time, when the list held 77 tests. The other top-level tests that the list
now holds passed in the simulator in the run of `.ci/run` above. The soak
run is given below.
Every test that is expected to fail has its reason in `doc/known_issues.rst`.

### Soak run

`make soak` ran on commit `fa467e7` (the design as committed). Its two
commands were run in parts, by test name, under `taskset -c 2-7` with two
jobs in all and a limit of 2,400 s or 3,600 s a test, on a shared
machine whose load average was 15 to 39, so the wall times are two to three
times the CPU times. Verilator used the optimized build of `tb_top`, not the
coverage build. The run was cut short at its time budget, so the table marks
the tests that were not run in each simulator. Every test that ran passed,
except `top_random_noreads_seed4` in Verilator, which fails as listed in
`doc/known_issues.rst`. Its Verilator figures come from a separate run of
the same build on the same commit. The simulator's figures for
`top_random_lossy_seed6` were read from its log and its process, because the
runner was stopped while it ran. A seed draws a different stimulus in each
simulator, so the cycle counts of one seed differ between the two.
`top_random_lossy_seed3` took 920 s of CPU time in Verilator, past the
runner's default limit of 900 s a test, so `make soak` now sets a limit of
3,600 s.

| Test | Simulator | Cycles | Wall s | CPU s | Verilator | Cycles | Wall s | CPU s |
|---|---|---:|---:|---:|---|---:|---:|---:|
| `top_random_seed1` | pass | 885,693 | 322 | 244 | not run | | | |
| `top_random_seed2` | pass | 809,331 | 258 | 219 | not run | | | |
| `top_random_lossy_seed4` | pass | 858,883 | 533 | 226 | not run | | | |
| `top_random_lossy_seed5` | pass | 867,303 | 735 | 302 | not run | | | |
| `top_random_lossy_seed6` | pass | 824,412 | 660 | 262 | not run | | | |
| `top_random_lossy_seed7` | pass | 882,066 | 698 | 352 | not run | | | |
| `top_random_lossy_seed8` | pass | 858,755 | 535 | 242 | not run | | | |
| `top_random_lossy_seed9` | not run | | | | not run | | | |
| `top_random_lossy_seed10` | not run | | | | not run | | | |
| `top_random_lossy_seed3` | pass | 860,362 | 505 | 217 | pass | 843,228 | 2,245 | 920 |
| `top_random_noreads_seed4` | pass | 344,812 | 326 | 155 | fails (expected) | 371,138 | 880 | 368 |
| `top_random_long_seed11` | pass | 170,059 | 184 | 91 | pass | 172,077 | 417 | 201 |
| `top_random_long_seed12` | pass | 164,316 | 228 | 109 | pass | 173,359 | 474 | 194 |
| `top_random_long_seed13` | pass | 186,517 | 297 | 125 | pass | 179,973 | 431 | 204 |
| `top_random_long_seed14` | pass | 159,578 | 221 | 82 | not run | | | |
| `top_random_long_seed15` | pass | 146,638 | 220 | 95 | not run | | | |
| `top_random_long_seed16` | pass | 173,719 | 233 | 103 | not run | | | |
| `top_random_story_seed21` | pass | 171,076 | 294 | 118 | not run | | | |
| `top_random_story_seed22` | pass | 160,727 | 262 | 112 | not run | | | |
| `top_random_story_seed23` | pass | 160,739 | 339 | 137 | not run | | | |
| `top_random_story_seed24` | pass | 148,832 | 267 | 109 | not run | | | |
| `top_random_story_seed25` | pass | 169,175 | 253 | 107 | not run | | | |
| `top_random_story_seed26` | pass | 160,714 | 187 | 78 | not run | | | |
| `top_random_story_seed27` | pass | 164,569 | 196 | 97 | not run | | | |
| `top_random_story_seed28` | pass | 167,864 | 226 | 112 | not run | | | |
