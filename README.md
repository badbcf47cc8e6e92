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
          |         ^            |         ^            |         ^
   +------v---------+------------v---------+------------v---------+------+
   |  qtm_slice_port x3: op queue, PIO responses, memory manager, timers  |
   +------+---------------------------------------------------^----------+
          | ops                                               | writes, read values
   +------v--------+  local   +---------+            +--------+---------+
   | qtm_pio_voter +--------->| qtm_csr |<-- APB     | qtm_replicator   |
   | (duplicated   |          +---------+            | one writer/slice |
   |  decision)    |                                 +--^-----------^---+
   +------+--------+     +---------------+              | ops       | words
          | voted ops    | qtm_membership|      +-------+-------+ +-+-------+
   +------v--------+     | qtm_selfcheck |      | qtm_rx_accept |<| qtm_buf |
   | qtm_tx_node   |     |  -> halt_o    |      | seq state,    | | 16 KB   |
   | 256 dest.     |     +---------------+      | access table  | | SECDED  |
   +--+---------+--+                            +--^---------^--+ +-^-------+
      |         |             ACK requests         |         |      | staging
   +--v-----+ +-v------+ <-------------------------+  +------+------+-+-----+
   | fab_tx0| | fab_tx1| <--- received ACKs ------- | fab_rx0 | fab_rx1     |
   +---+----+ +---+----+                            +----^----+----^--------+
       v          v                                      |         |
    fabric 0 tx  fabric 1 tx                      fabric 0 rx  fabric 1 rx
```

## Features

Built and tested in this release:

- Three slice ports with 64-bit AXI4 PIO subordinates (16-entry parity
  queue, posted writes, invalid accesses answered SLVERR after the vote) and
  256-bit AXI4 memory managers (32 reads outstanding, read and write timers,
  soft reset and force-clear).
- The PIO voter: leader FIFO of 16 ops, dissent register, programmable skew
  limit up to 1 ms, the outcome table for TMR, DMR and simplex with the
  probation vector, one read value to every slice behind the read-value
  fence, duplicated compare and decision logic checked by two-rail checkers.
- Two fabric transmitters with a shared 256-node destination table:
  sequence numbers, incarnation and sync, 32 unacknowledged packets each
  (four kept for PIO), CRC-32, retry on the same port then the other,
  destination down, link stall failover.
- Two fabric receivers and the acceptance pipeline: CRC check, header
  checks, payload staging, duplicate rejection with per-source state for 256
  nodes, RESYNC and DENIED answers, the 512-window access table with parity.
- The shared 16 KB buffer with address-folded SECDED, seven client ports and
  32 slots, and the replicator that writes every inbound op to every live
  slice in one order.
- Membership (live mask, probation, policy, vote-out serialization),
  self-check (freeze of both fabric outputs within two cycles, sticky
  `halt_o`), and the APB4 register block with counters and first-error
  capture. The C register header is `include/qtm_regs.h`.

Not in this release: the read comparator (inbound remote reads), the
rendezvous and interrupt unit (inbound interrupts, `irq_o`, rendezvous
reflection), and joins. The specification describes them, and
`doc/known_issues.rst` lists what is missing.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | the specification: ports, packets, protocol, voting, registers |
| `doc/registers.rst` | the register map (included in the specification) |
| `doc/design_review.rst` | faults found in the plan, their fixes and the tests that cover them |
| `doc/protocol_models.rst` | the rumur models of the link protocol and the acceptance pipeline |
| `doc/test_plan.rst` | the top-level tests and cover points |
| `doc/known_issues.rst` | known issues, missed targets and features not yet built |
| `tools/README.rst` | the tools behind each make target and their versions |

## Running

The test command is `make lint test elab`, which `.ci/run` calls together
with `make mutants`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design with and without its assertions, and the register header check |
| `make test` | every unit and top-level testbench in `dv/tests.list` in the simulator, with assertions on |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make model` | the rumur protocol models (outside CI) |
| `make synth` | full-size synthesis at the ASAP7 slow corner (outside CI) |

The tools each target uses are listed in `tools/README.rst`.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| PIO write to first flit, idle port | at most 12 cycles | 12 cycles, worst and mean of 40 packets | `make test` (`top_pio_latency`) |
| standard-cell area | at most 0.05 mm² | 0.0337 mm² (33,712 µm², 246,935 cells) | `make synth` |
| SRAM macros | at most 28 KB (28,672 bytes) | 27,024 bytes in 28 macros (15,700 µm²) | `make synth` |
| clock | 450 MHz (2,222 ps) at the slow corner | met with 13 ps to spare by the layout estimate of synthesis | `make synth` |
| read throughput | 90% of 7.2 GB/s per port | not measured, the read comparator is not built | |
| stuck-at fault coverage of the voter | 99% | not measured | |

The clock figure is the estimate that synthesis makes with wires, clock tree
and port buffers. Its report with ideal clocks and no buffering
(`build/syn/paths.txt`) shows -2,699 ps on one register in the destination
table that drives the 64 write-mask pins of its register-file macro, a net
that is buffered only by repair. Place and route has not been run, so no
figure after layout exists yet.

All figures were measured on the design as committed. `make test` runs 88
tests, of which none is expected to fail, and `make mutants` runs 27 one-line
faults (26 killed, 1 waived as equivalent with its reason in the table).
