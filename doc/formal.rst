Formal proofs
=============

SymbiYosys proves a few properties that simulation misses most easily: that a
voted op has a majority behind it, that every live slice receives the same
inbound sequence, that acceptance advances a source's sequence number once
per accepted packet, that the transmitters' outstanding table never loses
or duplicates an entry, that an ACK is applied to an outstanding entry at
most once per load, and that the queue checkers see every single upset of
their control state. Each proof runs on the unit's own
RTL, read with ``read_slang``, inside a harness in ``formal/`` that drives
the unit's inputs as the specification allows and states the property as
immediate assertions. The same property is written as concurrent SVA in a
checker bound into the unit for simulation (``*_proof_checker.sv``, listed in
the unit's ``*_sva.f``), so every unit and top-level test checks it too.
The voter's simulation checker (``qtm_pio_majority_checker``) is written
from the voter's ports alone, so that it does not follow the voter's
internals, and is described below.

You run the proofs with ``make formal``, which calls
``formal/run_formal.py``. It runs every proof and then every planted fault,
in parallel (``QTM_FORMAL_JOBS`` runs at a time, by default two), and prints
each run's result, engine, depth or induction, wall time and CPU time, and
the wall and CPU time of the whole target. The
target fails when a tool is missing, a proof does not pass (a failed
assertion, an unknown result, a tool error) or runs past its limit
(``QTM_FORMAL_TIMEOUT``, 900 s), and when a planted fault does not make its
proof fail. It needs Yosys with ``read_slang``, SymbiYosys, Yices, Bitwuzla
and ABC.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 16 34 30 20

   * - Proof
     - Property
     - Assumptions
     - Depth or induction
   * - ``fifo_flip``
     - ``qtm_fifo`` at depths 4 and 3 (width 2): one inverted bit of a
       pointer, the count, the ready flag or one of their parity bits, at
       any clock edge, raises ``parity_err_o`` in the cycle the bit is
       visible. Without an upset ``parity_err_o`` stays low. The proof
       script makes the upset with Yosys's ``mutate`` command, which inverts
       the chosen register input bit while a free harness input selects it.
       In simulation the checker compares each of these registers with the
       value its next-state logic gave it one cycle before.
     - Reset in the first cycle. At most one upset, outside reset and clear,
       and reset stays high in the next cycle, since the check is off in
       reset. Pushes, pops and clear are free.
     - unbounded (PDR)
   * - ``evq_flip``
     - ``qtm_rdv_evq`` at depth 4 with two writers: the same for its
       pointers, count and state parity bit.
     - As above, without clear.
     - unbounded (PDR)
   * - ``rx_accept``
     - For sources 4 and 5, which share one word of the sequence table,
       every packet that acceptance commits (delivered or denied) is either
       a stream start by the rules of *Incarnation and sync* or carries
       exactly the expected number of the current stream. A record is
       written only in the cycle after such a commit, and holds that
       packet's number plus one, its incarnation and the synchronized or
       denied state.
     - The proof starts from the state that reset and the 128-cycle table
       sweep leave, computed by simulation in the proof script, and stays
       out of reset. Headers on both ports, every header field, the
       lookup's answers, the resources and the configuration are free in
       every cycle. Payloads carry one free bit.
     - bounded, 13 cycles after the sweep
   * - ``tx_entries``
     - ``qtm_tx_alloc`` and ``qtm_tx_entries`` with all 32 entries: the free
       count equals the number of free entries, the offered entry is free
       while the count is not zero, and every entry is held exactly from
       its load to its free (see *Outstanding table*).
     - Reset in the first cycle, then free. The table's stages are free
       inputs within the table's own gating.
     - complete (k-induction, depth 1). The cover task shows an entry
       loaded again after its free, and an ACK, a reap and a load in one
       cycle.
   * - ``tx_ack_once``
     - ``qtm_tx_retire`` (ACK matching with its queue, the reap and the
       allocator), ``qtm_tx_entries`` and ``qtm_tx_action`` with all 32
       entries: no ACK is applied to an entry twice between two loads, a
       held entry that an ACK was applied to carries its acked or fail
       flag, the action stage frees such an entry and does not send it
       again, and it never acts on an entry in the cycle an ACK is applied
       to it (see *ACK retirement*).
     - As ``tx_entries``, and a load takes a free entry. ACKs on both
       receivers, with every field, and the action stage's queue heads are
       free.
     - complete (k-induction, depth 1). The cover task shows an entry
       retired after its timeout ran out and freed by its action, and the
       action stage waiting while an ``ACK OK`` is applied to the entry it
       holds.
   * - ``voter_decide``
     - The decision logic (``qtm_pio_vote_decide``) executes an op only when
       every slice that stays live after the decision's vote-outs presented
       the op and agrees with the executed copy (the held entry, or the
       dissent copy), and those slices are a strict majority of the live
       slices, or one slice without a probation bit stands where a slice
       with a probation bit was voted out (the two-live rule of *Outcome
       table*). Each slice voted out carries skew when its copy is absent or
       its op is discarded and miscompare when its copy differs, and the
       miscompare flag is set exactly when such a slice is voted out. A halt
       reports a miscompare when two copies were presented, and a skew
       timeout alone when one agreeing copy was presented among two or
       three live slices.
     - None. Every input is free. The harness reads the core's per-slice
       state as the specification means it: a slice presented the head op
       when its count passed it, and its copy disagrees with the held entry
       when the core marked it bad at the head.
     - complete (the logic holds no state, so k-induction of depth 1 covers
       every input)
   * - ``voter``
     - When the voter executes op *n*, every slice that stays live after
       the decision's vote-outs presented op *n*, and its copy agrees with
       the executed op on the fields that *What is compared* names. The
       slices that stay live are a strict majority of the live slices, or
       one slice without a probation bit stands where a slice with a
       probation bit was voted out (the two-live rule of *Outcome table*).
     - Reset in the first cycle, enable on, skew limit 1 to 4 cycles, a
       live set that only loses the slices the voter votes out, no joins,
       and a probation vector that stays. Ops offer free write and error
       flags, one address bit and one data bit, to slice memory. Halt,
       transmitter, register and response answers are free. The first
       four ops of each slice are checked.
     - bounded, 7 cycles from reset. The cover task shows an executed op
       with three live slices that differ at step 4 and a vote-out request
       at step 5.
   * - ``replicator``
     - Every two slices that stay live receive the same sequence of write
       addresses and lengths, and the same sequence of first write beats
       and read values, in the same order. The first three of each are
       checked.
     - Reset in the first cycle. No slice is live after reset, as the
       membership unit ensures, until software sets a free live set once.
       Vote-outs take effect in the next cycle, with no joins. Ops are short
       writes without a buffer slot, ring entries and read values, with few
       free address, length and data bits, offered in any cycle. Slices
       answer AW, W, B and read values at will, without errors.
     - bounded, 9 cycles from reset. The cover task shows two slices with
       two items each at step 5.

Properties in simulation
------------------------

Every proven property, except the shadow bits of ``tx_entries``, is also
a concurrent assertion in a checker that is bound into the unit and listed
in its ``*_sva.f``, so every unit and top-level test that contains the unit
checks it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Bound checker
   * - ``fifo_flip``
     - ``qtm_fifo_proof_checker``
   * - ``evq_flip``
     - ``qtm_rdv_evq_proof_checker``
   * - ``rx_accept``
     - ``qtm_rx_accept_proof_checker``
   * - ``replicator``
     - ``qtm_replicator_proof_checker``
   * - ``voter``, ``voter_decide``
     - ``qtm_pio_majority_checker``
   * - ``tx_entries``
     - ``qtm_tx_alloc_proof_checker`` and ``qtm_tx_entries_proof_checker``
   * - ``tx_ack_once``
     - ``qtm_tx_ack_once_proof_checker``, bound into ``qtm_tx_table``

Voter majority in simulation
----------------------------

``qtm_pio_majority_checker`` keeps every copy that a tracked slice hands to
the voter in a queue of its own, and takes the oldest copy of every tracked
slice off its queue when the voter executes an op (``decided_o``). One cycle
later, when the vote-outs of that decision show on the voter's vote-out
port, it checks that every tracked slice that stays live had a copy and
that the copy agrees with ``decided_op_o`` on the fields of *What is
compared*, and that the slices that stay live are a strict majority of the
slices the voter counts, or the one slice that the two-live rule leaves
after voting out a slice with a probation bit. A slice is tracked from the
cycle after software makes it live, and not after a join, until it leaves,
the hub is disabled or halts.

The checker that it replaces compared against ``member.live`` in the cycle
of the decision. The voter stops counting a slice as soon as it has asked
for its vote-out, one cycle before membership clears the live bit, so an op
decided in that cycle was judged against a slice that had already been
voted out, and the checker fired on correct majorities. The new checker
follows the requested vote-outs from the vote-out port until the live bit
falls, as the voter does.

It was run on ``pio_voter``, ``pio_voter_seed2``, ``pio_voter_seed3``, the
top-level tests ``top_pio*``, ``top_lone*``, ``top_dmr*`` and
``top_random_brief``, and 17 more top-level tests with votes, joins, resets
and voter faults (``top_voter_fault_*``, ``top_join*`` but
``top_join_stall_rate``, ``top_rendezvous``, ``top_reset_global``,
``top_soft_reset``, ``top_reset_soft_traffic`` and ``top_read_probation``),
and all pass. The voter's unit test switches it off
during its control-copy fault cases, like the voter's own checker, because a
faulty control copy executes a wrong op before self-check freezes the
outputs. The fault-injection test ``pio_voter_fault_majority``
forces a wrong leader FIFO read, so that the voter executes an op that no
slice presented, with the voter's own checker silenced by its enable input,
and the checker fires before self-check halts the hub.

Outstanding table
-----------------

``tx_entries`` proves, on ``qtm_tx_alloc`` and ``qtm_tx_entries`` wired as
the transmitter's table wires them, that the table never loses or
duplicates an entry:

* the free count always equals the number of entries in the free state;
* while the count is not zero, the entry offered for the next load is free,
  so a load never takes a held entry;
* for every entry, a shadow bit set at its load and cleared at its free
  always equals whether the entry is held.

The stages around the two modules are free inputs, constrained as the
table's own gating constrains them: each free names a held entry, no entry
is freed twice in a cycle, every other event names a held entry, an entry
that is freed has no other event in that cycle, a failed handoff never
frees in a cycle in which the action stage frees (the two share one free
input of the allocator), and a load comes only while the free count is not
zero. The same constraints are concurrent
assertions in ``qtm_tx_entries_proof_checker``, bound into
``qtm_tx_entries``. The first two properties, and that a load takes a free
entry, are checked in ``qtm_tx_alloc_proof_checker`` and
``qtm_tx_entries_proof_checker``, so every transmitter and top-level test
checks both what the proof assumes and most of what it proves. The shadow
bit of every entry is kept only in the proof harness, not in simulation. The 37 ``fabric_tx`` tests, the 17 top-level tests named above
and 49 top-level tests of acknowledgment, retry, failover, link stalls,
destination resets and lossy links (those whose names contain ``ack``,
``dest``, ``failover``, ``link_stall``, ``lossy``, ``rebind``, ``resend``,
``retry``, ``stall``, ``backpressure`` or ``back_to_back``, and
``top_random_short``) pass with them.

The proof runs on the package as it is, with 32 entries. The three
properties are true at every size but are not inductive by themselves,
because the free count is a sum over all entries and a solver that must
add up 32 entries in two consecutive states to check one step does not
finish. The harness therefore carries helper invariants that make the
properties hold after one step from any state that satisfies them all:

* the offered entry is free whenever any entry is free;
* a count of the free entries below each index (33 harness registers, the
  one below index 0 always zero) is moved at each step by the frees and
  loads of the entries below that index, and two neighbouring counts
  differ by exactly whether the entry between them is free;
* the count below index 32 equals the allocator's free count.

Each step of the second invariant involves one entry, so the solver checks
the 32 entries one by one instead of as a sum. The proof is a complete
k-induction of depth 1 with Bitwuzla. Without the helper invariants, the
induction step with Yices had not finished after several minutes, and PDR
timed out on a frame around frame 33. With them, Yices had not finished
the induction step after 4 minutes and Boolector not after 400 s of wall
time, on a machine loaded by other jobs. The cover task still runs with
Yices.

ACK retirement
--------------

An ``ACK OK`` frees a sent entry at once. An entry whose timeout has run
out (``EntRetry``), or that waits to be sent again (``EntQueued``), is
retired instead: the ACK sets the entry's acked flag, and the action stage
frees the entry when it takes it up. An ``ACK DENIED`` or ``ACK RESYNC``
sets the fail flag in the same way. ``tx_ack_once`` proves that an ACK is
applied to an entry at most once per load of the entry, in every state of
the entry.

The harness wires ``qtm_tx_retire``, ``qtm_tx_entries`` and
``qtm_tx_action`` as the table wires them. It keeps a shadow bit per entry,
set in the cycle after an ACK is applied to the entry (``apply_o`` of
``qtm_tx_ack``) and cleared at the entry's load, and proves that:

* no ACK is applied to an entry whose shadow bit is set;
* a held entry whose shadow bit is set carries its acked or fail flag;
* when the action stage acts on an entry whose shadow bit is set, the
  action is ``ActFree`` or ``ActFail`` and frees the entry, and the stage
  does not move the entry to the other port, hand it over, load it into
  the retry register or fetch a replay;
* the action stage never acts on an entry in the cycle in which an ACK is
  applied to it, so the action sees the flags that the ACK leaves.

The ACKs of both receivers are free in every field and every cycle, and
so are the report room, the sends, drops, timeouts, relays and moves, the
queued and handoff failures, the action stage's queue heads, busy flags,
retry limits and read response state, the new packets and the destination
notices and updates. The reap of failed entries is the design's own. The
inputs are constrained as in ``tx_entries`` (see *Outstanding table*), with
one constraint more: a load takes a free entry. ``tx_entries`` proves this
of the allocator, and ``qtm_tx_entries_proof_checker`` checks it in
simulation. The inputs of ``qtm_tx_retire`` that only start timers (the
drop flag and last beat of a handoff, and the head of the link pipe) are
tied low, because the proof contains no timers.

The proof runs with the package's 32 entries and the ACK queue's eight
records. The model that ``make formal`` builds holds 1,547 register bits
and the 320 bits of the queue's memory. The proof is a complete
k-induction of depth 1 with Bitwuzla. Two helper invariants keep it to one
step: in the ACK stage and in the action stage, the one-hot copy of the
entry index names the same entry as the index. In the ``make formal`` run
under *Results*, the proof took 9.1 s of CPU time and its cover task
8.9 s.

``qtm_tx_ack_once_proof_checker``, bound into ``qtm_tx_table``, keeps the
same shadow bits and makes the first three checks as concurrent assertions,
and ``a_c1_after_ack`` of ``qtm_tx_table_checker`` makes the fourth, so
every transmitter and top-level test checks them. At the table the checker
sees the action, the free, the move to the other port and the replay. The
handoff and the retry register load are decided inside the scheduler from
the action. Every ``fabric_tx`` and top-level test of ``make test`` runs
with both checkers. With the acked flag left out of ACK matching,
``fabric_tx_retry_double_ack`` makes ``a_ack_once`` fire, and with the
action stage's wait removed it makes ``a_c1_after_ack`` fire.

Planted faults
--------------

These are deliberate test bugs. Each is applied by ``make formal`` to a copy
of one RTL file, never to the file itself, and the proof it names must fail
on the copy. A proof by PDR is run on the fault as a bounded check of 20
cycles with Yices, and the two table proofs are run as bounded checks of
20 cycles with their own engine. A bounded proof keeps its engine and depth.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Fault
     - Proof
     - Change in the copy
   * - ``fifo_no_state_check``
     - ``fifo_flip``
     - ``qtm_fifo``: the state error (pointer parity, count parity, pointer
       distance and ready flag) is tied low. Each of those four checks alone
       still catches every single upset, so only all of them together fail
       the proof.
   * - ``evq_no_state_parity``
     - ``evq_flip``
     - ``qtm_rdv_evq``: the state parity comparison is tied low.
   * - ``accept_no_w_bypass``
     - ``rx_accept``
     - ``qtm_rx_accept``: the verdict ignores the W bypass, so a header
       taken two cycles after one of its source is judged against a stale
       record.
   * - ``voter_single_copy``
     - ``voter_decide``
     - ``qtm_pio_vote_decide``: one agreeing copy is enough to execute.
   * - ``replicator_value_passed_over``
     - ``replicator``
     - ``qtm_repl_writer``: a read value counts as handed over without its
       slice's ready, so a slice that is not ready misses it.
   * - ``tx_alloc_offer_loaded``
     - ``tx_entries``
     - ``qtm_tx_alloc``: the next offer ignores the load, so the entry just
       loaded is offered again.
   * - ``tx_alloc_count_reset_short``
     - ``tx_entries``
     - ``qtm_tx_alloc``: the free count is reset to 8 instead of the number
       of entries. A proof at 8 entries would not see it.
   * - ``tx_entries_ack_unmarked``
     - ``tx_ack_once``
     - ``qtm_tx_entries``: an ``ACK OK`` for an entry that is not in the
       sent state leaves the acked flag clear, so the entry stays live and
       takes the next ACK as well.
   * - ``tx_action_resend_acked``
     - ``tx_ack_once``
     - ``qtm_tx_action``: an acked entry whose read response was fetched
       again is resent instead of freed.
   * - ``tx_action_ack_race``
     - ``tx_ack_once``
     - ``qtm_tx_action``: the stage does not wait for an ACK being applied
       to its entry, so it can retry, fail over or fail a packet that the
       ACK frees.

Results
-------

The figures are from one run of ``make formal``, with the default of two
runs at a time, on a machine shared with other jobs. All 23 runs passed,
and every planted fault made its proof fail. The whole run took 134 s of
wall time and 296 s of CPU time (287 s user and 9 s system, as
``/usr/bin/time`` reports). The CPU time of a run counts every tool that it
starts, and the base case and induction step of a proof run side by side,
so a run's CPU time can exceed its wall time.
``.ci/run`` runs the target with a job for each core
(``QTM_FORMAL_JOBS=$(nproc)``).

.. list-table::
   :header-rows: 1
   :widths: 30 18 22 16 14

   * - Run
     - Engine
     - Depth or induction
     - Wall time
     - CPU time
   * - ``replicator`` (bmc)
     - abc bmc3
     - bounded, 9
     - 48.4 s
     - 57.7 s
   * - ``replicator`` (cover)
     - smtbmc yices
     - cover, 9
     - 3.9 s
     - 4.1 s
   * - ``tx_entries`` (prove)
     - smtbmc bitwuzla
     - k-induction, 1
     - 52.3 s
     - 53.3 s
   * - ``tx_entries`` (cover)
     - smtbmc yices
     - cover, 6
     - 4.9 s
     - 5.3 s
   * - ``voter`` (bmc)
     - abc bmc3
     - bounded, 7
     - 24.3 s
     - 28.9 s
   * - ``voter`` (cover)
     - smtbmc yices
     - cover, 7
     - 12.3 s
     - 13.9 s
   * - ``tx_ack_once`` (prove)
     - smtbmc bitwuzla
     - k-induction, 1
     - 6.8 s
     - 9.1 s
   * - ``tx_ack_once`` (cover)
     - smtbmc yices
     - cover, 6
     - 7.7 s
     - 8.9 s
   * - ``rx_accept``
     - smtbmc bitwuzla
     - bounded, 13
     - 29.5 s
     - 29.9 s
   * - ``voter_decide``
     - smtbmc yices
     - complete (no state)
     - 0.6 s
     - 0.8 s
   * - ``fifo_flip`` (depth 4)
     - abc pdr
     - unbounded
     - 0.9 s
     - 0.9 s
   * - ``fifo_flip`` (depth 3)
     - abc pdr
     - unbounded
     - 0.8 s
     - 0.8 s
   * - ``evq_flip``
     - abc pdr
     - unbounded
     - 1.3 s
     - 1.3 s
   * - fault ``replicator_value_passed_over``
     - smtbmc yices
     - bounded, 9
     - 8.9 s, fails
     - 9.2 s
   * - fault ``tx_alloc_offer_loaded``
     - smtbmc bitwuzla
     - bounded, 20
     - 5.1 s, fails
     - 5.6 s
   * - fault ``tx_alloc_count_reset_short``
     - smtbmc bitwuzla
     - bounded, 20
     - 4.5 s, fails
     - 5.0 s
   * - fault ``tx_entries_ack_unmarked``
     - smtbmc bitwuzla
     - bounded, 20
     - 17.2 s, fails
     - 19.0 s
   * - fault ``tx_action_resend_acked``
     - smtbmc bitwuzla
     - bounded, 20
     - 17.9 s, fails
     - 19.8 s
   * - fault ``tx_action_ack_race``
     - smtbmc bitwuzla
     - bounded, 20
     - 11.7 s, fails
     - 13.2 s
   * - fault ``accept_no_w_bypass``
     - smtbmc bitwuzla
     - bounded, 13
     - 7.2 s, fails
     - 7.5 s
   * - fault ``voter_single_copy``
     - smtbmc yices
     - complete (no state)
     - 0.8 s, fails
     - 0.8 s
   * - fault ``fifo_no_state_check``
     - smtbmc yices
     - bounded, 20
     - 0.6 s, fails
     - 0.6 s
   * - fault ``evq_no_state_parity``
     - smtbmc yices
     - bounded, 20
     - 0.6 s, fails
     - 0.6 s

What is not proved
------------------

* The outstanding table proof covers the two modules below
  ``qtm_tx_table``, not the stages that drive them. What it assumes of
  those stages is checked only in simulation, by
  ``qtm_tx_entries_proof_checker``.
* ``tx_ack_once`` shows that the action stage frees a retired entry when
  it takes the entry up, not that it takes it up. The timers and resend
  rounds that bring an entry to the action stage are free inputs, and
  what the proof assumes of the stages around it is checked only in
  simulation, as for the outstanding table proof.
* ``tx_ack_once`` shows that no later action sends a retired entry again,
  but a copy can already be on its way when the ACK is applied. The retry
  and handoff registers, the peer's register and the read response path
  take such a copy out so that it is not sent, and none of them is part
  of the proof. The cover task shows an ACK applied in the cycle the
  action stage loads the entry into the retry register, a case that only
  the retry register keeps from being sent.
* The voter and the replicator are proved on the whole unit only to a small
  bound from reset (7 and 9 cycles), with few free bits in each op and no
  joins. The voter's decision logic alone is proved for every input, but the
  link between it and the stored copies (that a slice is marked bad exactly
  when its copy differs from the held one) is proved only within the bound.
* Acceptance is proved for two sources that share a table word, to 13 cycles
  after the table sweep. Sources in other words follow the same logic with a
  different address.
* The queue proofs cover ``qtm_fifo`` at depths 3 and 4 and ``qtm_rdv_evq``
  at depth 4. Deeper instances use the same code with wider pointers. Other
  queues in the hub carry parity on their entries only, not on their
  pointers, so they have no such proof.
* A single upset is proved to be flagged in the cycle it appears. Two
  upsets, and upsets of the memory words, are not covered.
* The voter's simulation checker does not follow a slice that became live
  by a join, because the ports do not show which of its copies the voter
  counts before the commit. Such a slice still counts toward the live set
  of the majority rule, but its copies are not compared.
* The replicator harness makes slices live only after reset, as the
  membership unit does. With a slice live in the first cycle after a
  one-cycle reset, the writers take their start pointer from the queue's
  tail before it has been reset, and hand out stale entries. The hub never
  does this, because no slice is live after reset, but a unit test that
  drives the replicator directly must hold reset for two cycles or keep the
  slices inactive in the first one.
