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
with `make mutants`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design with and without its assertions, and the register header check |
| `make test` | every unit and top-level test in `dv/tests.list` in the simulator with assertions on, then every test again in a Verilator build with coverage |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line and branch coverage per RTL folder against 90%, and the functional cover points, from the Verilator run of `make test` |
| `make verilator` | every test of `dv/tests.list` in Verilator without coverage (outside CI) |
| `make model` | the rumur protocol models (outside CI) |
| `make synth` | full-size synthesis at the ASAP7 slow corner (outside CI) |

The tools each target uses are listed in `tools/README.rst`.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| PIO write to first flit, idle port | at most 12 cycles | 12 cycles, worst and mean of 40 packets | `make test` (`top_pio_latency`) |
| read throughput, 512-byte reads, both ports busy, 200-cycle slice memory | at least 14.4 `READ_RSP` payload bytes per cycle per port (90% of 7.2 GB/s) | 15.02 on port 0 and 15.06 on port 1, over 1,000 reads per port after warm-up | `make test` (`top_read_throughput`) |
| standard-cell area | at most 0.05 mm² | 0.0528 mm² (52,835 µm², 400,640 cells), missed | `make synth` |
| SRAM macros | at most 28 KB (28,672 bytes) | 27,760 bytes in 32 macros (16,029 µm²) | `make synth` |
| clock | 450 MHz (2,222 ps) at the slow corner | met with 61 ps to spare by the layout estimate of synthesis | `make synth` |
| stuck-at fault coverage of the voter | 99% | not measured | |
| line and branch coverage | at least 90% of lines and branches in every RTL folder | not yet measured by `make coverage` over the whole list; a partial report over 186 passing tests, the three replicator tests not yet run, had every folder at 92% of lines and 97% of branches or more (98.3% and 98.9% in all) | `python3 dv/coverage_report.py --partial` |
| functional cover points | every cover point of the test plan | 69 of 76 hit in the same partial report | `python3 dv/coverage_report.py --partial` |

The clock figure is the estimate that synthesis makes with wires, clock tree
and port buffers. Its report with ideal clocks and no buffering
(`build/syn/paths.txt`) shows -3,723 ps on a path from one register in the
destination table (`wr_node_q`), which also drives the 64 write-mask pins of
its register-file macro, a net that is buffered only by repair. Place and
route has not been run, so no figure after layout exists yet. The area
misses its target after two rounds of reduction in the read comparator, and
`doc/known_issues.rst` says where the rest of it lies.

All figures were measured on the design as committed. `make test` runs 204
tests in the simulator, of which 4 are expected to fail and are listed in
`doc/known_issues.rst`, and then all of them in Verilator, where 11 more are
expected to fail and are listed there too. `make mutants` runs
31 one-line faults (29 killed, 2 waived as equivalent with their reasons in
the table).
