Protocol models
===============

Two Murphi models check the fabric protocol before and alongside its RTL. The first follows the messages of the acknowledgment, retry and resynchronization protocol between two nodes. The second follows the acceptance pipeline (``qtm_rx_accept``) cycle by cycle, because that pipeline reads a source's sequence state and writes it back several cycles later. Both are checked with rumur at the smallest sizes at which requests collide. You run them with ``make model``, which calls ``model/run_models.sh``. The script fails when a model reports an error or runs past its time limit of five minutes. The models are not part of CI.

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

Pipeline model
--------------

``model/accept_pipeline.m`` follows the stages of ``qtm_rx_accept`` from the sequence table read onwards, one rule firing per clock edge. The two receivers hand over at most one header per cycle between them. The header's source is read from the sequence table, which is a register file with one read and one write port in which a read and a write of the same entry in one cycle return the old entry. In the next cycle the verdict is formed from the stored entry and three bypasses, in this order of priority:

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Bypass
     - Source of the entry
     - Needed for a header of the same source taken
   * - commit
     - the packet ahead, if it commits in this cycle
     - one cycle after the earlier one
   * - write
     - the entry written to the table in this cycle
     - two cycles after the earlier one
   * - written
     - the entry written in the cycle of the table read
     - three cycles after the earlier one

In the commit stage the packet commits only if everything it needs is free (an ACK queue entry for its port, an op queue entry for a delivery, the hub enabled and not halted). A packet that does not commit leaves the entry unchanged. The committed entry is written to the table in the following cycle. There is no stall anywhere in the pipeline. A reset empties the pipeline and sweeps the table to unsynchronized, and no header is taken during the sweep.

The check is that every verdict and every new entry equal what the same headers give when they are taken one at a time, in order, against a reference table that is updated at each commit. When the pipeline is empty the table must equal the reference.

.. list-table:: Sizes of the pipeline model
   :header-rows: 1
   :widths: 40 20 40

   * - Parameter
     - Value
     - Hardware value
   * - sources
     - 2
     - 256
   * - sequence numbers
     - modulo 3, half window 1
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

* The two stages before the table read, in which the access table lookup runs. They carry the header and touch no state. The lookup result is a free input in the verdict cycle.
* The packing of two sources into one table word. The model writes an entry alone, and the RTL writes it with a bit mask.
* Parity errors in the table or the access table, payload and slot handling, read responses, and the contents of the ACK and op queues. Whether the commit finds its resources is one free choice per cycle, which covers every combination because only one packet is in the commit stage.
* Which receiver a header came from and the arbiter's fairness. Both receivers feed the same read port, so only the order of headers matters.

The model was aligned with the RTL of ``qtm_rx_accept`` by reading it. The RTL reads the table two cycles after it takes a header, forms the verdict one cycle later, commits in the next cycle and writes the table in the cycle after that, with the commit, write and written bypasses of the table above in the same priority. No difference in stages or bypasses was found. The model was not run against the RTL.

Results
-------

The figures are from runs of ``model/run_models.sh`` (the script that ``make model`` calls) on an 8-thread machine shared with other jobs, so the run times vary with its load. The protocol times are from two runs of the script. The pipeline time is from one run of the script, and a separate run of the same verifier took 164 s. The pipeline model comes within two minutes of the five-minute limit on a busy machine.

.. list-table::
   :header-rows: 1
   :widths: 28 22 20 30

   * - Run
     - States
     - Time
     - Result
   * - ``protocol``
     - 4,015,195
     - 55 s and 121 s
     - no error, liveness holds
   * - ``accept_pipeline``
     - 1,019,662
     - 191 s
     - no error
   * - ``protocol_no_quiet``
     - stops at the error
     - under 1 s
     - message delivered twice
   * - ``protocol_no_error_state``
     - stops at the error
     - under 1 s
     - acknowledged means delivered
   * - ``protocol_no_sync_hold``
     - stops at the error
     - under 1 s
     - RESYNC without a reset of the receiver
   * - ``accept_no_BypassCommit``
     - stops at the error
     - under 1 s
     - verdict differs from the reference
   * - ``accept_no_BypassWrite``
     - stops at the error
     - under 1 s
     - verdict differs from the reference
   * - ``accept_no_BypassWritten``
     - stops at the error
     - under 1 s
     - verdict differs from the reference

Findings
--------

The first run of the message model found that a reset of the receiving hub can deliver a packet twice. The protocol cannot tell a retransmitted sync packet from a first one once the receiver has lost its state. The fix is a rule for software, now in the register guide (section Setting up the hub): after a reset, the hub stays disabled for longer than any peer can spend retrying one packet, plus the fabric's packet lifetime. The model includes that rule as its quiet period and passes. The variant without it reproduces the duplicate.

The pipeline model shows that a bypass for back-to-back headers alone, as the plan first stated it, is not enough. With the table read one cycle before the verdict and the table write two cycles after it, a header of the same source taken two or three cycles after another also reads a stale entry. The RTL has all three bypasses.

The other variants confirm rules of the design rather than find faults. Without the receiver's error state a lost DENIED becomes an OK for a message that was never delivered, and without the sync hold a lost first packet is answered RESYNC and takes the destination down.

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
     - Without the write bypass the second is delivered again.
   * - same source, three cycles apart
     - As above, with the retransmission taken three cycles after the first packet.
     - As above.
     - Without the written bypass the second is delivered again. (The shortest trace the model gave has a denied first packet, and the second is then denied as a new stream start instead of from the error state.)
   * - same source, four cycles apart
     - As above, four cycles apart.
     - As above, now from the table itself.
     - Not a counterexample. It checks the path without a bypass.
