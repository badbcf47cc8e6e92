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
| `doc/measurements.rst` | the measured results in full, with what was run and on which commit |
| `doc/layout.rst` | the layout flow, its settings, and the gate-level test and reset check |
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
| `make pnr` | layout of every unit of the hub by the stock OpenROAD flow, several at once, each routed netlist proved equal to its RTL, then `make gate` and `make gate-reset`, and one table of every figure (outside CI, after `make synth`) |
| `make pnr-unit` | synthesis and layout of the one unit that `PNR_TOP` names, then its layout summary (outside CI) |
| `make pnr-report` | the layout summary of the last `make pnr-unit` run of `PNR_TOP` |
| `make pnr-eq` | equivalence of the last routed netlist of `PNR_TOP` against its RTL (outside CI) |
| `make gate-unit` | a unit test on the routed netlist of the last layout of its unit, from unknown values (outside CI) |
| `make gate` | `top_pio_out` on the synthesized hub netlist from unknown values (outside CI) |
| `make gate-reset` | the reset check on the synthesized hub netlist from unknown values (outside CI) |
| `make gate-check` | the reset check against its deliberate test bugs in `dv/gate/planted.tsv` (outside CI) |

The tools each target uses are listed in `tools/README.rst`.

### Layout

The hub synthesizes to about 410,000 cells, past the 40,000 at which the
requirements allow a layout unit by unit, so it is laid out unit by unit.
Every unit that `qtm_top` instantiates is laid out from the same
configuration and constraints (`syn/pnr/`), with the parameter values of its
instance, 21 layouts in all. Run `make synth`, then `make pnr`, which runs
the layouts several at once (two threads each by default), proves every
routed netlist equal to its RTL, runs `make gate` and `make gate-reset` on
the synthesized hub netlist, and fails if any of them misses. The hub as a
whole is not laid out (`make pnr-unit PNR_TOP=qtm_top` would do it).
`doc/layout.rst` gives the settings and the options.

## Measured results

Each figure names the make target that measured it. The full table, with the
commit each figure was measured on and what was not run, is in
`doc/measurements.rst`.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| PIO write to first flit, idle port | at most 12 cycles | 12 cycles | `make test` (`top_pio_latency`) |
| read throughput, 512-byte reads, both ports, 200-cycle memory | at least 14.4 payload bytes a cycle per port | 15.06 per port | `make test` (`top_read_throughput`) |
| remote reads open at once | 32 | 32, none refused | `make test` (`top_read_throughput_deep`) |
| standard-cell area | at most 0.05 mm² | missed: 0.0540 mm² (53,976 µm²) | `make synth` |
| SRAM macros | at most 28,672 bytes | 28,312 bytes in 35 macros | `make synth` |
| clock | 2,222 ps at the slow corner | met by 12 ps by the layout estimate, -984 ps with ideal clocks | `make synth` |
| layout of every unit | every net routed, no DRC violation, setup and hold met at both corners at the stated clock with both delays on every port, routed netlist equal to the RTL, gate-level test and reset check of the hub netlist | met: all 21 layouts, worst setup +32.3 ps and hold +2.8 ps | `make synth`, then `make pnr` |
| stuck-at fault coverage of the voter | at least 99% masked or flagged | missed: 93.7% (±1.0%) on a sample of 2,062 faults | `make faultsim FAULTSIM_ARGS="--limit 2047" FAULTSIM_JOBS=6` |
| line and branch coverage | 90% in every RTL folder | met: 93.0% of lines and 96.6% of branches or more | `make coverage` |
| functional cover points | all | 76 of 76 | `make coverage` |

Missed targets and every other known weakness are listed in
`doc/known_issues.rst`.
