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

The figures are from two runs of ``model/run_models.sh`` (the script that ``make model`` calls) on an 8-thread machine shared with other jobs, so the run times vary with its load. The whole script took 2 minutes 40 seconds and 2 minutes 27 seconds. The variants stop at the first error they reach, so their state counts differ between runs. The pipeline model was run against the pipeline of the current ``qtm_rx_accept`` RTL, with five stages and the commit, W, W2 and W3 bypasses.

.. list-table::
   :header-rows: 1
   :widths: 28 22 20 30

   * - Run
     - States
     - Time
     - Result
   * - ``protocol``
     - 4,015,195
     - 49 s and 45 s
     - no error, liveness holds
   * - ``accept_pipeline``
     - 1,115,220
     - 49 s in both runs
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
   * - ``accept_no_BypassW``
     - stops at the error
     - under 1 s
     - verdict differs from the reference
   * - ``accept_no_BypassW2``
     - stops at the error
     - under 1 s
     - verdict differs from the reference
   * - ``accept_no_BypassW3``
     - stops at the error
     - under 1 s
     - verdict differs from the reference

Findings
--------

The first run of the message model found that a reset of the receiving hub can deliver a packet twice. The protocol cannot tell a retransmitted sync packet from a first one once the receiver has lost its state. The fix is a rule for software, now in the register guide (section Setting up the hub): after a reset, the hub stays disabled for longer than any peer can spend retrying one packet, plus the fabric's packet lifetime. The model includes that rule as its quiet period and passes. The variant without it reproduces the duplicate.

The pipeline model shows that a bypass for back-to-back headers alone, as the plan first stated it, is not enough. With the table read two cycles before the verdict and the table write two cycles after it, a header of the same source taken up to four cycles after another reads a stale entry. The RTL has all four bypasses, and the model finds no error with them. Each variant without one of them fails, the one without W3 with a header taken four cycles after the earlier one.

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
     - Without the W bypass the second is delivered again.
   * - same source, three cycles apart
     - As above, with the retransmission taken three cycles after the first packet.
     - As above.
     - Without the W2 bypass the second is delivered again.
   * - same source, four cycles apart
     - As above, with the retransmission taken four cycles after the first packet. The first packet is written to the table in the cycle in which the second one reads it.
     - As above.
     - Without the W3 bypass the second is read as unsynchronized and delivered again. (The shortest trace the model gave has a denied first packet, and the second is then denied as a new stream start instead of answered DENIED from the error state.)
   * - same source, five cycles apart
     - As above, five cycles apart.
     - As above, now from the table itself.
     - Not a counterexample. It checks the path without a bypass.
