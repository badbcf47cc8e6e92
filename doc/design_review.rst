Design review
=============

The plan of the hub was reviewed before any design work, against the
requirements only, by working concrete cases through it: operations that
meet on the same state, full queues, errors and resets in mid-operation, and
the budgets recomputed. Each fault below was shown with its failing case, and
the plan was fixed before the RTL was started. Rows 15 to 19 come from a
second review of the fixed plan. Rows 20 to 29 come from a review of the
remote read path, the interrupt ring and joins as specified and built, made
from the requirements, the plan, the specification and the stated
implementation choices, without the RTL. Rows 30 to 36 come from the work that
let 32 remote reads stay open, and were found by tests and by reading the
RTL. Rows 37 to 42 are faults in the transmitters that failing tests found
after the RTL was built, row 43 is one in the inbound path, and rows 44 and 45
are transmitter faults that were listed as known issues. Rows 46 to 54 are
classes of stuck-at fault in the voter and its checkers that ``make
faultsim`` showed escaping, or that were found by reading the voter, and row
55 is a comparison rule found by reading. The counts of escaped faults that
these rows give are those of ``make faultsim FAULTSIM_ARGS="--limit 8191"``
before and after the change. Row 56 is a fault in the slice memory port that
a failing test found, and rows 57 and 58 are transmitter faults that
failing tests found. Row 59 is a fault of the read scoreboard, not of the
design, that a failing test showed as a breach of the first invariant. Rows
60 to 62 are transmitter faults that failing tests and a reading of the
transmitters found, where one waiting packet held packets of other
destinations or of the other port. Rows 63 to 69 come from a review of the
specification change that fixed them, made from the specification without
the RTL and before the RTL was committed. Rows 70 to 77 come from a review of the
specification of the voter's self-check redesign, worked by hand from the
requirements, the plan and the specification, without the RTL or any
simulation. Row 78 is a transmitter fault that a failing test found and a
directed test then reproduced. Row 79 is a fault of the destination table
that a failing test found, row 80 one found by reading the voter and the
table, and rows 81 to 83a come from a review of the specification of row
79, made from the specification without the RTL and before the RTL was
committed. Rows 84 to 86 are transmitter faults in the hand-over of read
responses between the ports, found by failing tests and by reading the
transmitters. Rows 87 to 89 and 89a to 89d come from a review of the
specification of row 84, made from the specification without the RTL and
before the RTL was committed. Row 98 is the area of the transmitters' ACK timers, which a
synthesis of the transmitter alone measured, and rows 99 to 101 come from a
review of the specification change that fixed it, worked from the
requirements, the plan and the specification without the RTL. The rules
that the fixes introduced are stated in the interface specification.
Rows 94 and 95 were found while the first check modules of
the voter's outputs were built, by reasoning about the fault list and from
the synthesis report of ``make faultsim``.
Rows 104 and 105 are timing faults that the ideal-clock report of ``make
synth`` showed. Row 130 is one more, measured again with ``make synth-unit``
on the transmitter alone. Row 131 is a transmitter fault that was listed as a known
issue and that a directed test then measured. Rows 132 to 134a come from a review of the specification
change of row 131, made from the specification without the RTL. Row 109 is a testbench fault that a failing test showed.
Rows 90 and 91 were found while the voter's checked inputs were
built and the escaped faults of the leader FIFO were traced.
Rows 140 to 142 are layout faults that the layouts of every unit and a
floorplan of ``qtm_buf`` showed. Row 135 was
found by running the hub in four states, and row 136 by comparing the
interface specification with the register map. Row 120 is an escape
of the leader FIFO that ``make faultsim`` had counted, and row 121 a latent
fault of the voter's parity checks found by reading the voter. Rows 110
to 114 were found while the rest of the checked inputs were built, by
reading the consumers and the execution stage.
Rows 125 to 129 come from a review of the specification of the replicator
writers' beat queues, made from the requirements, the plan and the
specification without the RTL, while the RTL was being written.
Rows 115 to 119 were found while the remaining checked outputs of the
voter were built, by reading the consumers, and row 118 by a failing unit
test. Row 119a was found by reading the consumers when the checked inputs
and the checked outputs were merged.
Row 151 was listed as a known issue after a reading of the ACK stage, and
directed tests then reproduced it, row 152 was found by reading the
transmitters while it was fixed, and rows 153 and 154 were found by working
every state of an acknowledged entry that is not yet free through the fix
of rows 151 and 152 with the RTL. Each was then reproduced by a unit test.
Rows 155 and 156 are transmitter faults that directed tests reproduced at
the top level and in the transmitter testbench. Rows 157 to 160 come from a
review of their fix, worked cycle by cycle through the RTL, in which row 157
was also run in a testbench of the drain alone. Row 161 was found by a unit
test of the fix, and row 162 by a sweep of destination failures over the
places where a packet can wait. Rows 163 to 165 come from a review of the reset
pulse of row 158, worked through the RTL, in which row 163 was also run in
a scratch copy of the transmitter testbench.
Rows 166 to 171 are faults of the layout flow. Row 166 was found when plain
``make pnr`` was run from a clean clone, row 167 by its failure, rows 168
to 170 by reading the floorplan and the layout summary while row 167 was
fixed, and row 171 by the first run of the check of row 169 over all 21
layouts.
Rows 172 to 174 come from an attempt to make ``make pnr`` pass where it
should fail, with deliberate test bugs in copies of the tree.

"Not yet written" means that no test or run covers the case yet. The named
tests are entries of the test list, and each passed when this table was last
updated, except those that a row says fail, which are listed in *Known
issues*. The model runs are those reported in *Protocol models*.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 31 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - In TMR, slice 2 lags by 300 µs. Slices 0 and 1 present a doorbell or a
       ring consumer write, the op runs at majority, and memory that slice 2
       is still reading changes under it. Slice 2 diverges and is voted out
       although healthy.
     - critical
     - An op executes only once every live slice has presented it or has
       been voted out. PIO latency is counted from the last live slice's W
       handshake.
     - ``top_lag_within`` (no packet leaves before the last live slice has
       presented its op, nobody voted out), ``pio_voter``,
       ``top_read_write_order`` (a remote read of bytes that an inbound write
       changes, in both orders)
   * - 2
     - The interrupt ring is full, so an ``INTERRUPT`` is refused without an
       ACK. The sender's next packet, the response to a pending PIO read, is
       then out of order and dropped. The slices wait on that read forever,
       never free the ring, and the sender takes the path down.
     - critical
     - Acceptance never waits for a resource that only software frees. A full
       ring accepts the ``INTERRUPT``, drops and counts its entry and leaves
       an overflow entry in the reserved last slot. A PIO remote read has a
       response timer that ends in ``SLVERR``.
     - ``top_ring_full`` (the ring fills while a PIO remote read is
       pending; nothing is refused, the overflow entry appears and the read
       completes), ``rdv_irq``
   * - 3
     - The reference slice stalls while the other two, ahead of it, wait with
       ``rready`` low, so all three read timers expire together and TMR
       halts. Also, after a reference vote-out followed by a probation
       vote-out, a slot was released with data that the only live slice had
       not matched.
     - critical
     - A read timer runs only while its slice owes data. A live slice that
       matched every stored word replaces a reference that leaves. A slot is
       released only if every surviving slice wrote or matched every stored
       word, otherwise it is fetched again.
     - ``read_cmp_stall``, ``read_cmp_promote``, ``top_reference_stall``,
       ``top_reference_promotion``, ``top_read_lag_timeout``
   * - 4
     - A ``READ_REQ`` is denied and the ``DENIED`` ACK is lost. The retry is a
       duplicate and is acknowledged as delivered, so the PIO read never gets
       a response, or a denied ``WRITE`` looks delivered.
     - critical
     - A denial puts the source's receive record in a denied state that
       answers every later packet of that incarnation, duplicates included,
       with ``DENIED``. The sender takes the destination down and fails its
       packets with an error entry.
     - ``top_denied_ack_lost``, ``rx_accept`` (denial and the error
       state), and the message model with its variant without the error
       state (*Protocol models*, Results)
   * - 5
     - One end is reset while the other keeps sending from sequence 40000.
       The reset end expects 0, treats the packets as duplicates and
       acknowledges them without delivering them. After a destination goes
       down there is also no way to agree on a sequence number again.
     - critical
     - Streams carry an 8-bit incarnation and a sync flag. A sync packet of a
       newer incarnation, or one reaching an unsynchronized record, starts
       the stream. Any other mismatch is answered ``RESYNC`` and the sender
       goes down until software resets the destination.
     - ``top_reset_global`` (hub reset in mid-traffic with peers that keep
       sending), ``top_peer_reset``, ``rx_accept`` (sync and incarnation
       rules), ``fabric_tx_answers`` (``RESYNC`` takes the destination
       down), ``top_quiet_enable``, and the message model (*Protocol
       models*, Results), which also found that a receiver reset needs a
       quiet period before the hub is enabled
   * - 6
     - A ``READ_REQ`` is accepted one cycle before a ``WRITE`` to the same
       bytes. Slice 0 serves the read first and slice 1 the write first, so
       the copies differ and a healthy slice is voted out or the hub halts.
     - critical
     - Inbound reads and writes reach each slice in acceptance order in both
       directions. A retried read response may include later writes.
     - ``top_read_write_order`` (a read and a write to the same bytes from
       two sources one cycle apart, in both orders)
   * - 7
     - A node writes 64 bytes and then returns a PIO read value. Slice 0 has
       the write's B and slice 1 does not when both get the value, so their
       next reads of those bytes differ.
     - critical
     - A read value reaches a slice only after that slice has completed every
       inbound op accepted before the value was taken.
     - ``top_read_after_write`` (inbound write, then a PIO read value from
       the same peer, with one slice's memory 400 cycles slow)
   * - 8
     - A join starts after a slot was freed whose write some live slice has
       not finished, so the joining slice gets another packet's data or
       misses the op. A joining slice that presents its marker early lost its
       next ops, and a stalled joining slice stopped the replicator for all.
     - major
     - Joins start at an op boundary and software copies memory only after
       the join is reported started. Ops after the marker wait for the
       commit. Each slice has its own writer, so a slow slice only holds
       slots.
     - ``top_join`` (join under inbound writes, interrupts and a
       rendezvous, memory copied after join-started), ``top_join_stall``,
       ``top_join_force_clear``, ``top_join_fail_commit_first``,
       ``top_join_fail_marker_first``
   * - 9
     - An access-table parity error drops the packet without an ACK. The bad
       bit stays, so every retry fails and later packets from that source
       wait behind it.
     - major
     - The parity error also queues an error entry so that software rewrites
       the window and the retry succeeds. Only that source waits.
     - ``top_acc_parity`` (a window committed with bad parity while its
       writes are in flight, read back and committed again, after which the
       retries succeed and the other peer is not held up), ``rx_accept``
   * - 10
     - A slice-port soft reset is taken with AXI transactions outstanding,
       and stale B and R responses are matched to the rejoining slice's new
       transactions.
     - major
     - The soft reset takes effect only when the manager has no transaction
       outstanding.
     - ``top_soft_reset`` (soft reset after a write-timeout vote-out with
       B responses held), ``slice_port`` (soft reset waits for outstanding
       reads)
   * - 11
     - With one buffer port per client group the comparator gets one access
       per cycle where it needs 2.7, and a shared drain port gives about 0.89
       words per cycle where 0.90 are needed.
     - critical
     - Seven client ports: one per slice for the comparator, one drain port
       per transmitter, one for receive staging, one for the replicator.
     - ``top_read_throughput`` (15.0 ``READ_RSP`` payload bytes per cycle on
       each port, which needed the comparator ports to win a buffer bank over
       the drains)
   * - 12
     - Destination and sequence tables in single-port RAM need two cycles per
       read-modify-write. An ACK ahead of a PIO allocation lengthens the
       12-cycle path, and acceptance runs at half a header per cycle with no
       bypass for back-to-back headers from one source.
     - critical
     - Both tables are one-read, one-write register files with masked writes,
       two nodes a word, pipelined with a same-node bypass. PIO allocation
       has priority.
     - ``rx_accept`` (back-to-back headers from one source on both ports),
       ``top_back_to_back``, ``top_pio_latency``, ``fabric_tx_latency``
       (5 cycles in the transmitter), ``top_accept_pairs`` (copies from one
       source 1 to 4 cycles apart), and the acceptance pipeline model
       (*Protocol models*, Results), which showed that bypasses for headers
       two and three cycles apart are needed as well
   * - 13
     - A PIO packet on a port busy with a 33-beat read response waits for
       it, and if read reservations hold all 32 table entries it waits about
       230 cycles.
     - major
     - Four table entries per transmitter are kept for PIO packets, which go
       first at a packet boundary. Packets are not interleaved. The 12-cycle
       limit applies to an idle bound port, and a busy one adds at most 34
       beats.
     - ``top_pio_latency`` (idle port), ``top_pio_latency_busy`` (ports
       busy with ACKs), ``top_pio_latency_rsp_load`` (a port busy with read
       responses, with PIO packets to the requester and to another node),
       ``fabric_tx_read_pio_other``, ``fabric_tx_read_pio_other_burst`` (two
       PIO packets held behind older responses do not block a third to
       another node, see row 38)
   * - 14
     - A requester that sends reads on both ports gets every response on its
       bound port, so the other port carries only ACKs.
     - minor
     - One port per node pair keeps the order. The throughput target is
       measured with requesters bound to both ports, and the specification
       states this.
     - ``top_read_throughput`` (requesters bound to both ports)
   * - 15
     - In TMR a faulty slice presents an extra PIO op and the two healthy
       slices present nothing. At the skew limit both healthy slices would be
       voted out as laggards.
     - critical
     - With three live slices, a lone presenter at the skew limit is voted
       out and its op discarded. With two live, a lone presenter with the
       probation bit is voted out and its op discarded, an absent slice with
       the probation bit is voted out and the op executes, and otherwise the
       hub halts.
     - ``top_lone_write``, ``top_dmr_lone_presenter``,
       ``top_dmr_lone_absent``, ``top_dmr_lone_none``, ``pio_voter``
   * - 16
     - The ACK of a ``READ_RSP`` is lost. The replay fetches the range again
       after the slices reused those buffers, the copies differ, and a
       healthy slice is voted out or DMR halts.
     - critical
     - A mismatch on a replay never votes out a slice or halts. The replay
       sends the majority data, or an error ``READ_RSP`` without payload if
       there is no majority.
     - ``top_replay_mismatch``, ``top_replay_mismatch_tmr``,
       ``read_cmp_replay``
   * - 17
     - After a reference vote-out the repeated fetch has no place in the
       inbound order, so a later write to the same bytes lands between the
       two fetches on one slice only.
     - critical
     - Every repeated fetch is appended to the inbound order as a new read,
       with a queue entry kept in reserve for it, so it falls between the
       same writes on every live slice.
     - ``top_refetch_order``, ``read_cmp_verdict``
   * - 18
     - A slice dies with memory transactions outstanding. Its soft reset
       waits for them and never completes, so the slice can never rejoin.
     - major
     - A force-clear command, allowed only while the slice is neither live
       nor joining and its link controller is held in reset, clears the
       outstanding counts and pending AXI outputs and completes the soft
       reset at once.
     - ``top_force_clear``, ``slice_port`` (force-clear with responses
       outstanding)
   * - 19
     - The first packet of a stream, the sync packet, is lost. The next
       packet arrives without the sync flag at an unsynchronized record, is
       answered ``RESYNC``, and the destination goes down.
     - major
     - After an incarnation change the sender sends only the sync packet to
       that destination and holds every later one until the sync packet is
       acknowledged ``OK``, so the loss is recovered by retry.
     - ``top_sync_loss`` (sync packet dropped after enable and after a
       destination reset), ``fabric_tx_lossy``, and the message model with
       its variant without the sync hold (*Protocol models*, Results)
   * - 20
     - Two requesters on different ports each lose their first (sync)
       ``READ_RSP``. Their later responses wait behind the sync packet and
       keep their slots, the requesters keep reading until all 32 slots are
       held, and the replays of the two sync packets find no slot. Nothing
       retries, and the hub hangs.
     - critical
     - Two slots were kept for the comparator's replays. Row 36 replaced
       this with a borrowed slot.
     - ``top_replay_slot_starve``, ``buf``
   * - 21
     - PIO read values went straight to the replicator while accepted packets
       passed through the interrupt unit's queue, so a ``WRITE`` accepted
       one cycle before a register read value could reach the inbound order
       after it, and a fast and a slow slice read different bytes.
     - critical
     - Read values enter the interrupt unit's input queue with the accepted
       ops, in the order they were taken, and the replicator takes that one
       ordered stream.
     - ``top_reg_read_after_write``, ``rdv_irq``
   * - 22
     - A late ``ACK OK``, a destination down or a destination reset frees a
       transmitter entry while its replay is in flight. The replay's answer
       then sends another packet's data or loses its slot.
     - critical
     - None needed in the RTL: an entry with a replay in flight is not freed
       by an ACK, and a failure only marks it. When the answer arrives the
       entry is failed and the slot freed without sending. An assertion
       checks that a waiting entry is never reloaded.
     - ``top_replay_late_ack``
   * - 23
     - A slice that stops answering holds the retirement of inbound ops. With
       the old reset value of the memory timeouts (65,536 cycles) the
       inbound queue stays full long enough for every sending peer to give
       up (28,672 cycles with the reset values) and take this node down.
     - critical
     - The reset value of both memory timeouts is now 8,192 cycles, and the
       register guide tells you to keep them below the peers' give-up time.
     - ``top_join_stall_rate`` (a joining slice stalls while both peers
       send), ``top_live_write_stall`` (a live slice withholds B under writes from
       both peers, with the timeouts at their reset values),
       ``top_join_write_stall`` (a joining slice does the same).
       ``top_join_write_stall_channel`` and ``top_live_write_stall_channel``
       (the slice holds AW and W low instead, row 56)
   * - 24
     - A stream of accepted ops every cycle put off hub events and
       reflection blocks without bound, so an ``INTERRUPT`` accepted after a
       vote-out reached the ring first and a rendezvous round blocked the
       slices' PIO streams.
     - major
     - Once an inserted op is due, at most three accepted ops pass ahead of
       it. It then takes the next place, and acceptance is refused for that
       cycle if its queue is full.
     - ``rdv_irq`` (the bound), ``top_ring_stream_events`` (the bound at the
       top level, with acceptance taking about one packet a cycle).
       ``top_ring_event_order`` passes but does not reach the bound
   * - 25
     - During a link stall a requester still bound to the down port keeps its
       read credits in that port's table, which then always has packets to
       hand over, and the coarse hold keeps the live port's PIO packets
       waiting past 34 beats.
     - major
     - The hold is kept per destination. When the live port loads a new
       packet, the down port records which of its own entries go to the
       same node, and the new packet waits only while one of them still has
       to reach the live port. Packets to other nodes, PIO packets first,
       leave at once.
     - ``top_link_stall_pio_reads``
   * - 26
     - A join commits while a read is open. The new slice fetched nothing for
       that slot but was counted at the verdict, so it was voted out for a
       miscompare it never made, or the wrong rule applied.
     - major
     - Each slot records the slices live when its read entered the inbound
       order, and the verdict counts only those still live. The replicator
       skips the read for any other slice.
     - ``top_join_read_open``
   * - 27
     - The reserve of inbound entries for repeated fetches could fall one
       short when a ``READ_REQ`` was accepted with free entries one above the
       reserve.
     - minor
     - The replicator held the reserve plus two entries for replays plus one
       for a read taken the cycle before. Row 30 removed the reserve.
     - ``replicator``
   * - 28
     - A rendezvous-done entry could be lost when the shared event queue of
       eight was full.
     - minor
     - The rendezvous-done entry has a register of its own ahead of the
       event queue. A later round's entry replaces an unwritten one with the
       newer sequence number.
     - ``top_ring_event_burst``
   * - 29
     - The specification still said that ``READ_REQ`` and ``INTERRUPT`` are
       dropped and that joins are reserved.
     - minor
     - The notes and the release table were rewritten.
     - none needed
   * - 30
     - Requesters on both ports keep 16 reads each in flight. Acceptance
       refuses a ``READ_REQ`` at about 29 open reads, because the inbound
       queue keeps an entry for every undecided slot and two for replays,
       two slots are kept for replays, and receive staging and the
       comparator hold idle slots in their offers. The requesters' go-back-N
       retries cut their rate to about 2.5 bytes a cycle.
     - critical
     - The queue keeps no reserve, since its ops retire without waiting on
       any verdict, and a repeated fetch goes first. Receive staging takes
       slots only while more than six are free and hands its unused ones
       back while at most three are. The comparator asks for a slot only
       while a replay waits.
     - ``top_read_throughput_deep`` (16 reads per requester, 15.06
       ``READ_RSP`` payload bytes per cycle on each port), ``buf``,
       ``replicator``
   * - 31
     - A slice is voted out, or returns an R error, while its comparator
       buffer request waits for a bank. The request is withdrawn, which the
       buffer's port rules forbid, and a reference's write granted later
       could land on the new reference's word.
     - major
     - The request stays until granted, its word is kept in the slice's
       fetch queue and its result is dropped. A departed slice's waiting
       write holds back every takeover and the verdict of its slot.
     - ``read_cmp_leave``
   * - 32
     - A takeover by a new reference that meets a bank held by another client
       had never been run.
     - minor
     - None needed in the RTL.
     - ``read_cmp_promote_contend``
   * - 33
     - At a join start the replicator took nothing for about two cycles,
       repeated fetches included.
     - minor
     - Repeated fetches are taken while a join starts. The joining writer
       starts in any cycle with no ring entry staged.
     - ``replicator`` (a join started in a cycle with a repeated fetch
       offered)
   * - 34
     - A joining slice steps over a read it does not fetch in the cycle in
       which an earlier write's B arrives. Its completion count misses one,
       and the inbound queue never drains.
     - critical
     - The step waits until the slice's writes have their B, as a handover
       does.
     - ``replicator``
   * - 35
     - An unaligned read whose tail fits in its last beat held R for one
       cycle to push the tail word, 0.800 R beats per cycle on 100-byte
       reads.
     - minor
     - The tail word is pushed from registers beside the next slot's first
       beat.
     - ``read_cmp_stream_tail`` (1.000 R beats per cycle)
   * - 36
     - With no slot kept for replays, the first ``READ_RSP`` to a node is
       lost, its later responses wait behind it in the destination table
       and every slot is held by decided responses, so the replay finds no
       slot.
     - critical
     - A waiting replay takes the next freed slot ahead of the other ports.
       After 32 cycles without one it borrows the slot of a decided response
       that is not released yet, which is fetched again into that slot once
       the replay has left.
     - ``read_cmp_lend``, ``top_replay_slot_starve``
   * - 37
     - Each outstanding entry was resent on its own ACK timer. A packet first
       sent while an older packet to its node waited for its resend got a
       timer ahead of the older one, went first in every later round, was
       dropped as out of window each time, and took the destination down.
     - critical
     - Resends go in rounds per destination. Only the oldest unacknowledged
       packet decides a round, younger packets whose timers ran out follow
       it in sequence order, and new packets to the node wait behind them.
       The outstanding table keeps the order of each destination's packets
       for this.
     - ``fabric_tx_resend_round`` (bursts of 20 to 24 packets to a node on
       each port with one packet lost twice, one ACK lost, every first ACK
       lost), ``top_random_noreads_seed4``, ``top_ack_timer_backpressure``,
       ``top_rebind_stall_order``
   * - 38
     - Packets that must wait behind older packets to their node (two PIO
       packets behind queued read responses, or new packets behind a resend
       round) filled both new-packet registers, and a PIO packet to another
       node waited 58 beats behind them.
     - major
     - A packet that must wait leaves its register and is parked in its
       table entry. It is sent through the retry register once the older
       packets to its node have left.
     - ``fabric_tx_read_pio_other_burst``, ``fabric_tx_round_other``
       (a PIO packet to another node leaves 6 cycles after its request while
       ten packets to a node wait behind a round)
   * - 39
     - At a packet boundary every queued ACK, up to four, and any ACK queued
       meanwhile, went ahead of a waiting packet, where *Limits* counts one
       ACK at each boundary.
     - minor
     - While another packet waits, at most one ACK is sent ahead of it at
       each boundary.
     - ``fabric_tx_ack_boundary`` (sixteen ACKs requested with two 512-byte
       responses and a PIO packet to their node queued)
   * - 40
     - A late ``ACK OK`` arrived while its response was being fetched again.
       It was counted as stale, the replay was sent, and the requester got
       the response a second time.
     - minor
     - An ACK also matches an entry that is queued to be sent again. It marks
       the entry acknowledged, and the replay's verdict then frees the entry
       and its slot without sending.
     - ``fabric_tx_read_replay`` (a late ACK during a 600-cycle replay)
   * - 41
     - A port stalled after the first beat of a packet while a resend waited
       in the retry register. Once the port was marked down, the resend was
       handed over only after the packets relayed from the stalled link, and
       those waited for the action stage, which waited for the retry
       register. Nothing more reached the destination.
     - major
     - While its port is down the action stage no longer waits for the
       retry register, which it does not load then, and a resend in that
       register goes to the peer ahead of the relays, which are younger.
     - ``top_stall_partial_order_down`` (top-level test)
   * - 42
     - A packet was taken into a port's beat pipeline behind a held beat,
       and its destination was then reset or taken down. The table failed
       the packet, but its first beat still became valid on the link after
       the command and the packet was delivered.
     - major
     - Each transmitter tracks the destination of every table packet from
       its scheduling to the output register. A packet whose destination
       fails in that time is dropped there, unless its first beat is already
       valid on the link. Its beats still retire it in order, and the table
       fails it as before.
     - ``top_retry_dest_reset`` (a retry behind a held ACK when its
       destination is reset), ``top_handoff_dest_reset`` and
       ``top_handoff_dest_down`` (a resend whose first beat is already valid
       completes, is counted failed and may arrive once)
   * - 43
     - With both links full of long writes, receive staging and the
       replicator met in one buffer bank about one cycle in eight, and each
       lost half of those cycles. A replicator writer holds only the words
       that the buffer's read latency covers, so every refused fetch left an
       idle W beat at each slice. The writers fell behind the links, the
       slots ran short, and staging dropped writes whose retries cost the
       peers an ACK timeout. After a stalled joining slice was dropped, slice
       0 was written at 19.58 bytes a cycle against 26.72 before the stall.
     - major
     - Receive staging steps aside for one cycle when the replicator wants
       its bank, as a drain does for a comparator port, and absorbs the
       cycle in its word queues. The writers' word queues stay at five
       words. A synthesis of the buffer alone, run outside the make
       targets, grew by 14 µm² and one register, with the clock still met
       by the layout estimate.
     - ``top_join_stall_rate``
   * - 44
     - Software rebound a node while a ``READ_RSP`` to it was on the old
       port. The next packet to the node went to the new port's table,
       started at once and arrived first, and the node dropped it and the
       packets behind it as out of window. Each table's resend rounds kept
       only its own packets in order, so the rounds never recovered and
       eight packets failed although none was lost. A response reserved in
       the old port's table and released after the rebind could be
       overtaken in the same way.
     - critical
     - A destination's packets are held by one transmitter at a time. The
       destination table asks both transmitters whether they hold a packet
       to the node, and a packet waits while the other one does. A response
       sent through the other port also waits for its own transmitter.
     - ``top_rsp_rebind_order``, ``top_rsp_rebind_port``,
       ``top_rebind_wait`` (a rebind while the old port's copies are held)
   * - 45
     - A read response waited at its transmitter's input while a failover
       rebound its destination. It kept the port decided by the destination
       table before the failover and was sent on the old port.
     - minor
     - The transmitter's input follows a rebind of the waiting response's
       destination to either port.
     - ``fabric_tx_read_rebind_wait`` (a response held at port 0's input
       while its node fails over to port 1)
   * - 46
     - A wrong leader FIFO entry, or a fault in the read of the head entry,
       was shown to the join logic at the decision, and its parity was
       checked only when execution took the op. With execution busy, the
       freeze came 7 cycles after the op was shown.
     - major
     - The parity of the head op is checked at the decision, so the hub
       freezes within three cycles of the op being shown.
     - ``pio_voter`` (case ``late_head_parity``). The leader FIFO entries
       went from 681 to 103 escaped faults, and 90 are left after row 50
   * - 47
     - The rendezvous data path (the per-slice data registers, the buffer of
       decided ops and the per-slice register write data) carried no parity,
       so a stuck bit wrote a wrong proposal.
     - major
     - Each slice's data carries its own parity from capture to the register
       write, where it is checked, and the choice of each slice's data is
       made by both cores and compared.
     - ``pio_voter`` (case ``late_rendezvous_data``). The data path went
       from about 520 escaped faults to 2 on its parity registers and 13 on
       the output lines
   * - 48
     - The execution stage's register access fields (write flag, offset,
       data and strobes) had no check.
     - major
     - A parity bit over these fields is set when the op is loaded and
       checked while the access is offered.
     - ``make faultsim``, in which no escaped fault reaches these
       registers first after the change
   * - 49
     - The read value and its length had no check between the response and
       the slices.
     - major
     - The parity of the value is predicted from the bytes of the response
       that survive the lane shift, and the access size has its own parity.
       Both are checked while the value is offered.
     - ``pio_voter`` (case ``late_read_value``). The read value register
       went from 80 escaped faults to 21
   * - 50
     - The vote-out, reason, halt request and event registers, the decided
       flag and the slice readies had one copy each.
     - major
     - Each gets a second copy built from the second core, paired with the
       output as read back from the port.
     - ``pio_voter`` (case ``late_voteout``)
   * - 51
     - The request, register access and read value valids came from the one
       execution state register, so a stuck state bit could send a packet
       twice or drop one. The request register was compared only while it
       was offered, although a read's response is matched against it later.
     - major
     - The offering states are decoded again from the next state into flags
       of their own, which are paired with the valids. The two request
       registers are compared until the read is answered.
     - ``pio_voter`` (case ``late_send_state``)
   * - 52
     - Both cores read the leader's deadlines through one comparison, so a
       fault in it gave both the same wrong skew timeout.
     - minor
     - The comparison is built twice and kept apart through synthesis, each
       copy indexed by its own core's op numbers.
     - ``pio_voter`` (case ``fault_deadline``)
   * - 53
     - The stage pops came from the first core alone, and a stuck pop lost or
       repeated one slice's op, which in simplex runs a wrong op.
     - major
     - Each pop is paired with the same signal built from the second core.
     - ``pio_voter`` (case ``fault_stage_pop``)
   * - 54
     - The voter's fatal register and the self-check's halt register each
       hid every later fatal when stuck at their idle value.
     - major
     - The fatal flag is also held inverted and shown on the state rail, and
       the self-check holds the halt in two registers of opposite sense.
     - ``pio_voter`` (case ``fatal_register_stuck``), ``selfcheck`` (cases
       ``halt_register_stuck`` and ``run_register_stuck``)
   * - 55
     - The voter compared the strobes and strobed data of an invalid write,
       although the specification leaves them out, so two slices that
       presented the same invalid write with different data miscompared.
     - major
     - A write with its error flag set is compared on its header only.
     - ``pio_voter`` (case ``invalid_write_data``)
   * - 56
     - A slice that held ``awready`` and ``wready`` low on a replicated
       write was never timed out, because the write timeout only ran while
       a sent write waited for its B. A joining slice stayed joining and a
       live one stayed live, the inbound queue stayed full, and new packets
       were dropped (97 and 65 ``EVT_RX_DROP`` in 21,200 cycles).
     - major
     - The write timeout also counts while AW or W is offered to the slice
       and not taken, and restarts at every AW, W or B handshake, so a slow
       slice that keeps taking beats is never timed out.
     - ``top_join_write_stall_channel``, ``top_live_write_stall_channel``,
       ``slice_port`` (a slow slice, AW and W held, W alone held)
   * - 57
     - A port went down with a read response scheduled behind its stalled
       beat and the next one committed. The committed one was given up and
       fetched again only after its ACK timeout, so the later responses to
       its node left on the other port first and were dropped as out of
       window. When the link resumed, the down port sent the scheduled
       response too, as a copy that was not fetched again.
     - major
     - A down port cancels the slot read of its committed response and
       relays the response behind the stalled pipe with the slot it holds.
       Queued packets wait while a relayed response is fetched again, and
       the output register of a down port drops every table packet that has
       not started.
     - ``top_link_stall_pio_reads``
   * - 58
     - A destination failed over while one of its packets was stuck partway
       on a stalled link that was not yet marked down. The stuck packet had
       no timer, so every later packet to the node overtook it on the other
       port and was dropped as out of window.
     - major
     - Once the link has held the beat for the ACK timeout, the packet is
       taken off the link and joins its resend round on the other port, and
       the later packets of its node wait for it on both ports.
     - ``top_stall_partial_order``
   * - 59
     - In Verilator, port 0 was held from cycle 3,240 with the second beat of
       read 58's ``READ_RSP`` valid. Its 16 words had all been read from
       slot 8 before the hold, and six were still in the drain's queue. When
       the port went down, read 58 was fetched again into slot 8, which its
       drain had freed, and sent on port 1 from cycle 4,857. At cycle 17,461
       the link was let go and the rest of the first copy, which had started
       at cycle 3,225, arrived as a duplicate with the data of the first
       fetch. The read scoreboard looked for the fetch of that copy between
       the start of the port 1 copy and its own start, an empty window, and
       reported that its data matched no slice. The design sent no wrong
       byte.
     - none (testbench)
     - The fetch of a copy is looked for between the start of the latest
       copy that started before it, or the request, and its own start. The
       specification says that the rest of a held packet carries the data of
       its own fetch.
     - ``top_link_stall_pio_reads``, ``top_link_stall_rsp_resume``
   * - 60
     - Port 0 stalled and its queue register in the destination table held a
       write to peer 0. The table then decided no request for either port,
       so PIO writes to peer 1 on idle port 1 waited up to 1,232 cycles,
       until the link stall limit marked port 0 down.
     - major
     - Each port's requests are decided apart from the other's. A request
       waits for its own port's register, and a request that must wait goes
       into a hold queue of 16 places, where it holds only later requests to
       its own destination. The held requests are tried in turn.
     - ``top_failover_pio_latency`` and its seeds 2 to 4.
       ``top_failover_pio_latency_stall`` passed on the branch that made the
       fix and fails with the stimulus it has now (see *Known issues*)
   * - 61
     - After a rebind of peer 0 with packets unacknowledged on the old
       port, the next write to peer 0 waited for their ACKs in the
       destination table, and every other request waited behind it. Writes
       to peer 1 waited up to 301 cycles.
     - major
     - The write to the rebound destination waits in the hold queue, and
       requests to other destinations are decided past it.
     - ``top_rebind_wait`` and its seeds 2 to 4, which now check the
       writes to peer 1 against the PIO latency of *Limits*
   * - 62
     - While a response relayed from a down port was fetched again, every
       queued packet of that port waited for it, also those to other nodes.
     - minor
     - The fetch holds only the queued packets of the down port to the
       response's node, and a younger packet to another node may pass a
       held one. The committed response of the down port waits for a fetch
       of its own node only.
     - ``fabric_tx_read_stall_fetch`` and its seeds 2 to 4
   * - 63
     - A write sat in port 0's queue register when its destination was
       rebound to port 1. The next write to it saw no packet in either
       transmitter and was decided for port 1 ahead of the first.
     - critical
     - A request also waits while the other port's register holds a request
       to its destination.
     - ``fabric_tx_rebind_register``
   * - 64
     - Read responses to a stalled port, or to one rebound requester, fill
       the hold queue, and the table then takes no PIO request, so a write
       to an idle port misses the 12 cycles of *Limits*.
     - major
     - Read responses take at most 12 of the 16 places. PIO requests to held
       destinations can still take all 16, and *Limits* and *Known issues*
       state that case. Stopping only the requests that would themselves
       have to wait was not done.
     - not yet written
   * - 65
     - Up to 16 responses to one rebound node could wait in the table ahead
       of a PIO write to that node, past the two queued responses that
       *Limits* allows.
     - major
     - A read response waits in the comparator while a request to its
       destination waits in the table, so one response per destination at
       most waits there, which *Limits* now counts.
     - not yet written
   * - 66
     - Whether a request waiting in the table is failed when its destination
       goes down or is reset was not stated, and a reset could let it leave
       as the first packet of the new incarnation.
     - major
     - Waiting requests count as queued packets. A down or reset of their
       destination marks them, and a marked request is failed when it is
       tried. Sequence, incarnation and sync are taken at the decision.
     - ``fabric_tx_hold_reset``
   * - 67
     - After a down port returned to service, the text allowed packets of one
       destination in both transmitters with no wait between them.
     - major
     - The wait for the other transmitter applies to every new packet, not
       only after a rebind, as the table already did. Requests decided while
       their port is down go to that port's transmitter, which hands them
       over and keeps them.
     - not yet written
   * - 68
     - *Limits* said that held packets never hold a PIO packet to another
       node, while a PIO read waits for every older PIO request.
     - minor
     - *Limits* names the read's wait and bounds it by the link stall limit
       or by the rebind hold of the older request.
     - not applicable (text)
   * - 69
     - The hold queue keeps its requests in flops, on a hub over its area
       target.
     - minor
     - Kept: with 8 places ``top_rebind_wait`` waited 67 cycles and
       ``top_failover_pio_latency_stall`` 628, over *Limits*. The area is
       in *Known issues*.
     - ``make synth`` (not run for this change)
   * - 70
     - The folded op-number parity of a leader FIFO entry sees only an odd
       number of differing bits. In simplex, a write select of entry 8 stuck
       at 1 puts op 11 into entry 8 while the head waits at op 8, and the
       read for op 8 passes the fold, so op 11 leaves in place of op 8.
       A read select stuck past its check likewise returns op 16 for op 8.
     - critical
     - The op number stored in each entry, written through the same select
       as the op, is compared with the second core's op number on two-rail
       pairs at every read, which catches a whole entry written or read in
       the wrong place. The fold is kept for a single wrong bit and a lost
       write. A select buffer that drives only part of an entry remains an
       escape class, listed in the known issues.
     - ``pio_voter_fault_entry_write`` (the op part of a write sent to the
       wrong entry, caught by the fold), ``pio_voter`` (a wrong read select
       and a wrong op number, caught on the pairs)
   * - 71
     - The output word of a two-rail tree is the XOR of its input pairs'
       values. Comparing it with a word that the phase alone gives halts a
       fault-free hub as soon as one input changes, or in the first odd
       cycle for a tree with an even number of inverted pairs.
     - critical
     - Each tree takes an odd number of inverted pairs, adding a pair from
       two phase registers where needed, and the self-check flags non-code
       words only, without predicting the word.
     - ``pio_voter_fault_tree_stuck``, and the voter, self-check and top
       tests, which fail on any non-code word without a fault
   * - 72
     - Folding the phase into a stored parity either halts when the word is
       checked an odd number of cycles after its write, or cancels out and
       exercises nothing.
     - major
     - The phase of the write is stored beside the parity, and the check's
       output goes into a tree as a pair with that stored phase.
     - Not yet written
   * - 73
     - The read value was checked only at the slice port, behind the
       replicator's queue. A valid line stuck at 0 into the replicator loses
       the value and every slice waits for its R, and a data line stuck at
       the replicator's input is stored with a parity that the queue makes
       itself.
     - critical
     - The replicator checks the valid pair and the parity as it appends the
       entry, and its queue carries the voter's parity unchanged to the slice
       port, which checks it again.
     - Not yet written
   * - 74
     - The op stage fold used the op number of a joining slice, which is not
       defined, and which jumps at the commit, so an op staged before the
       commit could fail the check on a fault-free join.
     - major
     - The fold of the op stage was replaced by a bit that toggles with
       every op taken and travels in both copies of the stage. It does not
       depend on op numbers, so a join does not change it.
     - ``pio_voter_fault_stage_hold``
   * - 75
     - The buffer of decided ops had no op number to check its parity
       against, and its two control copies were not said to be compared. A
       read pointer stuck at 0 in the copy that drives the data sends op 4
       twice and never op 5.
     - major
     - The second control copy holds a toggle bit with every decided op.
       Both copies' valid, ready and the toggle of the op shown are compared
       on pairs.
     - ``pio_voter_fault_decided_hold``
   * - 76
     - The consumer checks were counted through models at the voter's
       outputs, so faults in the real checks were not in the fault list.
     - major
     - Each consumer check is a small check module at the consumer's input,
       and the fault simulation boundary holds the same modules with the
       phase, so their gates are in the fault list.
     - Not yet written
   * - 77
     - The new checks had no event code, and after an injected configuration
       parity error either the register block or the voter could fill
       ``HALT_CAUSE``.
     - minor
     - The new checks report ``EVT_TWORAIL`` or ``EVT_PARITY_FATAL`` as the
       present ones do, and the voter's check of the configuration is one
       cycle later than the register block's, whose report is captured.
     - ``top_cfg_parity`` (the stored parity of the skew limit inverted,
       ``HALT_CAUSE`` checked), ``pio_voter_fault_inputs``
   * - 78
     - In Verilator, ``top_random_noreads_seed4`` sent a ``WRITE`` to node 20
       with sequence 3834 at cycle 181,010, after 3829 and before 3830 to
       3833, none of which had started. Its tag named entry 11 of
       transmitter 0, the entry of packet 3798, which port 1 had resent 23
       cycles earlier after the failover of node 20. A directed test traced
       the same case cycle by cycle. Packets were held in port 0's table
       without a first send, behind the resend of an older packet, the table
       was full, and the next packet waited at port 0's input. The failover
       made that packet a relay. It was loaded into the entry that the first
       ACK on port 1 freed and went to the action stage at once, while the
       held packets followed one at a time through the round. The
       destination table had decided every packet in order.
     - major
     - A packet relayed to the other port at the input of its transmitter
       also waits while that transmitter holds an older packet of its node
       that waits for a first send or a resend, not only one in a packet
       register. The destination table's checker asserts that the requests
       of each node leave the table in sequence order.
     - ``fabric_tx_relay_order`` and its seeds 2 to 4 (the relay started
       ahead of 29 held writes before the fix), ``top_random_noreads_seed4``
       (passes in the simulator and has not been run in Verilator since the
       fix, see *Known issues*)
   * - 79
     - ``top_both_links_stall_lose_sync``: peer 1 never acknowledged its
       sync packet, so the destination table held the next write to peer 1.
       The PIO ``READ_REQ`` to peer 0 waited behind it, because a read
       waited for every older PIO request to be taken, and it was answered
       ``SLVERR`` at cycle 5,485 in the simulator at seed 1, when both
       destinations had gone down.
     - major
     - A PIO write or interrupt is reported to the voter at its first
       decision, and a ``READ_REQ`` waits only for an older ``READ_REQ`` not
       yet taken or failed. The voter is unchanged. The table's checker
       asserts that a read is never reported ahead of an older PIO request
       and that a write or interrupt is reported once.
     - ``fabric_tx_read_past_held`` and its seeds 2 to 4 (the read waited
       past the test's 200 cycles before the fix),
       ``top_both_links_stall_lose_sync`` and its seeds 2 to 4
   * - 80
     - The voter counts the PIO requests not yet reported in 4 bits. With 16
       writes held for a stalled port the count wrapped, and the next read
       would have taken the report of another request.
     - major
     - Fixed by the early report of row 79. Only reads that the voter gave
       up on stay unreported for long now, and about 16 of them would be
       needed. Listed in *Known issues*.
     - not yet written
   * - 81
     - A write is reported ahead of an older ``READ_REQ`` that the PIO read
       timeout has answered and that still waits in the table. The text did
       not say which report is the pending read's, and a voter that dropped
       the timed-out read from its records would give a later read its
       sequence and tag, and so the wrong value or ``SLVERR``.
     - major
     - *Port binding, retry and failover* states that the voter counts every
       report, whatever its kind, and that a timed-out read's late report
       is consumed and ignored, which the voter already does.
     - not yet written (needs a PIO read timeout below the peer give-up
       time)
   * - 82
     - The text said that a held write to another node never holds a
       ``READ_REQ``, while *Limits* says that every PIO request waits once the
       hold queue has no place for PIO requests.
     - major
     - Both sentences hold only while the hold queue has a place for PIO
       requests, and *Limits* bounds the wait by the older request's own
       wait.
     - not applicable (text)
   * - 83
     - The specification does not say whether a PIO ``READ_REQ`` taken by
       one transmitter and moved to the other port before its first send
       keeps its entry and tag, which its report to the voter has named.
     - minor
     - Not changed here, because the rule belongs to the transmitters and
       predates the early report. Listed in *Known issues*.
     - not yet written
   * - 83a
     - On an idle port whose table has its other entries reserved by
       inbound reads, 4 unacknowledged PIO packets hold the 4 entries kept
       for PIO, and the next PIO packet waits for an ACK, beyond the
       12-cycle bound of *Limits*.
     - major
     - Not changed here, because it predates the early report and lies in
       the transmitters. Listed in *Known issues*.
     - not yet written
   * - 84
     - A rebind moved only the read responses still at the transmitter's
       input. In Verilator a response that waited in the old port's response
       register when software rebound its node had its slot read begun after
       the rebind and started on the old port 26 cycles later, and the
       specification did not say which stage is the point of no return.
     - major
     - The point of no return is the scheduling of the packet on the old
       port. The response register parks a response of a rebound
       destination, and a response whose slot read has begun is taken back
       with its slot and relayed. The action stage sends both to the new
       port behind the node's packets still on the old link.
     - ``fabric_tx_read_rebind_live``, ``top_rsp_rebind_port``
   * - 85
     - A write queued on a down port behind a response that was fetched
       again reached the other port ahead of it. The response was handed
       over first, but the other port scheduled the write from its peer
       register while the response still waited there for its slot read.
     - major
     - A peer packet without payload waits while an older peer response to
       its node is in the response register or has its slot read begun.
     - ``fabric_tx_read_stall_fetch_own``
   * - 86
     - On a down port, a new packet queued behind a response to its node in
       the response register was handed to the other port first, because the
       hand-over of queued packets goes before the response's redirect.
     - major
     - A queued packet of a down port waits while an older response to its
       node is in the response registers.
     - ``fabric_tx_read_stall_behind``
   * - 87
     - The bound at the old port allowed one late response and named a cause
       that did not fit every case. Two responses to the rebound node could
       start late while the notice waited behind a request in the old
       port's queue register, and a response counted as scheduled behind the
       packet in progress seemed to start late with no request waiting.
     - major
     - A packet counts as scheduled when its first beat is built, 4 cycles
       before the beat is valid, so none is scheduled behind the packet in
       progress. The 12-cycle bound is stated only for a notice that waits
       for no request. Taking the rebind at the command, ahead of the queue
       register, was not adopted, because it needs a path from the
       destination table that bypasses its queue register, and is listed in
       *Known issues*.
     - ``fabric_tx_read_rebind_live``, ``top_rsp_rebind_port``
   * - 88
     - The order of a moved response against the old port's unscheduled
       packets of other types was not stated, so a response could pass an
       older write to its node, or the write could stay behind.
     - major
     - Every unscheduled packet to the node moves to the new port, and the
       moved packets are sent in sequence order behind every older packet
       to the node.
     - ``fabric_tx_rebind_register``, ``top_rsp_rebind_order``
   * - 89
     - A moved response was not held behind an older packet that waits to be
       sent again, in particular the round that a failover starts.
     - major
     - The specification holds it there. A response whose slot read has
       begun is still relayed ahead of such a round, as listed in *Known
       issues*.
     - Not yet written
   * - 89a
     - A moved response waited for the last beat of an older packet stuck
       on a dead link, which never leaves.
     - critical
     - A packet stuck partway out counts as left once its copy has been sent
       again on the new port, as *Link stall* already resends it.
     - ``top_stall_partial_order``
   * - 89b
     - A response scheduled before the rebind was said to leave on the old
       port, which *Link stall* contradicts when that port is marked down
       before the response starts.
     - major
     - The rule gives way to *Link stall* in that case.
     - ``fabric_tx_read_stall_fetch``
   * - 89c
     - A moved response can leave after later responses of its transmitter
       to other nodes, against the acceptance order of *Remote reads*.
     - major
     - *Remote reads* excepts a response that moves with a rebind.
     - Not yet written
   * - 89d
     - The entry and tag of a moved response were not stated.
     - minor
     - It keeps its entry and tag in the old port's table, whose transmitter
       keeps its timer and rounds, and later packets to the node wait for
       its ACK.
     - ``fabric_tx_read_rebind_live``
   * - 90
     - The stored parity of the configuration was planned per field, but the
       register block keeps one bit per register, and enable and
       allow-simplex share the control register's bit. Both lines stuck at
       the opposite value together keep that parity.
     - minor
     - The voter checks the stored bit of each register. A single wrong
       line of enable, allow-simplex, the skew limit or the PIO read timeout
       is caught. Two wrong lines of one register are not, which needs two
       faults.
     - ``pio_voter_fault_inputs`` (a parity line of the skew limit),
       ``top_cfg_parity``
   * - 91
     - The fault simulation boundary takes each voter input from one
       recorded port. A second line built there from the same port is the
       same net after synthesis, so each input pair folds into a constant
       and its check leaves the fault list.
     - major
     - The second lines are built in a module of the boundary that keeps
       its hierarchy, so that each pair reaches the voter on two nets.
     - ``make faultsim``
   * - 94
     - A consumer check that raises a fatal line leaves that line low in all
       fault-free traffic, so its own stuck-at-0 fault is never excited. The
       fault simulation counts it as untested, that is as escaped, and in
       the hub it would hide the next fault on that output.
     - major
     - The check module shows its verdict on a two-rail pair built from
       pairs that follow the voter's phase, so the pair takes both code
       words in every two cycles and a stuck output gives a non-code word.
     - ``pio_voter_fault_decided_code``, ``pio_voter_fault_voteout_copy``
       (mutants M96, M97 and M98a leave a pair that never fails and are
       killed)
   * - 95
     - The check of the decided op puts a parity tree over the whole op
       between the leader FIFO read and the join commit. Synthesis of the
       fault simulation boundary estimates the clock missed by 2 ps on the
       path from ``member_live_i`` to the checked decided flag, where it had
       22 ps to spare before.
     - major
     - Not fixed. The path into the join commit in the hub has not been
       timed (``make synth`` was not run for this change). It is listed in
       the known issues.
     - ``make faultsim`` (synthesis step, an estimate before layout)
   * - 96
     - The voter compares its two execution copies' packet requests as they
       are read back from its own ports. A fault on the branch of a request
       line that leads to the destination table is past that comparison, and
       the table wrote the wrong request.
     - critical
     - The voter sends the second copy's valid and the parity of the second
       copy's request beside the request, and the destination table checks
       them with ``qtm_code_check`` before its accept logic. A bad code
       holds the request's ready low and raises the table's two-rail pair
       to the self-check in the same cycle. The fault simulation boundary
       holds the same check. Each transmitter checks the parity again
       before the first beat (row 117).
     - ``pio_voter_fault_request_code``, ``fabric_tx_fault_request_code``
       (mutants M96a, M96b and M96c)
   * - 97
     - The request check puts a parity tree over the whole request between
       the voter's request register and the destination table's ready, which
       goes back into the voter's execution stage.
     - major
     - Not fixed. The path has not been timed (``make synth`` was not run
       for this change). It is listed in the known issues.
     - ``make synth`` (not run for this change)
   * - 98
     - The hub misses the standard-cell area target, and each outstanding
       entry of a transmitter held a 20-bit timestamp of its last beat with a
       20-bit comparator against a shared counter, 32 of each per table.
     - major
     - The ACK timeout is counted in ticks of ``ACK_TIMEOUT`` / 8 + 1 cycles
       that all entries of a transmitter share, and each entry holds a 4-bit
       count of the ticks left. A packet runs out at the ninth tick after its
       last beat, between ``ACK_TIMEOUT`` + 2 and 9 × (``ACK_TIMEOUT`` / 8 +
       1) cycles after it (*Port binding, retry and failover*). The order
       matrix of the resend rounds is kept, because every cycle the rounds
       ask, for each of the 32 entries, whether an older entry of its
       destination is in one of five sets, which a per-destination list can
       answer only by walking it.
     - ``fabric_tx_retry`` and ``fabric_tx_ack_timer`` (the first resend
       starts within the bounds, with 16 cycles of pipeline),
       ``qtm_tx_timer_checker`` (every timer against its bounds, and the
       tick period), ``top_join_replay`` (aimed at the ninth tick, and so
       far run at four seeds in the simulator only, not in Verilator)
   * - 99
     - A hub that delivered a peer's sync packet and lost the ACK is reset
       and waits the stated time before it is enabled. The peer's resends
       of that packet each wait behind a read response to another node that
       is fetched again, about 1,000 cycles each, so the seventh copy
       arrives after the wait and is delivered a second time. The figure
       counted only the ACK timeouts, before this change as well.
     - major
     - *Setting up the hub* now tells you to add, for each of the seven
       copies, the longest wait of a resend behind other packets of its
       transmitter (up to ``MEM_READ_TIMEOUT`` per fetch) when the peers
       carry remote reads.
     - Not yet written
   * - 100
     - The timeout of a packet whose first beat is held on a stalled link,
       and of a copy that cannot leave on a down port, has no last beat, so
       the text did not say from which cycle it counts or whether it counts
       in ticks.
     - minor
     - The wait of a held beat is counted in cycles from the first cycle it
       is held, and a copy dropped at a down port starts its tick count in
       the cycle it is dropped (*Port binding, retry and failover*).
     - ``fabric_tx_dead_links`` (copies dropped on two dead links fail
       within the bound of nine ticks a copy), ``qtm_tx_timer_checker``
   * - 101
     - ``ACK_TIMEOUT`` is lowered from 1,048,575 to 8 while a packet counts.
       The packet is sent again about 262,157 cycles after its previous
       copy, earlier than the timeout in force at that copy, and the text
       gave no bound for it.
     - minor
     - A packet whose count spans a change runs out no earlier than 8 times
       the shorter tick plus one cycle and no later than 9 times the longer
       tick, and the rule on the earliest resend holds only where the value
       did not change during the count.
     - ``qtm_tx_timer_checker`` (each timer against the shortest and
       longest tick of its own count). No test changes the value under
       traffic
   * - 104
     - The fetch's flush flag of each slice selects all 512 bits of the
       rotator and also gates R ready, so R ready, the claim of a reference
       and the slot state parity behind it waited for that load. ``make
       synth`` gave -623 ps with ideal clocks from ``u_fetch0.flush_q`` to
       ``state_parity_q``.
     - major
     - R ready reads a second flush flag that synthesis keeps apart. The
       two flags must agree, and a mismatch is fatal.
     - ``read_cmp_shapes`` (row M103 drives the copy wrong)
   * - 105
     - The ACK stage frees an entry after a 32-way select of the entry state
       on the registered binary index, and the entry allocation then picked
       the lowest free entry in two cascaded stages, the second comparing
       against the result of the first. ``make synth`` gave -549 ps with
       ideal clocks from transmitter 1's ``u_ack.ack_q`` to
       ``u_alloc.alloc_entry_q``.
     - major
     - The ACK stage keeps a one-hot copy of the entry and reads the entry
       state through it. The allocation compares all five candidates in one
       flat pick, so only the late go signals stand between the compares and
       the result. The copy must match the index.
     - ``fabric_tx_full`` (row M104 loads the copy wrong)
   * - 109
     - In ``top_read_deep_lossy`` at seed 3 in Verilator, peer 20 gave up on
       the hub after seven sends of its last ``READ_REQ``. The hub had
       accepted it and answered each resend with ``ACK OK`` as a duplicate,
       but the test's loss of hub ACKs, armed on a random peer every 300 to
       900 cycles, took every ACK of that one packet, which came 3,000
       cycles apart. A testbench fault.
     - major
     - The test no longer arms the loss on a peer whose oldest packet is
       already being resent.
     - ``top_read_deep_lossy`` and its seeds 2 and 3, in both simulators
   * - 110
     - The read value's ready was planned to come from the replicator, but
       the voter hands read values to the input queue of the rendezvous and
       interrupt unit, which feeds the replicator.
     - minor
     - The second ready line comes from a second count of that input queue,
       kept beside the queue's own count. *Checked inputs* names the input
       queue.
     - ``pio_voter_fault_exec_inputs`` (mutant M107), ``top_pio_out``
   * - 111
     - A failure carries a node, a length, data and an error flag that the
       execution stage does not register, so a parity over every field could
       not be checked there without 83 more registers for each of the three
       failure ports in each copy.
     - minor
     - The parity of a failure covers its sequence number and tag, the
       fields that the execution stage matches. The parity of a response
       covers every field.
     - ``pio_voter_fault_exec_inputs`` (mutants M109 and M109a)
   * - 112
     - A response or failure with bad parity that still matched the pending
       read would be pushed as the read value in the next cycle, before the
       freeze. The freeze stops the fabric outputs and not the inbound
       order, so the value could reach a slice.
     - major
     - Each execution copy matches no response or failure whose parity is
       bad. The response is counted as dropped, and the fatal flag is
       raised in the same cycle.
     - ``pio_voter_fault_exec_inputs`` (a response with bad parity)
   * - 113
     - The allocation result's tag holds the transmitter's entry, which
       reaches the destination table on the transmitter's entry lines. The
       parity is made where the table writes the report into its report
       queue, so a fault on those lines or in the transmitter's allocation
       is past the code.
     - major
     - Not fixed. A wrong tag makes the read miss its response and fail
       with ``SLVERR`` after the PIO read timeout, instead of returning the
       value. It is listed in the known issues.
     - ``pio_voter_fault_exec_inputs`` (the report queue and the line to
       the voter only, mutant M108)
   * - 114
     - The second ready lines come from second counts and a second ready
       register that are equal to the first ones in every cycle. Synthesis
       can merge equal registers, and the pair would then check only the
       lines past the merge.
     - major
     - Not checked. The fault simulation boundary builds the second lines
       in a module that keeps its hierarchy, but the hub netlist has not
       been searched for merged copies, because ``make synth`` was not run
       for this change. It is listed in the known issues.
     - ``make synth`` (not run for this change)
   * - 115
     - The voter compares its register access, read value, event and op
       readies with their second copies only as it reads them back from its
       own ports. A fault on the branch of one of those lines that leads to
       the consumer is past that comparison, and the register block applied
       a wrong access or counted a wrong event, a wrong value entered the
       inbound order, or a slice port popped an op that the second core had
       not taken.
     - critical
     - The voter sends the second execution copy's valid and parities with
       the access and the read value, and the second core's event and op
       readies. The register block checks the access with four
       ``qtm_code_check`` modules (one over the write flag, offset, data and
       strobes, one for each slice's data) and holds it at its ready on a
       bad code, and drops a voter event that differs from its copy. The
       rendezvous and interrupt unit checks the read value, and each slice
       port pops an op only on both readies. Every check raises its own
       two-rail pair, and the fault simulation boundary holds the same
       checks.
     - ``csr_fault_access_code``, ``csr_fault_event_copy``,
       ``rdv_irq_fault_read_value_code``, ``slice_port_fault_ready_copy``,
       ``pio_voter`` (mutants M110 to M114a)
   * - 116
     - The plan named the replicator as the first check of the read value.
       The value first enters the input queue of the rendezvous and
       interrupt unit, where it meets the accepted packets, so the line into
       that queue and the queue itself lay before the check.
     - major
     - The rendezvous and interrupt unit checks the value at its input,
       before its input queue. The voter's parity is not carried on through
       that queue, the replicator and the writers to the slice port, so the
       second check in the slice port is not built. It is listed in the
       known issues.
     - ``rdv_irq_fault_read_value_code`` (mutant M112)
   * - 117
     - The destination table passed only the request to the transmitter, so
       a fault in its decision register, its hold queue or its port
       registers sent a wrong packet with no check after the table's own.
     - major
     - The table keeps the voter's parity with each request through its
       hold queue and registers, and computes it for the read responses and
       notices that it sends, adjusted for the two response bits that it
       sets. Each transmitter checks the parity before the packet enters
       its table, refuses the packet on a bad code and raises its own
       two-rail pair.
     - ``fabric_tx_fault_txq_code`` (mutant M114b)
   * - 118
     - The slice port's checker required every op offered with the voter's
       ready high to leave the queue. With the ready check, an op whose two
       readies differ stays, and the assertion fired beside the check.
     - minor
     - The assertion takes the op as taken only where both readies agree.
     - ``slice_port_fault_ready_copy``
   * - 119
     - The new checks put parity trees in ready paths: over the register
       access before the register block's ready, over the read value
       before the rendezvous unit's ready, both of which go back into the
       voter's execution stage, and over each packet between the
       destination table's port register and the transmitter's ready,
       which goes back into the table's dispatch.
     - major
     - Not fixed. The paths have not been timed (``make synth`` was not
       run for this change). They are listed in the known issues.
     - ``make synth`` (not run for this change)
   * - 119a
     - The register block and the rendezvous unit hold a voter output with
       a bad code at their ready, so their first ready line is low while no
       checked value is offered. Their second ready lines, built at the same
       time for the voter's checked inputs, did not look at the checked
       valid. Merged together, the two lines of each pair would have
       differed in every idle cycle, and the voter would have frozen the hub
       right after the configuration.
     - critical
     - Each second ready line now takes the checked valid as the first
       does, as the destination table's already did. The voter's unit test
       of a broken ready line forces the second line high while no value is
       offered, so that only the pair sees it.
     - ``pio_voter_fault_exec_inputs``, ``csr_fault_access_code``,
       ``rdv_irq_fault_read_value_code``, ``top_pio_out``
   * - 120
     - ``make faultsim`` counted a stuck stored bit of a leader FIFO entry
       (the inverted output of entry 7's data bit 1 stuck at 1) as escaped.
       In a DMR program of the unit record a wrong decided op and a wrong
       request left with no freeze, although the head's parity is checked
       at the decision.
     - major
     - Not reproduced. On the present recording the fault changes no output,
       and in the simulator a bit held at zero in one entry over 64 random
       DMR and TMR programs always froze the hub no later than three cycles
       after the first wrong decided op (see *Voter and self-check* in the
       known issues). The cause of the old count is not known.
     - ``pio_voter_fault_stored_bit`` (the bit held in TMR and in DMR, with
       every op read from the entry only at the decision; row M116)
   * - 121
     - The parity checks of the leader FIFO, the deadline entries and the
       dissent copy gave "no error" in every fault-free cycle, so a stuck
       output of one of them, or of its input to the fatal flag, was never
       excited and would hide the next fault.
     - major
     - Each of these parities is written folded with the phase of its write,
       and the phase is stored beside it. The check and the stored phase go
       into the compare tree as a registered pair instead of to the fatal
       flag. The parity sent with the decided op is unfolded with the stored
       phase.
     - ``top_pio_out`` (rows M115, M118 and M119 break the code in
       fault-free traffic), ``pio_voter`` (row M117) and its
       ``entry_parity``, ``dissent_parity`` and ``deadline_parity`` cases,
       now judged on the compare rail
   * - 125
     - A slice may hold ``awready`` until it sees ``wvalid``. With the beats
       of a write waiting for the write's last address, as first specified,
       the first address of a write split at 4 KB is never taken, the
       memory write timeout runs out and a healthy slice is voted out. The
       writers before the beat queue had the same wait.
     - critical
     - The beat queue is filled when the first address of a write is
       offered, so no beat waits for an address to be taken.
     - ``replicator`` (slices that take an address only after W valid;
       row M122e puts the wait back and the test stops draining)
   * - 126
     - A stuck entry select, push or full flag in a writer's beat queue
       leaves a stale or overwritten entry of good parity at the head, and
       its beats go out as the data of another write's address.
     - critical
     - Each entry carries its op's place in the inbound order, compared at
       the head with the data walker's pointer, and the fill of the queue is
       compared every cycle with the writes begun ahead of the data walker.
       A mismatch is a parity error in control state.
     - ``replicator_fault_plan_stale``, ``replicator_fault_walker_upset``
       (rows M122c and M122d)
   * - 127
     - A slice that leaves with addresses taken and their beats still in the
       writer's queue never gets those beats or returns their B, so its soft
       reset never completes. What the writer does then was not specified.
     - major
     - The specification now says that the writer stops and empties its
       queue. The soft reset then needs a force-clear, which is listed in
       *Known issues*. The case predates the queue.
     - not yet written
   * - 128
     - The specification said that the wait of a fifth write's address could
       come only from held W beats or late payload words, but four 512-byte
       writes hold it for their 64 beats with every channel ready.
     - minor
     - The rule alone is stated: the first address of a fifth write waits
       until the last beat of the oldest queued write is offered.
     - ``replicator`` (throughput of 512-byte writes)
   * - 129
     - Whether a read value that entered the inbound order before a joining
       slice became live is handed to it was not specified. Handed to it,
       the value would answer the slice's first read after its marker.
     - major
     - The specification says that such a read or read value is never
       handed to the slice. By reading, the writer hands one taken in the
       last two cycles of the joining state, which is listed in *Known
       issues*.
     - not yet written
   * - 130
     - The free queue of read response slots took eight writes a cycle, and
       placed each behind the earlier ones of the cycle by a running count
       compared with the queue's room. The slot of a new packet that failed
       in its register was read through the packet's entry ahead of that
       count. ``make synth`` gave -519 to -544 ps with ideal clocks from
       transmitter 1's ``u_queue.np_pkt_q`` to ``u_rsp.u_free_queue.mem_q``.
     - major
     - The eight writes are registered with a parity bit each, then set in a
       vector of the 32 slots, and the lowest free slot is picked into an
       output register with its parity, one a cycle. The vector keeps its
       parity by counting the slots set and picked. A slot is held in one
       place at a time, so the vector cannot overflow and the transmitter
       no longer waits for room in it. A slot must not be freed while it is
       free or offered, nor twice in a cycle, and the offered slot must have
       left the vector.
     - ``fabric_tx_read`` (rows M123 to M125 keep the offered slot, repeat a
       write and drop the pick from the parity)
   * - 131
     - A write to node 2a waits at port 0's transmitter input, behind a full
       set of new packet registers, when a failover rebinds 2a to port 1
       while port 0 still holds older writes to 2a for the failover round.
       The transmitter took the relay only once it held no older packet of
       2a, and took no other request meanwhile. In
       ``fabric_tx_relay_other`` a write to 2c behind it was taken 53 cycles
       after the failover, when port 0 held one write to 2a.
     - major
     - A moved packet other than a read response that has an older packet
       of its node in the transmitter is taken from the input and parked in
       its entry, and the resend round relays it once every older packet of
       its node has been sent (*Port binding, retry and failover*). Read
       responses still wait at the input (*Known issues*).
     - ``fabric_tx_relay_other`` (the write to 2c is taken 3 cycles after
       the failover, with ten writes to 2a held, and row M125a restores the
       wait at the input), ``fabric_tx_relay_order``
   * - 132
     - A read response reserved in port 1's table is decided for port 0,
       and its node is rebound back to port 1 while port 0 still holds an
       older write to it that waits for its resend. The text did not say
       which transmitter holds the response behind that write.
     - major
     - Not fixed. Listed in *Known issues*.
     - Not yet written
   * - 133
     - A moved packet waits in its entry for a relay, and its node is
       rebound back before the relay. One rule sends it on the new port,
       another forbids the old port to schedule it, and a third sends it on
       the port of the moment.
     - major
     - Not fixed. The transmitter relays it, because the mark of a rebound
       destination is never cleared, and *Known issues* lists this as a
       departure from the specification.
     - Not yet written
   * - 134
     - A PIO ``READ_REQ`` taken at the old port's input and relayed could
       be sent with a tag of the new port's table, which the voter would
       not match.
     - major
     - Every moved packet keeps its entry and tag in the table of the
       transmitter that took it, and that transmitter keeps its timer and
       resend rounds (*Port binding, retry and failover*). A relay is built
       with that table's port and entry.
     - Not yet written
   * - 134a
     - Moved packets taken at the old port's input use the last of the 4
       entries kept for PIO requests, and a PIO write to another node on
       an idle port waits for the moved node's ACKs.
     - minor
     - The rule that moved packets hold no request to another node, and the
       PIO latency of *Limits*, now hold only while the transmitter has a
       free entry for that request.
     - Not yet written
   * - 135
     - No top-level test ran the hub in four states, so the unknown-value
       checks saw only what the testbench drove. In ``top_pio_out`` run with
       the hub in four states, ``req_ready`` of the buffer's three comparator
       ports and of its receive port was unknown in every cycle after reset
       while those clients were idle, and the known checkers of the buffer
       and of the read comparator fired. The hub's outputs stayed known.
     - major
     - The buffer takes a client's ready as the OR of its grants in all
       banks. Six top-level tests run the whole hub in four states from
       reset in the simulator, in ``make test``.
     - ``top_pio_out_four_state`` (fails on the design before the buffer
       change), ``top_random_brief_four_state``, ``top_join_four_state``,
       ``top_reset_global_four_state``, ``top_link_stall_four_state``,
       ``top_dmr_halt_four_state``, in both simulators (Verilator runs them
       in two states from zero)
   * - 136
     - The register map answered a slice's write to ``HUB_ID`` or
       ``RING_PRODUCER``, and every access to an unlisted local offset, with
       ``SLVERR``. The interface specification posts every valid write with
       B ``OKAY`` at queue entry and answers only a read of an unlisted
       offset with ``SLVERR``. ``top_random`` left ``HUB_ID`` writes out of
       its program for that reason.
     - minor
     - *Hub registers for slices* states the rule once and the register map
       points to it. The random program and its reference model include
       ``HUB_ID`` writes, answered ``OKAY`` with no effect.
     - ``top_random_seed1`` to ``_seed4`` in the simulator and seeds 1 and
       2 in Verilator, ``top_local_regs`` and its seed 2 and
       ``top_random_brief_four_state`` in both simulators
   * - 140
     - Layout synthesized every unit with the defaults of its parameters,
       while the top sets ``NumEvents`` on ``u_csr``, ``NumFatal`` and
       ``NumRails`` on ``u_selfcheck`` and an index on each slice port,
       transmitter and receiver. The figures of those units were not the
       hub's.
     - major
     - Synthesis and the equivalence reference take the values of each
       instance from an elaboration of the top, with one layout for each
       set of values, named by its first instance.
     - ``python3 syn/pnr/pnr_units.py --list`` (21 layouts), ``make
       pnr``
   * - 141
     - The macro placer split memories. In a floorplan of ``qtm_buf`` the
       two macros of bank 1 stood 62.3 µm apart with two macros of other
       banks inside their bounding box, because the netlist it is given is
       flat.
     - minor
     - The macros are packed in rows in the order of their names before
       the placer runs and locked, so that the macros of one memory stand
       4 µm apart. The final report gives the widest gap of each memory.
     - ``make pnr-unit PNR_TOP=qtm_buf`` (``6_macro_rows.rpt``)
   * - 142
     - With the rows of row 141, global routing of ``qtm_buf`` ended
       6,654 tracks over capacity, nearly all of it in the macro rows.
       Every pin of these macros is on the left edge and faces the back of
       its neighbour across 4 µm.
     - major
     - No setting was changed. In the layout of this release, global
       routing still ended 9,863 tracks over the adjusted capacity on 7,806
       edges, all of them with free tracks, and detailed routing went from
       20,784 violations after its first iteration to none after iteration
       7. The layout finished with no DRC violation, no unrouted net and
       setup and hold met at both corners (+32.3 ps of setup at the slow
       corner, +2.8 ps of hold at the fast one). The rows stay crowded
       (*Known issues*). A wider channel on the pin side or mirrored
       neighbours sharing one channel would relieve them.
     - ``make pnr PNR_UNITS=qtm_buf``
   * - 143
     - ``rst_ni`` falls in a cycle in which a slice memory holds ``wready``
       or ``arready`` low, or a link holds ``tready`` low. In that first
       reset cycle ``s<s>_mem_awvalid``, ``wvalid`` and ``arvalid``,
       ``s<s>_pio_bvalid`` and ``rvalid``, ``f<f>_tx_tvalid`` and
       ``apb_pready`` were still high, because they came straight from
       registers, and an APB write could complete in that cycle.
     - major
     - Each of these outputs is gated with ``rst_ni`` in the unit that
       drives it (slice memory manager, PIO responses, transmitter output
       stage, APB interface). The top-level testbench checks every output
       valid, ready and interrupt in every cycle with ``rst_ni`` low.
     - ``top_reset_valids`` (four runs), ``top_reset_global``,
       ``slice_port_reset_valids``, ``fabric_tx_reset_tvalid``,
       ``csr_reset_in_access``
   * - 144
     - A sync ``WRITE`` of 24 bytes arrives on ``f0_rx`` as four beats with
       ``tkeep`` 0x7FFF, 0x0001, 0xFFFF and 0x00FF, its CRC right over the
       marked bytes. The CRC engine's checker fired on the beat after the
       partial one, and without the checker the packet counted as
       ``EVT_CRC``. The engine gives the right CRC only when no marked byte
       follows an unmarked one.
     - major
     - The engine flags a marked byte that follows an unmarked one (a null
       beat does not count), and the receiver reports such a packet as
       ``EVT_MALFORMED`` ahead of the CRC check (*Receive checks*). The
       checker accepts every ``tkeep`` and checks the flag.
     - ``top_rx_partial_keep``, ``fabric_rx``, ``common_crc32``
   * - 145
     - Six PIO writes to one node, each answered by two back-to-back
       ``ACK OK`` beats on one port. The second ACK was matched in the
       cycle in which the first freed the entry, and was then neither
       applied nor counted, so ``EVT_STALE_ACK`` stayed 0.
     - minor
     - Every received ACK that is not applied is counted stale.
     - ``top_dup_ack``, ``fabric_tx_double_ack``
   * - 146
     - With ``TEST.CFG_PARITY_INJECT`` set, a write to ``SKEW_LIMIT`` or
       to ``RETRY_LIMITS`` halted the hub with the same ``HALT_INFO``
       (0x400002, the self-check's word), because the register block's
       event with the register mask was never gathered. A fault of a slice
       port, the buffer, the replicator, the rendezvous unit or the read
       comparator was logged twice, once by the unit and once by the
       self-check. A state parity error of the destination table was also
       logged twice, and a ``EVT_DEST_DOWN`` in the same cycle was lost.
     - minor
     - The register block logs its report itself, as source 17. The
       self-check adds no report for a halt that only units logging their
       own fatal events started (*Halt*). The destination table logs one
       ``EVT_PARITY_FATAL`` with a cause mask at the first rise of its
       fatal flag, after a failure report of the same cycle.
     - ``top_cfg_parity_mask``, ``top_node_state_parity``,
       ``csr_cfg_parity_log``, ``selfcheck``, ``fabric_tx_node_parity``
   * - 147
     - A one-cycle global reset after an executed remote write with three
       live slices. At the first edge after it ``a_live_fall`` and
       ``a_policy`` of the membership checker fired, because ``$past``
       returned the state from before the reset and the disable condition
       reads the reset of the current cycle. The comparator's idle check
       fired at the edge that sampled the reset.
     - minor
     - Every bound check that spans a clock edge also takes the sampled
       reset of that edge, and a check that looks back takes the reset of
       each cycle it looks at (21 checkers).
     - ``top_reset_one_cycle`` (three seeds), ``membership``,
       ``read_cmp_reset_held_ar``
   * - 148
     - ``rst_ni`` had no input delay and a false path in both constraint
       files, so no layout timed the reset tree, although it gates ready
       and valid outputs and reaches every control register in one cycle.
     - major
     - ``rst_ni`` is timed as a data input, with a maximum input delay of
       888.8 ps (40% of the period) and a minimum of 40 ps (*Layout
       flow* in the layout guide). Every one of the 21 layouts meets setup
       and hold on its paths from ``rst_ni`` at both corners. The worst
       are +32.3 ps of setup at the slow corner in ``qtm_buf``, to the
       replicator port's ``req_ready`` output, and +11.1 ps of hold in
       ``qtm_tx_replay_arb``. In nine layouts the unit's worst setup path
       at the slow corner starts at ``rst_ni``.
     - ``make pnr``, and ``report_checks -from rst_ni`` on each final
       database
   * - 149
     - TMR, ``PROBATION`` on slice 1, allow-simplex set. Slices 0 and 1
       present differing copies of a remote write and slice 2 none. Slices
       1 and 2 were both recorded with reason miscompare and no
       ``EVT_SKEW_TIMEOUT`` was counted. In DMR without a probation bit, a
       halt for an absent copy counted ``EVT_MISCOMPARE``. A decision
       carried one skew flag, computed after a halt had cleared the
       vote-out, a vote-out request one reason for all its slices, and the
       voter one event per decision.
     - major
     - The decision carries a skew mask per slice and a miscompare flag,
       both duplicated and compared like the other decision bits. The
       vote-out request carries a reason per slice, and the other
       requesters give every slice their one reason. An outcome with both
       parts reports ``EVT_SKEW_TIMEOUT`` and holds ``EVT_MISCOMPARE`` for
       the next cycle, in which the voter decides nothing (*Outcome table*).
     - ``top_vote_absent_reason`` (three runs), ``pio_voter``,
       ``membership``, ``make formal`` (``voter_decide``)
   * - 150
     - Every row of both outcome tables was worked through the change of
       row 149, with the policy on and off, and so were a mixed outcome
       followed by another decision, a halt, a reset or another unit's
       event, and vote-outs of the same or another slice by software, the
       read comparator or the replicator in the same cycle. No fault was
       shown. The specification left open whether an outcome that breaks
       the policy first votes out its absent slice, and the held event's
       check was described as sent with the output.
     - minor
     - *Outcome table* now says that such an outcome votes out none of its
       slices, as the voter does, and *Voter self-checks* that the held
       event is compared inside the voter.
     - ``pio_voter`` (``tmr_two_differ_absent_no_probation``)
   * - 151
     - ``ACK_TIMEOUT`` 2,000. Three PIO writes to one node leave on its
       port, which then holds ``tready`` low. Their timeouts run out and
       the resends wait in the transmitter. 2,400 cycles after each first
       copy the node answers with two ``ACK OK`` back to back.
       ``EVT_STALE_ACK`` counted 2, not 3, because an ``ACK OK`` that meets
       an entry waiting to be sent again only marks it acknowledged, and
       the entry stayed live for ACK matching until the action stage freed
       it. An ``ACK DENIED`` or ``ACK RESYNC`` behind the ``ACK OK`` took
       the destination down, and failed a PIO read with ``SLVERR``.
     - major
     - An entry that an ACK has acknowledged or failed is not live for
       matching or applying, so every later ACK for it is stale
       (*Received ACKs*). A bound assertion checks that no ACK is applied
       to such an entry.
     - ``top_stale_ack_resend``, ``top_stale_ack_resend4``,
       ``top_stale_ack_states`` (three seeds),
       ``fabric_tx_retry_double_ack``, ``make formal`` (``tx_ack_once``)
   * - 152
     - The case of row 151. Once ``tready`` returned, the resends of
       packets that had been acknowledged while they waited in the retry
       register, the handoff register or the other port's register were
       sent, and each of their ACKs kept the entry until it was applied or
       its timer ran out. A sent entry already acknowledged was failed and
       reported by the reaper when its destination went down.
     - minor
     - An acknowledged packet is taken out of the retry and handoff
       registers and handed back to the action stage, which frees it. The
       other port drops it from its register, and an own response is
       dropped before its slot is read. A sent entry already acknowledged
       joins a resend round at once, is freed by the action stage, and is
       never failed or reported (*Received ACKs*).
     - ``fabric_tx_retry_double_ack``, ``top_stale_ack_states``
   * - 153
     - Retry limits 2 and 2, ``ACK_TIMEOUT`` 300. Every copy of a PIO read
       is lost, and an ``ACK OK`` for its first copy is applied in the
       cycle in which the action stage takes the destination down. The ACK
       was applied and not counted, and ``EVT_DEST_DOWN`` and a failed
       read followed. In a retry or failover in the same cycle, an
       acknowledged packet counted ``EVT_RETRY`` or ``EVT_FAILOVER``.
     - minor
     - The action stage waits one cycle while an ACK is applied to its
       entry, and then acts on the flags that the ACK left, so an ``ACK
       OK`` frees the packet (*Received ACKs*). A bound assertion checks
       that no action is taken on an entry in the cycle an ACK is applied
       to it.
     - ``fabric_tx_retry_double_ack``
   * - 154
     - A ``READ_RSP`` is replayed through the other port and waits in that
       port's response register behind one of its own responses, whose
       slot read is held. Its late ``ACK OK`` is applied there. The
       response was sent again, and the ACK of that copy counted stale.
     - minor
     - A response of the other port's table whose entry that table has
       acknowledged is dropped before its slot read and reported back,
       and the other table frees the entry once.
     - ``fabric_tx_retry_double_ack``
   * - 155
     - ``LINK_STALL_LIMIT`` 0x20000, slice memory latency 300 cycles. Node R
       is bound to port q, whose link holds ``tready`` low with the first
       beat of a PIO write valid. R's 512-byte ``READ_RSP`` is fetched and
       its slot read begins behind the write. Software resets R. Once the
       link moved, the response started with the old incarnation about 25
       cycles after ``BUSY`` cleared and R took it, although
       ``EVT_DEST_DOWN`` had counted it. The same held for an ``ACK
       DENIED`` or ``ACK RESYNC`` and for a replayed response. The
       transmitter holds a response whose slot read has begun in its copy
       register until the link takes it, and nothing there looked at the
       entry's fail flag.
     - major
     - A response whose destination fails while it waits in the copy
       register is no longer offered to the link. It is taken back with its
       slot read, its slot is freed, and its entry is counted as failed
       once (*Destination down*). Bound assertions check that no table
       entry is scheduled while it is failed.
     - ``top_dest_reset_rsp_held``, ``_held2``, ``top_dest_down_rsp_held``,
       ``top_dest_fail_check``, ``_resync``, ``top_dest_fail_states``
       (three seeds), ``fabric_tx_read_reset_waiting``,
       ``fabric_tx_fail_held_rsp``, ``fabric_tx_fail_retry_rsp`` (two seeds
       each)
   * - 156
     - As row 155, but R is bound to port p when its reads are accepted and
       is rebound to q before their responses are fetched, so that a
       response of p's table waits in q's response register behind a
       response to another node. The response started after the reset with
       the old incarnation. A response of the other table was dropped from
       the response register only when that table acknowledged it, because
       only the acknowledged flags crossed between the tables. The other
       port's packet register likewise dropped a packet only for its own
       port's failures.
     - major
     - Each table shows the other its fail flags as well as its
       acknowledged flags. A packet of the other table that fails while it
       waits in the packet, response or copy register is dropped, its slot
       freed, and reported back, so that its own table frees and counts it
       once.
     - ``top_dest_reset_rsp_rebound``, ``_rebound2``,
       ``top_dest_down_rsp_rebound``, ``_resync``,
       ``fabric_tx_fail_rebound_rsp`` (two seeds),
       ``fabric_tx_read_reset_waiting``
   * - 157
     - The fix of row 155 takes a response back with its slot freed on a
       live port. In cycle J the link takes response P and the drain takes
       job C. C's destination fails and C is taken back with its slot. P's
       last word arrives in the cycle in which job D is taken, which moves
       C's free to the register of the older job and left the release flag
       set. D's deferred free then went out before D started, and D's slot
       was freed a second time when D was taken back too. On a port marked
       down, D's relay kept a slot that was already free.
     - critical
     - The release flag is set and cleared with the free that it releases.
       A bound assertion checks that it is set only while a free waits.
     - ``fabric_tx_drain``
   * - 158
     - R is rebound to port 1, and port 1's link is held with a request
       waiting in its queue register of the destination table. A packet of
       port 0's table to R is scheduled on port 1. Software resets R. The
       reset reached each transmitter as a notice behind the request in
       its queue register, so port 0 took it at once and port 1 only once
       its link moved. The packet started with the old incarnation, and so
       could any packet that port 1 held, until the link stall limit. The
       specification did not say when after ``BUSY`` clears a reset takes
       effect.
     - major
     - The destination table gives a reset to both transmitters in the same
       cycle, as a pulse from its decision stage, in the first cycle in
       which ``BUSY`` reads 0. A request that waits in a queue register is
       loaded failed. Rebinds still travel as notices. No packet of the old
       incarnation has its first beat become valid after that cycle
       (*Destination down*). Bound assertions check that both transmitters
       take the pulse together and that it fails only requests decided
       before it.
     - ``fabric_tx_read_reset_stalled``, ``top_dest_fail_states``
   * - 159
     - Port 0 is down, so R's packets leave on port 1. Port 0's table took
       the reset notice first and handed its new sync packet to R to port
       1, whose later notice then dropped it. It was sent again only after
       the ACK timeout, with one retry counted.
     - minor
     - Both transmitters take a reset in the same cycle (row 158), so no
       packet of the new incarnation exists when either takes it.
     - not yet written
   * - 160
     - An acknowledged response of the other table is dropped from the
       response register in the cycle in which a packet of that table is
       taken from the packet register. Both report to the other table on
       one channel, and the report of the take was lost, so its entry stayed
       queued there.
     - minor
     - A drop from the response register waits while the packet register
       is taken.
     - not yet written
   * - 161
     - Port 0's slot reads are held by the buffer for 10 cycles. A response
       whose slot read has an offered read held is taken back when its
       destination fails. Its slot went back to the free set in the next
       cycle, before the held read was granted, so the read reached a slot
       that a new owner could be writing. The word was dropped.
     - minor
     - The slot of a response taken back is freed only once its offered read
       has been granted. No new job is taken meanwhile.
     - ``fabric_tx_fail_held_rsp`` (two seeds)
   * - 162
     - After a software reset, the response to a read accepted before the
       reset that was still being fetched, or waited in the read
       comparator, left as the sync packet of the new incarnation and was
       not counted in ``EVT_DEST_DOWN``. The specification did not say
       whether such a response is failed, and the tests read it either
       way.
     - minor
     - The specification states that such a response is sent in the new
       incarnation, so each response to a read accepted before a reset is
       either failed and counted or sent once in the new incarnation
       (*Destination down*).
     - ``top_dest_fail_states`` (three seeds), ``top_dest_reset_rsp_held2``
   * - 163
     - Node 2a is synced on port 0 with a PIO read lost on the link. An
       ``ACK DENIED`` for the read arrives in cycle X, and the destination
       table takes a ``DEST_CMD`` reset of 2a in cycle X+1 or X+2. The ACK
       is applied while the entry is still live, so the transmitter reports
       a down, which the table takes one or two cycles after the reset and
       applies to the new incarnation. The node is down again although
       ``BUSY`` has read 0, and a write to it 40 cycles later is failed.
       Before the reset pulse of row 158 the window was X to X+2.
     - major
     - None in this release. The update does not carry the incarnation it
       was reported for, so the table cannot tell a late down from a new
       one. The specification states the case (*Destination down*), and
       it is listed in *Known issues*.
     - ``fabric_tx_reset_after_denied`` (expected to fail)
   * - 164
     - A rebind of a node is taken while port 0's link holds ``tready``
       low with a request waiting in port 0's queue register. A reset of
       any node written next is not taken until the rebind's notice is, so
       its ``BUSY`` stays set until the link moves or the link stall limit
       marks the port down. The register map did not say so.
     - minor
     - The register map states the wait under ``DEST_CMD``.
     - not yet written
   * - 165
     - No test held a request to the reset node itself in a queue
       register of the destination table, which is the only case in which
       the transmitter fails a request by the reset pulse when it loads it.
     - minor
     - Tests with a PIO write and a PIO read to the reset node waiting in
       the queue register, which must be failed once, answered with
       ``SLVERR`` for the read, and followed by a new-incarnation write
       that is not failed.
     - ``fabric_tx_reset_register``

   * - 166
     - Plain ``make pnr`` laid out ``qtm_read_cmp_desc``, a module below
       the read comparator, with its default parameter values. It covered
       one block, and the layout of every unit needed another target run
       by hand. The gate-level checks of the hub netlist were separate
       targets as well.
     - major
     - ``make pnr`` lays out all 21 layouts of the top's units several at
       once, proves each routed netlist equal to its RTL, runs the
       gate-level test and the reset check, and fails when any of them
       misses. One layout alone is ``make pnr-unit``.
     - ``make pnr``
   * - 167
     - ``qtm_read_cmp_desc`` laid out alone: the core made at 40%
       utilization is 37.6 µm square, and its four 6.08 by 16.8 µm macros
       with their 4 µm gaps fit it neither in one row nor in two. Macro
       placement stopped with the release memory's second column outside
       the core.
     - major
     - Before the core is made, the floorplan packs the macro rows on the
       core that the utilization would give, and lowers the utilization in
       steps of 1% until they fit, down to 20%. A layout whose rows fit
       keeps its core.
     - ``make pnr-unit PNR_TOP=qtm_read_cmp_desc`` (35% used), and the
       floorplans of ``qtm_access_table``, ``qtm_buf``, ``qtm_read_cmp``
       and ``qtm_selfcheck`` compared with those before the change
   * - 168
     - In the same layout, the rows took each macro of a RAM wrapper at the
       top of the layout for a memory of its own, because the wrapper has no
       parent instance, so the two columns of one memory could stand in two
       rows with other macros between them.
     - minor
     - The macros of a wrapper with no parent are kept together as one
       memory.
     - ``6_macro_rows.rpt`` of ``make pnr-unit PNR_TOP=qtm_read_cmp_desc``
   * - 169
     - A constraint file that lost one port's minimum or maximum delay, or
       a clock period other than 2,222 ps, passed the layout summary, which
       printed the clock as a fixed 2,222 ps.
     - major
     - The final report writes the clock periods, the ports without a
       delay of either type and the end points without a setup or hold
       check as the timer holds them, and the summary fails on any of them.
     - three deliberate test bugs in copies (*Layout flow* in the layout
       guide), and ``make pnr``
   * - 170
     - A slack between -0.05 and 0 ps was printed as ``-0.0`` and read as
       met, and a slack line that did not parse (``INF``, an exponent) was
       passed over.
     - minor
     - The slack tables are printed with three decimals, a leading minus
       counts as negative, and a line that does not parse fails the
       summary.
     - tables made by hand, read by the summary
   * - 171
     - The new end point check failed ``qtm_read_cmp`` on 128 end points
       with unbounded slack, all of them cell or macro outputs that drive
       nothing (unused sums of full adders, unused read data bits of
       register-file macros), where no path ends.
     - minor
     - Such outputs are listed and counted apart and do not fail the
       layout. Every other end point with unbounded slack still does.
     - ``make pnr`` (128 in ``qtm_read_cmp``, 88 in ``qtm_buf``, 9 in
       each transmitter and 6 in ``qtm_tx_node``)

   * - 172
     - ``make pnr PNR_JOBS="1 2"`` took the ``2`` for a target that make
       passed over, laid out the units and printed ``pnr: PASS`` with exit
       0. ``PNR_JOBS=-1`` ran every job at once.
     - major
     - ``PNR_JOBS`` and ``PNR_CORES`` must each be a whole number from 1,
       and every name of ``PNR_UNITS`` a layout of the top, before any
       layout starts.
     - deliberate test bugs of *Layout flow* in the layout guide
   * - 173
     - A layout job that died before it wrote its status left the reports of
       the unit's earlier run in place, and its row of the table showed
       their figures as this run's. A layout that stopped early had the
       earlier routed netlist proved equal again.
     - major
     - Each layout of ``make pnr`` deletes its unit's layout and equivalence
       folders before it starts.
     - the same deliberate test bugs
   * - 174
     - A second ``make pnr`` started in the same tree 45 s after the first
       deleted the first run's layout in mid-flow. The first failed and the
       second passed.
     - minor
     - ``make pnr`` holds a lock in its status folder from the first layout
       to the table, and a second run fails at once.
     - the same deliberate test bugs

The budgets were recomputed and confirmed: 27,392 of 28,672 bytes of SRAM
macros, a link efficiency of 512 of 544 bytes (94.1%), about 15 slots in use
at the throughput target, 0.90 to 0.94 slice R beats per cycle, and the
per-stage rules for the clock. No fault-coverage shortfall could be shown.
The later review recomputed about 16 slots in use at the read throughput
target (15 to 18), about 13 to 14 inbound entries held in reserve with about
17 left for inbound writes, 8 to 10 of the 28 read credits of each
transmitter, 3.6 buffer accesses per cycle (3.8 with unaligned reads) and
about 12 of the 32 reads outstanding per slice, all within the plan.
The platform's register-file models cannot be used in simulation, so the RAM
wrapper carries its own models.
