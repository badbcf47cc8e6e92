Protocol models
===============

Three Murphi models check the fabric protocol before and alongside its RTL. The first follows the messages of the acknowledgment, retry and resynchronization protocol between two nodes. The second follows the link, where go-back-N, resend rounds and failover meet. The third follows the acceptance pipeline (``qtm_rx_accept``) cycle by cycle, because that pipeline reads a source's sequence state and writes it back several cycles later. All three are checked with rumur at the smallest sizes at which requests collide. You run them with ``make model``, which calls ``model/run_models.sh``. The script fails when rumur or the C compiler is missing, when a model reports an error or runs past its time limit of five minutes, and when a variant does not fail with its named error. ``make model`` runs outside CI, as the requirements ask, and needs the Debian package ``rumur``. Set ``QTM_MODEL_THREADS`` to limit the threads of each verifier (0, the default, takes every hardware thread).

The script also checks a variant of each model with one rule of the design taken out. Each variant is a copy made by the script and must fail with a named error. This shows that the property that catches the missing rule can fail at all.

Message model
-------------

``model/protocol.m`` has one sender node and one receiver node joined by two ports. Data packets go from the sender to the receiver and acknowledgments come back on the port the packet arrived on. Each port loses, duplicates, delays and reorders packets in both directions. A channel holds a small number of packets in any order, any packet can be dropped, and a packet can be received while a copy stays behind, which is how a duplicate arrives.

The sender keeps the destination state of the architecture: incarnation, next sequence number, bound port, down flag, and the two sync flags (the next new packet carries sync, and the sync packet is outstanding). It has one outstanding table per port, and a packet's tag names the port and the entry. A timeout may happen at any time, which also covers an acknowledgment that arrives after its timer ran out. A packet is retried on its bound port up to the same-port limit. The destination is then rebound to the other port, the entry moves to that port's table and the packet is retried there up to the other-port limit, after which the destination goes down and every outstanding packet fails. The receiver keeps the per-source state (unsynchronized, incarnation, expected sequence number, error state after a denial) and answers OK, DENIED or RESYNC by the rules of the interface specification, section Sequencing and acknowledgment. Acceptance needs room for the acknowledgment, otherwise the packet is dropped without one.

Resets are explored too. Software can reset a destination that is down, which starts a new incarnation with a sync packet. A reset of the sending hub loses its tables and starts every destination from a newer incarnation base. A reset of the receiving hub leaves the source entry unsynchronized and the hub disabled until software enables it.

The model checks these properties:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - exactly once, in order
     - The receiver delivers no message twice and never one older than the last it delivered (assertion at delivery).
   * - acknowledged means delivered
     - A message whose packet was acknowledged OK was delivered. A lost DENIED or RESYNC therefore cannot turn into success.
   * - denied message never acknowledged
     - A message that the access check refuses is never acknowledged OK.
   * - sync hold
     - While the sync packet is outstanding it is the only outstanding packet.
   * - window
     - No more packets are outstanding than the window allows.
   * - unexpected messages
     - An OK for a sync packet that is not outstanding, a RESYNC for the sync packet of the current incarnation, and a RESYNC of the current stream without a reset of the receiver are errors.
   * - progress
     - From every reachable state, a state can be reached in which every message is acknowledged, failed or abandoned by a reset and nothing is outstanding (rumur liveness). A state with no enabled rule is a deadlock.

.. list-table:: Sizes of the message model
   :header-rows: 1
   :widths: 40 20 40

   * - Parameter
     - Value
     - Hardware value
   * - messages offered by the sender
     - 3
     - unbounded
   * - packets outstanding to the destination
     - 2
     - 32 per port
   * - sequence numbers
     - 2 bits, half window 2
     - 16 bits, half window 32,768
   * - incarnations
     - modulo 8, half space 4
     - modulo 256, half space 128
   * - packets a data channel holds
     - 2 per port
     - fabric dependent
   * - acknowledgments an ACK channel holds
     - 1 per port
     - fabric dependent
   * - same-port and other-port retries
     - 1 and 1
     - ``RETRY_LIMITS``, 3 and 3 after reset
   * - resets (sender, receiver and destination resets together)
     - 2
     - unbounded

The model leaves these out:

* Traffic in the other direction, read requests and responses, and more than one source or destination. The nodes are symmetric and each ordered pair has its own state, so one direction between two nodes covers the rules.
* Wrap-around of sequence numbers and incarnations. Three messages never reuse a sequence number within one incarnation, and two incarnation changes stay within half the incarnation space. The hardware relies on the half windows (32,768 sequence numbers, 128 incarnations) being far larger than what a packet's lifetime in the fabric allows.
* Link stalls, which mark a port down and move its packets like a failover.
* Payload contents, CRC errors (a CRC error is a drop) and the capacity of the outstanding tables. The move to the other port's table always finds a free entry because the window is smaller than a table.

Link model
----------

``model/link.m`` follows three packets from one sender to one destination over two ports, under the transmitter rule that replaces per-packet timers. Packets to a destination go out, and go out again, in sequence order on the port that the destination is bound to when they are sent. Only the oldest unacknowledged packet's timer decides a resend. When it runs out, every unacknowledged packet to that destination is sent again behind it, in sequence order, as one round. Each send restarts that packet's timer at its last beat. The retry count belongs to the round: a round is sent on the bound port up to the same-port limit, then the destination is rebound to the other port and the count starts again for the other-port limit, and after that the destination goes down and every packet that is not acknowledged fails. The count and the phase start again when the oldest packet is acknowledged. The receiver accepts only the expected sequence number, acknowledges a number in the half window behind it again without delivering it, and drops anything else without an ACK.

A second configuration of the same model, checked as ``link_younger_waits``, sends a packet other than the oldest again only once its own timer has run out. A younger packet whose timer runs out early waits for the round to reach it, and a new packet waits behind it. It must pass as well.

Each port keeps its packets in order but loses and duplicates them, in both directions, and the two ports interleave freely, so a packet sent on one port can overtake an older one on the other. A port can also fail for good. A timeout may happen at any time after a send, which covers a late packet and a late ACK.

To state that the destination stays up while the losses stay within the retry limits, the model counts losses. A loss is one of these:

* a dropped copy of a packet's last send, or a dropped ACK of it
* a timeout while that copy or its ACK is still on the way (a late packet or ACK)
* a port that fails, which counts as the same-port limit plus one, because it takes the first send and every same-port resend of a round.

Copies of earlier sends are dropped without counting. Each failed round needs at least one loss, so with at most same-port limit plus other-port limit losses the destination must stay up. The model explores one loss beyond that, so that the destination can go down and the other properties are checked across it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - packet delivered twice
     - The receiver delivers no packet twice (assertion at delivery).
   * - packet delivered out of order
     - The receiver delivers each packet only after every older one (assertion at delivery).
   * - acknowledged means delivered
     - A packet whose ACK reached the sender was delivered.
   * - no destination down within the loss budget
     - The destination goes down only after more losses than the same-port and other-port limits together.
   * - every packet acknowledged or failed
     - From every reachable state, a state can be reached in which every packet is acknowledged or failed (rumur liveness). A state with no enabled rule is a deadlock.

.. list-table:: Sizes of the link model
   :header-rows: 1
   :widths: 40 20 40

   * - Parameter
     - Value
     - Hardware value
   * - packets to the destination, all outstanding at once
     - 3
     - up to 32 per transmitter
   * - sequence numbers
     - 3 bits from 6, so they wrap, half window 4
     - 16 bits, half window 32,768
   * - packets and ACKs a port holds in flight
     - 2 and 2
     - fabric dependent
   * - same-port and other-port limits
     - 1 and 1
     - ``RETRY_LIMITS``, 3 and 3 after reset
   * - losses
     - 3
     - unbounded

The model leaves these out:

* Incarnations, sync, denial and resets, which the message model covers. Every packet is acknowledged ``OK`` or not at all.
* Reuse of table entries. Each packet has its own entry, so a stale ACK never meets a newer packet in its entry.
* Link stalls and software rebinding. A failed port loses what it carries, which is what a stall does to the packets it holds.
* Other destinations on the same port, and the wait for a read response that is fetched again. The send rule is modelled by order alone, so a round can be delayed for any time.
* Reordering inside one port. The fabric delivers a port's packets in order. Without that, packets behind a lost one arrive ahead of it and rounds fail without a loss.

With four packets the model has 1,501,200 states and took 50 s on two threads, in a separate run of its verifier outside ``make model``.

The script checks these variants of the link model, each with one rule taken out:

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Variant
     - Rule taken out
     - Must fail with
   * - ``link_entry_timers``
     - rounds: every packet has its own timer and counts its own retries, and a resend goes out as soon as it is ready, as the earlier transmitter did
     - no destination down within the loss budget
   * - ``link_no_failover``
     - the move of the round to the other port
     - no destination down within the loss budget
   * - ``link_small_half_window``
     - a half window of at least the packets outstanding (the variant has 2 for 3)
     - no destination down within the loss budget
   * - ``link_no_timer_restart``
     - the restart of a packet's timer at a resend
     - every packet acknowledged or failed
   * - ``link_duplicate_delivered``
     - delivering nothing for a duplicate
     - packet delivered twice
   * - ``link_accept_ahead``
     - accepting only the expected number (the variant accepts any number outside the half window behind)
     - packet delivered out of order
   * - ``link_ack_out_of_window``
     - dropping without an ACK a number outside the half window behind
     - acknowledged means delivered

The timer variant runs with deadlock detection off, because without the restart the verifier stops at a deadlock before it reaches the liveness check.

Pipeline model
--------------

``model/accept_pipeline.m`` follows the stages of ``qtm_rx_accept`` as the RTL now has them, one rule firing per clock edge. The pipeline has five stages. A header is taken in the first cycle, its source entry is read from the sequence table in the second, the read data are classified in the third, the verdict is formed in the fourth and the packet commits in the fifth. The committed entry goes to a registered write port and is written to the table in the cycle after the commit. The sequence table is a register file with one read and one write port, in which a read and a write of the same word in one cycle return the old word. The two receivers hand over at most one header per cycle between them.

Because the write lands two cycles after the verdict and the read is issued two cycles before it, a header misses the updates of the four packets ahead of it. The verdict takes the newest of them for its source, in this order of priority:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Bypass
     - Source of the entry at the verdict
     - Needed for a header of the same source taken
   * - commit
     - the packet ahead, if it commits in this cycle
     - one cycle after the earlier one
   * - W
     - the entry committed one cycle before, written to the table in this cycle
     - two cycles after the earlier one
   * - W2
     - the entry committed two cycles before
     - three cycles after the earlier one
   * - W3
     - the entry committed three cycles before, written in the cycle of the table read
     - four cycles after the earlier one

In the commit stage the packet commits only if everything it needs is free (an ACK queue entry for its port, an op queue entry for a delivery, the hub enabled and not halted). A ``READ_REQ`` also needs a buffer slot on offer and a response entry in the transmitter bound to its source. These checks are made in the same commit stage and add no stage, stall or bypass, so to the model they are part of the one free choice per cycle. A packet that does not commit leaves the entry unchanged. There is no stall inside the pipeline, and a header is taken only when the table sweep is done. A reset empties the pipeline and the bypass registers, leaves the table contents as they are and sweeps the table to unsynchronized through the write port, and no header is taken until the sweep write has been issued.

The check is that every verdict and every new entry equal what the same headers give when they are taken one at a time, in order, against a reference table that is updated at each commit. When the pipeline and the write register are empty the table must equal the reference.

.. list-table:: Sizes of the pipeline model
   :header-rows: 1
   :widths: 40 20 40

   * - Parameter
     - Value
     - Hardware value
   * - sources
     - 2, one table word
     - 256, two a word
   * - sequence numbers
     - 1 bit, half window 1
     - 16 bits, half window 32,768
   * - incarnations
     - 1 bit (a different one counts as newer)
     - 8 bits
   * - headers per cycle
     - 0 or 1
     - 0 or 1
   * - table sweep after reset
     - 1 cycle
     - 128 cycles

The model leaves these out:

* The take cycle. The header touches no state in it, so the model starts a header at its table read, and allows a read only where a take one cycle earlier was allowed.
* The cycle in which the RTL classifies. The RTL registers one class for the read data and one for each of W, W2 and W3, formed from the commit stage, W and W2 one cycle before the verdict. The model forms the same classes at the verdict from W, W2 and W3, which by then hold exactly those entries, and chooses the header fields there. This correspondence was established by reading the RTL and is not checked by the model.
* Out-of-window sequence numbers. With 1-bit sequence numbers every number other than the expected one is a duplicate, so no packet is dropped for its number. A drop writes nothing and needs nothing at the commit, like a packet that does not commit, which the model has. With sequence numbers modulo 3 the model has 5,837,332 states and took 332 s in a separate run of its verifier, past the five-minute limit, so it was cut down to this size.
* The access table lookup, which runs alongside the first stages. Its result is a free input in the verdict cycle, offered only where the pipeline's class is the next number, because any other verdict does not depend on it.
* The packing of two sources into one table word. At two sources the model's table is the RTL's single word, and a write changes only the entry of its source, as the bit mask does.
* Parity errors in the table or the access table, packet types other than a write, payload and slot handling, read responses, and the contents of the ACK and op queues. Whether the commit finds its resources is one free choice per cycle, which covers every combination because only one packet is in the commit stage.
* Which receiver a header came from and the arbiter's fairness. Both receivers feed the same read port, so only the order of headers matters.

The two sources are a scalarset, and the verifier uses exhaustive symmetry reduction, which at two sources tries both orders.

Results
-------

The figures are from one run of ``make model`` with ``QTM_MODEL_THREADS=2``, on a machine whose eight threads were shared with many other jobs, so the run times are longer than on an idle machine. The whole target took 7 minutes 42 seconds, of which about 2 minutes went to generating and compiling the verifiers. Earlier runs of the message and pipeline models on eight threads took 49 s each. A variant stops at the first error it reaches, so its state count differs between runs. ``link_younger_waits`` was added after that run, and its figure is from a second run of the target, made while the machine carried a load average of about 75. That run took 17 minutes and stopped the message and pipeline models at the five-minute limit, so the target failed, while every link run passed. A run of ``.ci/run`` on two cores of a loaded machine, when the target was still part of it, also stopped both models at the limit. ``make model`` therefore needs two threads of its own, and it is no longer part of CI. The pipeline model was run against the pipeline of the current ``qtm_rx_accept`` RTL, with five stages and the commit, W, W2 and W3 bypasses.

.. list-table::
   :header-rows: 1
   :widths: 28 22 20 30

   * - Run
     - States
     - Time
     - Result
   * - ``protocol``
     - 4,015,195
     - 131 s
     - no error, liveness holds
   * - ``accept_pipeline``
     - 1,115,220
     - 214 s
     - no error
   * - ``link``
     - 259,815
     - 8 s
     - no error, liveness holds
   * - ``link_younger_waits``
     - 189,956
     - 20 s (second run)
     - no error, liveness holds
   * - ``protocol_no_quiet``
     - 2,256, stopped at the error
     - under 1 s
     - message delivered twice
   * - ``protocol_no_error_state``
     - 714, stopped at the error
     - under 1 s
     - acknowledged means delivered
   * - ``protocol_no_sync_hold``
     - 124, stopped at the error
     - under 1 s
     - RESYNC without a reset of the receiver
   * - ``link_entry_timers``
     - 12,990, stopped at the error
     - under 1 s
     - no destination down within the loss budget
   * - ``link_no_failover``
     - 1,605, stopped at the error
     - under 1 s
     - no destination down within the loss budget
   * - ``link_small_half_window``
     - 15,419, stopped at the error
     - under 1 s
     - no destination down within the loss budget
   * - ``link_no_timer_restart``
     - 11,780, stopped at the error
     - 1 s
     - every packet acknowledged or failed
   * - ``link_duplicate_delivered``
     - 31, stopped at the error
     - under 1 s
     - packet delivered twice
   * - ``link_accept_ahead``
     - 61, stopped at the error
     - under 1 s
     - packet delivered out of order
   * - ``link_ack_out_of_window``
     - 187, stopped at the error
     - under 1 s
     - acknowledged means delivered
   * - ``accept_no_BypassCommit``
     - 89, stopped at the error
     - under 1 s
     - verdict differs from the reference
   * - ``accept_no_BypassW``
     - 125, stopped at the error
     - under 1 s
     - verdict differs from the reference
   * - ``accept_no_BypassW2``
     - 617, stopped at the error
     - under 1 s
     - verdict differs from the reference
   * - ``accept_no_BypassW3``
     - 12,491, stopped at the error
     - 1 s
     - verdict differs from the reference

Findings
--------

The first run of the message model found that a reset of the receiving hub can deliver a packet twice. The protocol cannot tell a retransmitted sync packet from a first one once the receiver has lost its state. The fix is a rule for software, now in the register guide (section Setting up the hub): after a reset, the hub stays disabled for longer than any peer can spend retrying one packet, plus the fabric's packet lifetime. The model includes that rule as its quiet period and passes. The variant without it reproduces the duplicate.

The pipeline model shows that a bypass for back-to-back headers alone, as the plan first stated it, is not enough. With the table read two cycles before the verdict and the table write two cycles after it, a header of the same source taken up to four cycles after another reads a stale entry. The RTL has all four bypasses, and the model finds no error with them. Each variant without one of them fails, the one without W3 with a header taken four cycles after the earlier one.

The other variants confirm rules of the design rather than find faults. Without the receiver's error state a lost DENIED becomes an OK for a message that was never delivered, and without the sync hold a lost first packet is answered RESYNC and takes the destination down.

The link model finds no error under the round rule. Its variant with per-packet timers reproduces the fault of the earlier transmitter, in which every packet had its own timer and retry count: a packet's resend waits while a newer packet to the same node times out on its own timer and is resent ahead of it, so the receiver drops it as out of window, and the newer packet uses up its retries on both ports. The destination went down after two late ACKs, within the limits of one same-port and one other-port retry. Without the failover, one failed port takes the destination down. With a half window smaller than the packets outstanding, a packet whose ACKs were all lost is resent from further back than the receiver recognizes as a duplicate, so it is never acknowledged again.

The link model also forced these decisions, which the specification must state with the round rule:

* The round count starts again when the oldest packet is acknowledged, and the round phase returns to the same port, which is now the port the destination is bound to. A count kept per packet, which carries the rounds that a younger packet spent behind a lost one, is not modelled.
* A packet that is not the oldest is resent with every round of an older packet, and again in its own rounds once it is the oldest. The statement that a packet is sent at most 1 + same-port limit + other-port limit times then holds only for the packet whose timer decides.
* The fabric must keep the packets of one port in order. The budget depends on it, and safety does not.
* The half window must be at least the number of packets that can be outstanding to one destination, in both transmitters together (64 against 32,768).

A failed packet can still have been delivered: its acknowledgment may have been lost on every retry, or the receiver may have been reset after delivering it. Software must treat a transmit failure as "delivered or not".

Cases for directed tests
------------------------

Each counterexample is written below as a case that a directed test can reproduce.

.. list-table::
   :header-rows: 1
   :widths: 16 36 24 24

   * - Case
     - Stimulus
     - Expected
     - Seen in the model without the rule
   * - duplicate after a receiver reset
     - The peer sends a sync WRITE (first packet of a new incarnation) and retries it before the ACK returns. The hub delivers the first copy and sends ACK OK. The hub is reset and enabled again, then the retried copy arrives.
     - Software keeps the hub disabled through the quiet period, so the retried copy is dropped unanswered and the peer's retries end before the hub accepts packets again. The WRITE reaches the slices once.
     - The hub is enabled at once and the retried copy starts a new stream, so the WRITE is delivered twice.
   * - lost DENIED
     - The peer sends a WRITE to a window that denies it. The ACK DENIED is dropped and the peer retries the WRITE.
     - The retry is answered DENIED again and the WRITE never reaches a slice.
     - The retry is answered OK as a duplicate, so the sender counts an undelivered WRITE as delivered.
   * - lost first packet
     - After an incarnation change the sender has its sync packet (sequence n) and the next packet (n+1) to send. The sync packet is dropped.
     - The sender holds n+1 until n is acknowledged OK. The retry of n starts the stream and n+1 follows.
     - n+1 reaches the unsynchronized entry first, is answered RESYNC and the destination goes down.
   * - same source, one cycle apart
     - A sync WRITE from node X is taken by acceptance, and its retransmission (same sequence number and incarnation) is taken in the next cycle, with the first packet committing.
     - The first is delivered with ACK OK. The second is a duplicate, answered OK and not delivered.
     - Without the commit bypass the second is judged against the unsynchronized entry and delivered again.
   * - same source, two cycles apart
     - As above, with the retransmission taken two cycles after the first packet.
     - As above.
     - Without the W bypass the second is delivered again.
   * - same source, three cycles apart
     - As above, with the retransmission taken three cycles after the first packet.
     - As above.
     - Without the W2 bypass the second is delivered again.
   * - same source, four cycles apart
     - As above, with the retransmission taken four cycles after the first packet. The first packet is written to the table in the cycle in which the second one reads it.
     - As above.
     - Without the W3 bypass the second is read as unsynchronized and delivered again. (The shortest trace the model gave has a denied first packet, and the second is then denied as a new stream start instead of answered DENIED from the error state.)
   * - resend held behind a newer packet
     - Three packets A, B and C to one node, same-port and other-port limits 1. A's ACK timer runs out while A is still on the way, and A's resend waits (in the hub, a read response that is fetched again). A's late copy is then lost, so B and C arrive first and are dropped as out of window. B's timer runs out, B is resent, and its timer runs out again while that copy is on the way.
     - A, B and C are resent as one round behind A, in sequence order, and are delivered and acknowledged. The destination stays up.
     - With per-packet timers B is resent ahead of A, on port 0 and after its failover on port 1, is dropped as out of window each time, and the destination goes down after two losses (the two late timeouts).
   * - port lost for good
     - Port 0 fails right after the first packet is sent.
     - After the same-port resends the round moves to port 1 and every packet is delivered.
     - Without the failover the round stays on port 0 and the destination goes down after one loss.
   * - whole window delivered, every ACK lost
     - The receiver delivers every outstanding packet, their ACKs are lost, a round starts and fails over, and the oldest packet is resent.
     - The resend is a duplicate within the half window and is answered ``OK``.
     - With a half window smaller than the packets outstanding the resend is dropped without an ACK and the destination goes down.
   * - lost resend
     - A round is sent and the oldest packet's resend is lost.
     - Its timer runs out again and a second round follows.
     - Without the timer restart no second round comes and the packet is never resolved.
   * - duplicate and early packets at the receiver
     - A packet arrives twice, and a packet arrives ahead of a lost one.
     - The duplicate is answered ``OK`` and not delivered. The early packet is dropped without an ACK and not delivered.
     - Delivering the duplicate delivers it twice, accepting the early packet delivers out of order, and acknowledging it acknowledges a packet that was never delivered.
   * - same source, five cycles apart
     - As above, five cycles apart.
     - As above, now from the table itself.
     - Not a counterexample. It checks the path without a bypass.
