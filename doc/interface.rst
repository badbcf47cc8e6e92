Qomolangma-TMR interface specification
======================================

Qomolangma-TMR joins three loosely synchronized compute slices into one
self-checked logical processor. Each slice reaches the hub through its link
controller, which presents a PIO subordinate and a memory manager port. The
hub votes every PIO operation of the three slices before anything leaves on
the fabric, and it writes every inbound operation to every live slice in one
order. Two redundant fabric ports carry a packet protocol with CRC, positive
acknowledgment and retry. A service processor programs the hub over APB.

This document specifies what you see at the ports and registers. It is
written so that you can build a transaction-level reference model and its
tests from it without reading the RTL. Where this document and the RTL
disagree, this document decides.

All numbers are decimal unless written with ``0x``. Byte 0 of any multi-byte
field is its least significant byte. A cycle is one period of ``clk_i``
(450 MHz, 2.222 ns).


Concepts
--------

Slice
   One of three replicas, numbered 0 to 2. Slice *s* uses the ports
   ``s<s>_pio_*`` and ``s<s>_mem_*``.

Live, joining, probation
   The membership state holds three masks. A live slice is voted. A joining
   slice receives every inbound write but is not voted until its join
   commits. The probation vector is set by software and settles an ambiguous
   two-slice miscompare.

Mode
   The number of live slices: TMR (3), DMR (2) or simplex (1).

Op
   One captured PIO access of one slice. The voter matches the *n*-th op of
   every live slice with each other.

Node
   An 8-bit fabric node ID. The hub's own ID is programmed over APB.

Inbound order
   The single order in which accepted inbound operations (remote writes,
   remote reads, read values, interrupt entries, rendezvous reflections and
   hub events) reach every live and joining slice.


Clock, reset and enable
-----------------------

The hub has one clock, ``clk_i``, and one synchronous active-low reset,
``rst_ni``. The integrator synchronizes the release of ``rst_ni`` to
``clk_i``. The hub holds no state across a reset. Hold each slice's link
controller in reset while ``rst_ni`` is low. A transaction that is open on a
slice port when ``rst_ni`` falls is lost.

While ``rst_ni`` is low, every output valid, ready and interrupt signal of the
hub is low (``halt_o`` and ``irq_o`` too), so no port accepts a transfer. The
table below lists each port in reset and after it.

In the first cycle in which ``rst_ni`` is sampled high, every port may accept
a transfer. A transfer that is presented in that cycle is handled like any
later one. The hub comes out of reset disabled:

* no slice is live or joining, the probation vector is clear and the hub is
  not halted
* every PIO access is accepted and answered ``SLVERR`` without a vote
* the memory managers issue nothing
* the fabric receivers keep ``tready`` high and discard every packet without
  an ACK and without counting it
* the fabric transmitters keep ``tvalid`` low
* APB is fully available.

After reset the hub initializes its tables in the background: every access
window becomes invalid, every receive record unsynchronized, and every
destination up, at sequence 0, with a sync pending and bound to its initial
port. This takes at most 1,024 cycles. Access table commits wait for it
(``ACC_CMD.BUSY`` stays set), and you must not set the enable bit before it
has passed.

After a global reset you must also keep the hub disabled for the quiet
period given in `Setting up the hub`_, until every packet that a peer sent
to it before the reset has been acknowledged, failed or lost. Otherwise a
late copy of a sync packet that was delivered before the reset finds an
unsynchronized record, starts the stream again and is delivered a second
time (see *Protocol models*). A disabled hub answers nothing, so the peers'
retries for it run out and they take this node down until their software
resets it as a destination.

The service processor then programs the node ID, the incarnation base, the
timers, the retry limits, the access table, the live mask and the probation
vector, and sets the enable bit. The node ID, the incarnation base and the
live mask can be written only while the hub is disabled. Once enabled, the
hub votes PIO ops of live slices and answers on the fabric. Clearing the
enable bit of a running hub is not a supported way to stop it, and its
outcome is not specified. Use the global reset.

.. list-table:: Port behavior around the global reset
   :header-rows: 1
   :widths: 18 30 52

   * - Port
     - While ``rst_ni`` is low
     - After reset, hub disabled
   * - ``s<s>_pio_*``
     - ``awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid`` low
     - accepts every access, answers ``SLVERR``, votes nothing
   * - ``s<s>_mem_*``
     - ``awvalid``, ``wvalid``, ``arvalid``, ``bready``, ``rready`` low
     - issues no transaction
   * - ``f<f>_tx_*``
     - ``tvalid`` low
     - ``tvalid`` low
   * - ``f<f>_rx_*``
     - ``tready`` low
     - ``tready`` high, every packet discarded
   * - ``apb_*``
     - ``pready`` low
     - served normally
   * - ``halt_o``, ``irq_o``
     - low
     - low

Slice-port soft reset and force-clear are described in `Slice port soft
reset`_.


Top-level ports
---------------

The top module is ``qtm_top``. Every AXI4 and AXI4-Stream port follows its
protocol (a valid signal, once high, stays high with stable payload until its
handshake). The exceptions are a halt, described in `Halt`_, and a slice-port
soft reset or force-clear, described in `Slice port soft reset`_.

Clock, reset and status
~~~~~~~~~~~~~~~~~~~~~~~

========== ===== ========= ===========================================
Port       Width Direction Use
========== ===== ========= ===========================================
clk_i      1     in        clock, 450 MHz
rst_ni     1     in        synchronous reset, active low
halt_o     1     out       the hub has halted, sticky until reset
irq_o      3     out       ``irq_o[s]``: slice *s* has unread ring entries
========== ===== ========= ===========================================

Slice PIO subordinate
~~~~~~~~~~~~~~~~~~~~~

Per slice *s* (0 to 2), a 64-bit AXI4 subordinate with a 48-bit address and a
4-bit ID. The hub echoes the ID of every request on its response. It never
returns ``EXOKAY`` or ``DECERR``, so ``xRESP`` is ``OKAY`` (0) or ``SLVERR`` (2).

================== ===== === ====================================================
Port               Width Dir Use
================== ===== === ====================================================
s<s>_pio_awvalid   1     in  write address valid
s<s>_pio_awready   1     out write address ready
s<s>_pio_awid      4     in  write ID, echoed on ``bid``
s<s>_pio_awaddr    48    in  write address, see `PIO address map`_
s<s>_pio_awlen     8     in  must be 0 for a valid access
s<s>_pio_awsize    3     in  must be at most 3 for a valid access
s<s>_pio_awburst   2     in  ignored
s<s>_pio_wvalid    1     in  write data valid
s<s>_pio_wready    1     out write data ready
s<s>_pio_wdata     64    in  write data
s<s>_pio_wstrb     8     in  byte strobes
s<s>_pio_wlast     1     in  ignored, the beat count comes from ``awlen``
s<s>_pio_bvalid    1     out write response valid
s<s>_pio_bready    1     in  write response ready
s<s>_pio_bid       4     out write response ID
s<s>_pio_bresp     2     out ``OKAY`` or ``SLVERR``
s<s>_pio_arvalid   1     in  read address valid
s<s>_pio_arready   1     out read address ready
s<s>_pio_arid      4     in  read ID, echoed on ``rid``
s<s>_pio_araddr    48    in  read address
s<s>_pio_arlen     8     in  must be 0 for a valid access
s<s>_pio_arsize    3     in  must be at most 3 for a valid access
s<s>_pio_arburst   2     in  ignored
s<s>_pio_rvalid    1     out read data valid
s<s>_pio_rready    1     in  read data ready
s<s>_pio_rid       4     out read ID
s<s>_pio_rdata     64    out read data
s<s>_pio_rresp     2     out ``OKAY`` or ``SLVERR``
s<s>_pio_rlast     1     out high on the last beat of a response
================== ===== === ====================================================

Slice memory manager
~~~~~~~~~~~~~~~~~~~~

Per slice *s*, a 256-bit AXI4 manager into the slice's memory with a 40-bit
address and a 4-bit ID. Replicated writes use ``awid`` 0 and reads use
``arid`` 1. The hub expects each ID to return in order, as AXI4 requires.
Every transaction is an ``INCR`` burst of 32-byte beats (``axsize`` 5) that
never crosses a 4 KB boundary of the slice address.

================== ===== === ====================================================
Port               Width Dir Use
================== ===== === ====================================================
s<s>_mem_awvalid   1     out write address valid
s<s>_mem_awready   1     in  write address ready
s<s>_mem_awid      4     out always 0
s<s>_mem_awaddr    40    out 32-byte aligned slice address
s<s>_mem_awlen     8     out beats minus one
s<s>_mem_awsize    3     out always 5
s<s>_mem_awburst   2     out always ``INCR`` (1)
s<s>_mem_wvalid    1     out write data valid
s<s>_mem_wready    1     in  write data ready
s<s>_mem_wdata     256   out write data, byte *i* on ``wdata[8i+7:8i]``
s<s>_mem_wstrb     32    out byte strobes, low outside the written range
s<s>_mem_wlast     1     out last beat of the burst
s<s>_mem_bvalid    1     in  write response valid
s<s>_mem_bready    1     out write response ready
s<s>_mem_bid       4     in  write response ID, expected 0
s<s>_mem_bresp     2     in  anything but ``OKAY`` is a slice error
s<s>_mem_arvalid   1     out read address valid
s<s>_mem_arready   1     in  read address ready
s<s>_mem_arid      4     out always 1
s<s>_mem_araddr    40    out 32-byte aligned slice address
s<s>_mem_arlen     8     out beats minus one
s<s>_mem_arsize    3     out always 5
s<s>_mem_arburst   2     out always ``INCR`` (1)
s<s>_mem_rvalid    1     in  read data valid
s<s>_mem_rready    1     out read data ready
s<s>_mem_rid       4     in  read ID, expected 1
s<s>_mem_rdata     256   in  read data
s<s>_mem_rresp     2     in  anything but ``OKAY`` is a slice error
s<s>_mem_rlast     1     in  last beat of the burst
================== ===== === ====================================================

The hub keeps up to 32 reads outstanding per slice. A B or R beat whose ID is
not the expected one, or that arrives with nothing outstanding on that ID, is
a slice error.

Fabric ports
~~~~~~~~~~~~

Per fabric port *f* (0 or 1), a 128-bit AXI4-Stream transmit channel and a
128-bit AXI4-Stream receive channel. There is no ``tid``, ``tdest``,
``tuser`` or ``tstrb``. Byte *i* of a beat is ``tdata[8i+7:8i]``.

================ ===== === =========================================================
Port             Width Dir Use
================ ===== === =========================================================
f<f>_tx_tvalid   1     out beat valid
f<f>_tx_tready   1     in  beat ready
f<f>_tx_tdata    128   out packet bytes
f<f>_tx_tkeep    16    out valid bytes, all ones except on a short last beat
f<f>_tx_tlast    1     out last beat of a packet
f<f>_rx_tvalid   1     in  beat valid
f<f>_rx_tready   1     out beat ready
f<f>_rx_tdata    128   in  packet bytes
f<f>_rx_tkeep    16    in  valid bytes
f<f>_rx_tlast    1     in  last beat of a packet
================ ===== === =========================================================

A receiver holds ``tready`` low only while its own input FIFO is full (and in
reset). It never waits on a slice or on a transmitter.

APB
~~~

A 32-bit APB4 subordinate with a 16-bit byte address. The registers are
listed in `Registers`_.

=============== ===== === ==================================================
Port            Width Dir Use
=============== ===== === ==================================================
apb_psel        1     in  select
apb_penable     1     in  access phase
apb_pwrite      1     in  write
apb_paddr       16    in  byte address
apb_pwdata      32    in  write data
apb_pstrb       4     in  write byte strobes
apb_pprot       3     in  ignored
apb_pready      1     out transfer done
apb_prdata      32    out read data
apb_pslverr     1     out error, see `Registers`_
=============== ===== === ==================================================


Fabric packets
--------------

Layout
~~~~~~

A packet is a 12-byte header, 0 to 512 payload bytes and a 4-byte CRC. The
payload follows the header directly and the CRC follows the last payload
byte directly. The bytes are packed in order into 128-bit beats, 16 bytes a
beat, so packet byte *k* is byte *k* mod 16 of beat *k* / 16. A packet of *P*
payload bytes takes ceil((16 + *P*) / 16) beats. Every beat but the last has
``tkeep`` all ones. The last beat has ``tkeep`` set for its low
((16 + *P*) mod 16) bytes, or all 16 when that is zero, and has ``tlast``
high. The bytes of a beat that ``tkeep`` does not mark are sent as zero and
ignored on receipt. Packets are never interleaved on a stream.

.. list-table:: Header
   :header-rows: 1
   :widths: 12 14 18 56

   * - Byte
     - Bits
     - Field
     - Meaning
   * - 0
     - [7:0]
     - dst
     - destination node
   * - 1
     - [7:0]
     - src
     - source node
   * - 2
     - [2:0]
     - type
     - packet type, see below
   * - 2
     - [3]
     - sync
     - first packet of a stream, see `Incarnation and sync`_
   * - 2
     - [7:4]
     - reserved
     - must be zero, or the packet is malformed
   * - 3
     - [7:0]
     - inc
     - the sender's incarnation for this node pair
   * - 4 to 5
     - [15:0]
     - seq
     - sequence number, byte 4 is bits [7:0]
   * - 6 to 7
     - [5:0]
     - tag
     - the sender's outstanding-table entry, echoed in the ACK
   * - 6 to 7
     - [15:6]
     - len
     - payload bytes (``READ_REQ``: bytes requested)
   * - 8 to 11
     - [31:0]
     - address
     - meaning depends on the type, byte 8 is bits [7:0]

Bytes 6 and 7 form one little-endian 16-bit word whose bits [5:0] are the tag
and bits [15:6] the length. The CRC is the CRC-32 that zlib's ``crc32``
returns over the header and payload bytes (Ethernet polynomial, reflected,
initial and final value ``0xFFFFFFFF``). It is sent least significant byte
first.

The tag is opaque to the receiver, which only echoes it. The hub sets bit 5
to the transmitter whose outstanding table holds the packet and bits [4:0] to
the entry. A packet keeps its tag when it is retried on the other port.

As an example, a sync ``WRITE`` from node 0x05 to node 0x21, incarnation
0x40, sequence 0, tag 3, of the 8 bytes 0x11 to 0x18 to window 1 offset 0x10,
is the 24 bytes below, in two beats (``tkeep`` 0xFFFF, then 0x00FF).

.. code-block:: text

   header   21 05 09 40 00 00 03 02 10 00 80 00
   payload  11 12 13 14 15 16 17 18
   CRC      84 ed 50 24

   beat 0   tdata = 0x14131211_00800010_02030000_40090521
   beat 1   tdata = 0x00000000_00000000_2450ed84_18171615

Types
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 6 14 64

   * - Type
     - Code
     - Payload
     - Address field
   * - ``WRITE``
     - 1
     - 1 to 512
     - window index [31:23], byte offset [22:0]
   * - ``READ_REQ``
     - 2
     - none (len is the read length, 1 to 512)
     - window index [31:23], byte offset [22:0]
   * - ``READ_RSP``
     - 3
     - the requested bytes, or none with the error flag
     - [15:0] the request's seq, [21:16] the request's tag, [30:22] zero,
       [31] error flag
   * - ``INTERRUPT``
     - 4
     - 1 to 8
     - window index [31:23], byte offset [22:0] (the offset is carried but
       not used)
   * - ``ACK``
     - 5
     - none
     - [1:0] status, [31:2] zero

Codes 0, 6 and 7 are malformed. An ``ACK`` carries the acknowledged packet's
``seq``, ``inc`` and ``tag``, has ``dst`` set to that packet's ``src``,
``src`` set to the hub's own node, ``sync`` 0 and ``len`` 0. It is 16 bytes,
so one beat with ``tkeep`` all ones. A successful ``READ_RSP`` has ``len``
equal to the request's ``len``. An error ``READ_RSP`` has ``len`` 0.

============ ===== =================================================
ACK status   Code  Meaning
============ ===== =================================================
``OK``       0     accepted, or a duplicate of an accepted packet
``DENIED``   1     refused by the access table, see `Denial`_
``RESYNC``   2     stream not synchronized, see `Incarnation and sync`_
(reserved)   3     malformed
============ ===== =================================================

Receive checks
~~~~~~~~~~~~~~

A receiver checks each packet in the order below and drops it at the first
check it fails, counting one event on the port it arrived on. A dropped
packet is not acknowledged and changes no state.

#. Gaps (``EVT_MALFORMED``): a byte that ``tkeep`` marks comes after one
   that it does not mark, in the same beat or an earlier one. The unmarked
   bytes of a null beat (``tkeep`` 0) do not count. The receiver computes no
   CRC over such a packet, so its CRC is not checked.
#. CRC (``EVT_CRC``), computed over every byte that ``tkeep`` marks up to
   ``tlast``.
#. Form (``EVT_MALFORMED``): a type code of 0, 6 or 7, non-zero reserved
   bits, a length outside the range in the table above, an ``ACK`` with
   status 3, ``tlast`` on another beat than ceil((16 + *P*) / 16), where *P*
   is the payload length that the type and ``len`` imply, or ``tkeep``
   other than described in `Layout`_. A packet without ``tlast`` is taken in
   until its ``tlast``, however long.
#. Destination (``EVT_BAD_DST``): ``dst`` differs from the hub's node ID.

A packet that passes goes to acceptance, described in `Acceptance`_. A
receiver that cannot place a packet (no room in its queue of packets waiting
for acceptance, or no free buffer slot for a payload of more than 16 bytes)
drops it without an ACK and counts ``EVT_RX_DROP``.


Link protocol
-------------

The acknowledgment, retry and resynchronization rules below, and the
acceptance pipeline, are model-checked as described in *Protocol models*.
The decisions that the models forced are included here.

Sequencing and acknowledgment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every packet except an ``ACK`` carries a 16-bit sequence number. Sequence
numbers are kept per ordered node pair and shared by both fabric ports, so a
packet retried on the other port keeps its number. A sender starts every
incarnation of a stream at sequence 0 and increments by one per packet,
modulo 65536.

The receiver keeps, per source node, a record of {synchronized, denied,
incarnation, expected sequence}. For a packet from the recorded incarnation:

* the expected number is accepted (if the later checks pass) and advances
  the expected number by one
* a number in the 32768 numbers behind the expected one, that is
  (expected - seq) mod 65536 in 1 to 32768, is a duplicate. It is
  acknowledged ``OK`` again and not delivered (``EVT_DUPLICATE``)
* any other number is dropped without an ACK (``EVT_OUT_OF_WINDOW``).

This is go-back-N. Every packet from one source is delivered once and in
sequence order.

Incarnation and sync
~~~~~~~~~~~~~~~~~~~~

Each stream has an 8-bit incarnation. After a global reset every receive
record is unsynchronized, and every destination's transmit incarnation is the
incarnation base programmed over APB. Software must choose a base that is
newer than any incarnation used by this node before the reset.

The first packet that the hub sends to a destination after that
destination's incarnation changes carries ``sync`` 1, and so do that packet's
retransmissions. Until that sync packet is acknowledged ``OK``, the hub sends
no other packet to that destination. Later packets wait in order behind it.
A lost sync packet is therefore recovered by retry, and never answered
``RESYNC``.

An incarnation *a* is newer than *b* when (*a* - *b*) mod 256 is in 1 to
127. On receipt:

#. A packet with ``sync`` 1 whose incarnation is newer than the recorded one,
   or that reaches an unsynchronized record, starts the stream. The record
   takes the packet's incarnation, its expected number becomes the packet's
   ``seq``, and the denied state is cleared. The packet then goes on through
   the sequence and later checks.
#. A packet whose incarnation equals the recorded one, with ``sync`` 0 or 1,
   is sequenced as above.
#. Any other packet (unsynchronized record without ``sync``, an older
   incarnation, a newer one without ``sync``) is answered ``RESYNC`` and not
   delivered (``EVT_RESYNC_SENT``).

Denial
~~~~~~

A packet that the access table refuses (see `Access windows`_) is accepted
as far as sequencing goes: its number is consumed, it is answered
``DENIED`` (``EVT_DENIED_SENT``) and it never reaches a slice. Its source's
record enters the denied state. From then on every packet of that
incarnation from that source, duplicates and out-of-window numbers included,
is answered ``DENIED`` and not delivered. Only a sync packet of a newer
incarnation leaves the denied state. A lost ``DENIED`` ACK therefore never
turns into success on retry.

A denied ``READ_REQ`` gets only the ``DENIED`` ACK and no ``READ_RSP``.

Acceptance
~~~~~~~~~~

Both receivers feed one acceptance point, which handles one packet a cycle,
also when consecutive packets come from one source.
A packet is accepted when it passes the checks below, in this order. The
order in which packets from the two ports reach acceptance in the same cycle
is free, but the resulting order is the one every slice sees.

#. Incarnation and sync, as above (``RESYNC``).
#. Denied state (``DENIED``).
#. Sequence (duplicate ``OK`` again, or dropped when out of window).
#. Access window, for ``WRITE``, ``READ_REQ`` and ``INTERRUPT``. A parity
   error in the window entry drops the packet without an ACK
   (``EVT_ACC_PARITY``) and queues an error entry. A refusal answers
   ``DENIED``.
#. Resources. Every packet that gets an answer needs a free entry in the ACK
   queue of the port it arrived on, which holds four ACKs. An accepted ``WRITE``, ``INTERRUPT`` or
   ``READ_RSP`` needs an entry in the inbound queue. An accepted
   ``READ_REQ`` needs a free buffer slot, an inbound queue entry and an
   entry in the outstanding table of the transmitter bound to the requester.
   A packet that lacks any of these is dropped without an ACK and without a
   state change (``EVT_NO_RESOURCE``).

A packet dropped at any of these steps changes no state, not even the
start of a stream in step 1. An accepted packet advances the expected
number, has its ``ACK OK`` queued and has its operation appended to the
inbound order, all in one step. An ``ACK`` is never accepted this way. It
is routed as described in `Received ACKs`_.

No resource that only software frees holds back acceptance. A full
interrupt ring accepts the ``INTERRUPT`` (see `Interrupt ring`_).

A ``READ_RSP`` that matches no pending hub read (for example a response that
arrives after the read timed out) is accepted, acknowledged ``OK`` and
discarded (``EVT_RX_DROP``).

Received ACKs
~~~~~~~~~~~~~

The receiver sends its ACK on the transmit channel of the port on which the
packet arrived, at the next packet boundary. While another packet waits, at
most one ACK is sent ahead of it at each packet boundary. A received ``ACK`` is routed by
its tag to the outstanding-table entry, whichever port it arrived on. An
``ACK`` whose source, sequence and incarnation do not match that entry is
stale, and is counted (``EVT_STALE_ACK``) and dropped. An ``ACK OK`` frees the
entry. An ``ACK DENIED`` or ``ACK RESYNC`` takes the destination down, see
`Destination down`_. A ``READ_RSP`` can reach the requester before the
``ACK`` of its ``READ_REQ``.

The first ACK applied to a packet retires it. Every later ACK for that packet
is stale, also while its entry waits to be freed, so an ``ACK DENIED`` or
``ACK RESYNC`` behind an ``ACK OK`` takes nothing down. A packet that an
``ACK OK`` retires while it waits to be sent again is not sent again. This holds
for a resend waiting in its transmitter, a packet waiting for the other port
and a ``READ_RSP`` being fetched again. A copy already handed to the port's
output, whose beats may then wait there for ``tready``, or a ``READ_RSP``
whose payload is already being read from the buffer, still leaves, and its
ACK is stale. An ACK that arrives in the cycle in which the packet's timeout
is acted on takes effect first, so an ``ACK OK`` frees the packet instead of
a resend, failover or destination down.

Port binding, retry and failover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every destination is bound to one fabric port, and every packet to it leaves
on that port, so its packets stay in order. After a global reset, node *n* is
bound to port *n* [0]. Failover and software change the binding.

Each sent packet waits for its ACK for the ACK timeout, counted from its last
beat. Packets to one destination are sent again in resend rounds, in sequence
order. Only the oldest unacknowledged packet of a destination decides a
round. When its timeout runs out, it is sent again, and every younger
unacknowledged packet to that destination whose own timeout has also run out
is sent again behind it, in sequence order. A younger packet whose timeout
runs out while an older packet to its destination still waits for its ACK
waits for that packet's next round, or for its ACK. A new packet to the
destination is held while an older packet to it waits to be sent again. Every resend restarts its own
timeout at its last beat, so no copy is sent again earlier than the ACK
timeout after the previous copy.

A transmitter counts the ACK timeout of all its packets in shared ticks of
``ACK_TIMEOUT`` / 8 + 1 cycles, the quotient rounded down. A packet's timeout
runs out at the ninth tick after the cycle of its last beat, so a tick in
that cycle is not counted. The timeout therefore runs out no earlier than
``ACK_TIMEOUT`` + 2 cycles and no later than 9 × (``ACK_TIMEOUT`` / 8 + 1)
cycles after the last beat. With the
reset value of 4,096 cycles, the timeout runs out between 4,105 and 4,617
cycles after the last beat. A copy that cannot leave because its port is
down starts its count in the cycle it is dropped, as if that were its last
beat. The wait of a beat held on a stalled link (see `Link stall`_) is not
counted in ticks but in cycles, from the first cycle the beat is held.

A new value of ``ACK_TIMEOUT`` sets the length of the ticks from the next
tick on, and the tick in progress keeps its old length. A packet whose count
spans the change runs out no earlier than 8 times the shorter tick plus one
cycle and no later than 9 times the longer tick after its last beat. The
rule that no copy is sent again earlier than the ACK timeout after the
previous copy holds where ``ACK_TIMEOUT`` did not change during the count.

For example, packets 10 to 29 go to one node and packet 12 is lost. Packets 13
to 29 arrive out of window and are dropped. Packets 10 and 11 are acknowledged.
When the timeout of packet 12 runs out, the round sends 12, then 13 to 29 in
order as their own timeouts run out, and the node accepts all of them.

Each packet counts the rounds it was sent again in. The oldest unacknowledged
packet of a destination has been in every round of the younger ones, so it
reaches the limits first and decides for the destination. When its timeout
runs out:

#. while the packet's count is below the same-port retry limit, the round is
   sent again on the same port (``EVT_RETRY`` for each packet)
#. once the count reaches that limit, its destination is rebound to the other
   port (``EVT_FAILOVER``) unless that has already happened, the count starts
   again, and the round is sent on the other port up to the other-port retry
   limit
#. once that count is used up too, the destination goes down.

Every resend counts one ``EVT_RETRY``, the one that follows a failover
included, and a failover also counts one ``EVT_FAILOVER``. The count is made
when the resend is decided, so a resend that its ACK withdraws before it
leaves still counts. Every send, first
or retry, leaves on the port that the destination is bound to at that
moment. A packet whose destination has been rebound meanwhile (by
another packet's failover, by software or by a link stall) counts against
the other-port limit from then on. A packet is therefore sent at most
1 + same-port limit + other-port limit times.

The unacknowledged and queued packets of a destination are held by one
transmitter at a time, so that its resend rounds keep all of them in sequence
order. A new packet therefore waits in the destination table while the
transmitter of the other port still holds a packet to its destination, or
while the other port's queue register holds a request to it, whatever split
them (a rebind, or a port marked down or returned to service). A read
response that leaves through the other port, because its entry was reserved
in the table of the port that the requester was bound to at acceptance, also
waits while its own transmitter holds a packet to the destination, because
that packet may still be on the other link. A transmitter whose port is down is
not waited for, because it hands its packets over ahead of the other port's
new packets (see `Link stall`_).

A transmitter schedules a packet when it builds the packet's first beat,
which is valid on the transmit channel 4 cycles later while ``tready`` is
high. It builds the first beat as the packet ahead ends, so a packet that is
scheduled is never more than that ahead of its first beat.

A transmitter takes a rebind in the cycle after it decides a failover
itself, learns of the other port's failover, or takes the destination
table's notice of a software rebind. The notice reaches each transmitter
behind the request, if any, that the transmitter has not yet taken from its
queue register of the destination table. After the cycle in which the old
port's transmitter takes the rebind, it schedules no packet to the node.
Every packet to the node that it has not scheduled by then moves to the new
port, read responses included, wherever it waits: at the transmitter's
input, in a packet or response register, parked in its table entry, or with
its slot read begun. The moved packets are sent in sequence order, each
behind every older packet to the node. That holds for the packets that the
old port has scheduled, which go first once their last beats have left, and
for the older packets that wait to be sent again, such as the round that a
failover starts. A moved packet that must wait for an older packet of its
node holds only the later packets of that node, as long as the old port's
table has a free entry for the requests to other nodes. Moved packets can
take the 4 entries kept for PIO requests (see `Limits`_), and a PIO request
to another node then waits for an entry. In particular, a write, interrupt
or read request that is at the old port's transmitter input when the rebind
is taken, while the transmitter still holds an older packet of the node that
waits for a first send or a resend, is taken from the input like any other
request and waits in its table entry for those packets to be sent. The
requests behind it in the old port's queue register, to other nodes,
therefore do not wait for it. A packet that is stuck partway out on the old
link counts as left once its copy has been sent again on the new port (see
`Link stall`_). A moved packet of any type keeps its entry and tag in the
table of the transmitter that took it, whichever port sends it, and that
transmitter keeps its timer and resend rounds, so later packets to the node
wait in the destination table for its ACK as before. A moved read response
whose slot read has begun keeps its buffer slot and is not fetched again. A
packet that was scheduled by the cycle in which the rebind was taken leaves
on the old port, unless the old port is marked down before the packet has
started (see `Link stall`_).

Seen from the ports, when the notice of a software rebind waits for no
request in the old port's queue register and ``tready`` is high on the old
port, no ``READ_RSP`` to the node has its first beat valid on the old port
more than 12 cycles after ``BUSY`` of ``DEST_CMD`` clears. While the notice
waits for a request, the old port goes on scheduling the packets to the node
that it holds, so responses to the node can still start there until the
request has been taken.

A request that waits in the destination table holds only the later requests
to its own destination. The table goes on deciding requests to other
destinations, and it decides the requests of each port apart from those of
the other port: a request waits while the queue register of its own port is
full, and for the other port's register only while that register holds a
request to the same destination. Requests that wait, for their destination
or for a full queue register, are kept in order in a hold queue of 16 places.
Read responses take at most 12 of them, so that 4 are always left for PIO
requests, and a read response waits in the comparator while a request to its
destination waits in the table, so that each destination holds at most one
response there. When the places of a source are taken, the table stops taking
requests from that source.

The table reports every PIO request to the voter once. A PIO ``WRITE`` or
``INTERRUPT`` is reported when it is first decided, that is when it is
handed to its transmitter or queue register, placed in the hold queue or
failed. A ``READ_REQ`` is reported when its transmitter takes it, which names
its entry, or when it fails. A ``READ_REQ`` waits until every older PIO
request has been reported. It waits for an older ``READ_REQ`` that has not
yet been taken or failed, but not for an older write or interrupt to another
destination that waits in the hold queue, as long as that queue has a place
for PIO requests (see `Limits`_). Behind an older request to its own
destination it waits as any request does.

Reports of ``READ_REQ`` packets come in the order of the reads, but a write
or interrupt can be reported ahead of an older ``READ_REQ`` that the PIO read
timeout has already answered. The voter therefore counts every report,
whatever its kind. When it hands over a ``READ_REQ``, it notes how many PIO
requests it has handed over whose reports have not yet come, the reads that
timed out included. The report that follows that many further reports is the
read's own, and the reports it passes are consumed and ignored, the later
report of a timed-out read included.

The report of a write or interrupt carries no entry. A transmitter's entries
for it, the 4 kept for PIO requests among them, are taken only when the
transmitter takes the request. A write or interrupt that fails after its
report is failed like every other queued packet (see `Destination down`_),
and nothing more is reported to the voter or to the slices for it.

A request takes its sequence number, incarnation and sync flag when it is
decided. Until then it counts as a queued packet of its destination: if the
destination goes down or is reset by software while the request waits, the
request is failed and counted like the other queued packets, also when the
destination is up again before the request is decided.

A retried ``WRITE`` or ``INTERRUPT`` carries the same payload. A retried
``READ_RSP`` is fetched from slice memory again and voted again, see
`Replayed read responses`_.

Destination down
~~~~~~~~~~~~~~~~

A destination goes down when its retries run out or an ``ACK DENIED`` or
``ACK RESYNC`` arrives for it. The hub then fails every unacknowledged and
queued packet to it:

* a PIO remote read to it returns ``SLVERR`` to every live slice
* PIO writes and interrupts to it are discarded (their B was already
  ``OKAY``)
* read responses to it are discarded and their slots freed.

While the destination is down, every new packet to it is failed the same way
at once. A failed packet may still have been delivered, because its ACK may
have been lost on every try or the receiver may have been reset after
taking it. Software must treat a transmit failure as delivered or not. One ``EVT_DEST_DOWN`` is counted for every failed packet, so a
destination that goes down counts at least once. One hub event entry
(transmit failure, with the node) is queued to the interrupt rings when the
destination goes down.

Software resets the destination over APB. The reset advances its transmit
incarnation by one, restarts its sequence at 0, marks it up with a sync
pending and leaves its binding unchanged.

A packet to the destination whose first beat is already valid on a transmit
channel when the destination goes down or its reset is taken is still sent
to its last beat, because a stream packet cannot be withdrawn once its first
beat is valid. It is failed and counted like the other packets, it can still
be delivered once, and the ``ACK`` that answers it is stale. No copy of a
failed packet starts after the failure.

Both transmitters take a down in the cycle in which the destination table
takes it. They take a software reset in the cycle after the table takes the
``DEST_CMD`` command, which is the first cycle in which its ``BUSY`` bit
reads 0. No packet of the old incarnation to the destination has its first
beat become valid on either transmit channel after the cycle in which the
transmitters take the failure, whichever port's table the packet belongs to.
A packet whose first beat is valid in that cycle or earlier is sent as
described above. A read response to the destination is discarded and its
slot freed also when its slot read has already begun. Packets that the
destination table decides after a reset belong to the new incarnation and
are not affected by it. This includes the response to a read accepted before
the reset that has not reached the destination table when the reset is
taken, because it is still being fetched or compared or waits in the read
comparator. It is not failed, and it is sent in the new incarnation, as its
sync packet if it is the first. Seen from the ports, the response to each
read accepted before a reset is therefore either failed and counted in
``EVT_DEST_DOWN`` or sent once in the new incarnation.

A down that follows an ``ACK DENIED`` or ``ACK RESYNC`` is taken some cycles
after the ``ACK`` arrives, when the destination table takes the transmitter's
update. Other packets to the destination can start in between. Because of
that delay, a down for a packet of the old incarnation whose ``ACK`` arrived
one or two cycles before the table took a software reset is taken after the
reset, and it then takes the new incarnation down (see *Known issues*).

Link stall
~~~~~~~~~~

A transmitter whose ``tready`` stays low for the link stall limit while it has
a beat valid marks its port down (``EVT_LINK_STALL``). The port stays down
until software returns it to service with ``PORT_CMD`` (see `Registers`_) or
the global reset. While it is down, and the other port is up, every packet
bound to it (queued, first sent or retried) leaves on the other port, and
destinations whose packets time out are rebound to the other port. Packets
already sent on the stalled port are retried on the other port when their ACK
timeout runs out. The stalled beat stays valid, as the stream protocol
requires, and the rest of that packet is sent if the link resumes. The rest of
a read response carries the data of its own fetch, also when the response has
been fetched again and sent on the other port meanwhile. A copy that then
arrives twice is acknowledged as a duplicate. Packets scheduled behind
the stalled beat whose first beat is not yet valid, and a read response whose
slot read has begun, are taken off the stalled port in order and sent on the
other port. Their copies are never started on the down port, also when its
link resumes. A read response that was scheduled is fetched again for the
other port, and while it is fetched only the queued packets of the down port
to its node wait for it. One whose slot read had begun but that was not yet scheduled keeps
its buffer slot and is not fetched again. If both ports are down, each sends
its own packets. A packet that cannot leave on a dead link still counts its
retries, so its destination goes down once its limits run out and every packet
ends delivered or failed.

A packet whose destination is rebound to the other port while the packet is
partway out on a stalled link is retried on the other port once the link has
held its beat for the ACK timeout, also before the link stall limit marks the
port down. It is sent there in sequence order with the round of its
destination, ahead of every later packet to that destination.

While packets of a destination still wait to move from one port to the other,
only the later packets to that destination wait for them. Packets to other
destinations leave within the PIO latency of `Limits`_.

While a port stalls and before the link stall limit marks it down, requests
to destinations bound to it wait in the destination table once its queue
register is full. Requests to destinations bound to the other port are
decided as before and leave within the PIO latency of `Limits`_, as long as
the hold queue has places for their source. When the port is marked down,
the waiting requests are decided in order for the down port's transmitter,
which holds them and hands them to the other port like its other queued
packets.

A port returned to service carries only the destinations still bound to it.
Destinations that were rebound during the stall stay on the other port until
software rebinds them. If the link still holds ``tready`` low, the port goes
down again after the link stall limit.


PIO access
----------

PIO address map
~~~~~~~~~~~~~~~

A slice addresses the hub with a 48-bit address. Bits [47:46] select the
region.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - [47:46]
     - Region
     - Fields
   * - 00
     - hub registers
     - [11:0] register offset, [45:12] must be zero
   * - 01
     - invalid
     - every access is invalid
   * - 10
     - remote memory
     - [39:32] destination node, [31:23] window index, [22:0] byte offset,
       [45:40] must be zero
   * - 11
     - remote interrupt
     - [39:32] destination node, [31:23] window index, [22:0] byte offset,
       [45:40] must be zero, write only

The remote address of a packet is bits [31:0] of the slice address.

Valid accesses
~~~~~~~~~~~~~~

A write is valid when all of these hold:

* ``awlen`` is 0, ``awsize`` is at most 3 and ``awburst`` is not the reserved
  value 3
* ``wstrb`` is a contiguous run of 1, 2, 4 or 8 set bits that starts at a
  byte lane that is a multiple of the run length
* every strobed lane lies in the 2^``awsize`` bytes, aligned to their size,
  that hold ``awaddr`` (a run shorter than 2^``awsize`` is allowed)
* the address obeys its region's field rules, and the region is not 01.

The written bytes are the strobed ones, and the address of the access is
``awaddr`` with bits [2:0] replaced by the lane of the lowest strobe.

A read is valid when ``arlen`` is 0, ``arsize`` is at most 3, ``arburst`` is
not 3, ``araddr`` is a multiple of 2^``arsize``, and the address obeys its
region's field rules with a region of 00 or 10. Its length is 2^``arsize``
bytes. A read of region 11 is invalid.

A hub register access must also name a listed register (see
`Registers`_). An unlisted offset is found when the op executes, not at
capture, so it is not an invalid access in the sense below.

Op ordering rule
~~~~~~~~~~~~~~~~

Each slice port turns its PIO reads and writes into one ordered op stream,
ordered by the cycle of the address handshake, with a write ahead of a read
in the same cycle. A write enters the op queue when both its AW and its W
beat have been received. Every slice's link controller must keep these
rules, so that all slices present the same op stream:

* it presents no read (``arvalid``) while one of its writes has no B
* it presents no write (``awvalid``) while one of its reads has no R.

Several writes, or several reads, may be outstanding at once. The hub returns
B responses in write order and R responses in read order, whatever their
IDs. A link controller that breaks the rule can present differently ordered
streams, which the voter treats as a miscompare.

The op queue holds 16 ops per slice. When it is full, the port can still
take one more address (AW or AR) into its capture register, and then holds
``awready``, ``arready`` and ``wready`` low until the queue has room. The
link controller therefore sees a full queue either as a refused address or
as a refused W beat.

Responses
~~~~~~~~~

Writes are posted. The B response is sent when the write enters the op queue:

* ``OKAY`` for a valid write from a live slice of an enabled, unhalted hub
* ``SLVERR`` otherwise (invalid write, slice not live, slice joining, hub
  disabled or halted).

The write itself executes later, after the vote. A write's B is never
changed by its vote, by a miscompare or by a transmit failure.

A read's R response (one beat, ``rlast`` 1) is sent after the vote with the
read value, see `The read value`_. For a remote read of fewer than 8 bytes
the value is placed on the byte lanes that ``araddr[2:0]`` selects and the
other lanes are zero. A hub register read returns the whole 64-bit register.
``SLVERR`` carries ``rdata`` 0.

An access with ``awlen`` or ``arlen`` above 0 is answered as AXI4 requires:
all ``awlen`` + 1 W beats are taken and one B is returned, and ``arlen`` + 1 R
beats are returned, each ``SLVERR`` with ``rdata`` 0 and ``rlast`` on the
last. Such an access is one op.

.. list-table:: Invalid and refused accesses
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Response
   * - burst, size above 3, reserved burst type, bad strobes, misaligned
       read, region 01, non-zero must-be-zero bits, read of region 11
     - captured as an op with the error flag, voted like any op, not
       executed. Write: B ``SLVERR`` at queue entry. Read: R ``SLVERR``
       after the vote
   * - hub register offset that `Registers`_ does not list
     - voted, then a read gets ``SLVERR``. A write already had its B
       ``OKAY`` (writes are posted) and has no effect
   * - slice not live (including joining before its marker), hub disabled
     - not voted, discarded, ``SLVERR``
   * - hub halted
     - ``SLVERR``
   * - remote read that fails (timeout, error ``READ_RSP``, destination
       down)
     - R ``SLVERR`` to every live slice

The error flag is part of the compared op. Three slices that present the same
invalid access agree, and the op is answered ``SLVERR`` and not executed. A
slice whose copy differs from the majority in validity is a dissenter.


Voting
------

What is compared
~~~~~~~~~~~~~~~~

The voter matches the *n*-th op of every live slice. Two copies agree when
these fields are equal:

* the write flag and the error flag
* the 48-bit address as presented on AW or AR
* ``axsize``
* for a valid write, ``wstrb`` and the strobed bytes of ``wdata``.

The ID, the unstrobed data bytes and the data and strobes of an invalid
write are not compared. A write to the
rendezvous registers is compared on address and strobes only, because each
slice writes its own proposal.

Skew limit
~~~~~~~~~~

The voter keeps the leading slice's copy of each op. The skew of a copy is
counted from the cycle in which the first copy of the op enters the voter.
A copy enters the voter a fixed number of cycles after its slice's address
handshake (a write: the later of its AW and W handshakes), the same for
every slice, unless earlier ops of that slice are still queued. The skew
limit is programmed in cycles, up to 1 ms (450,000 cycles).

A copy that enters the voter at most the skew limit after the first copy is
always compared. A live slice whose copy has not entered the voter by the
skew limit plus 2 cycles has timed out. In the two cycles between, either
outcome is allowed. The voter holds 16 of the leader's ops and two more
wait at its input, so with its op queue the leader can run at most 34 ops
ahead of the slowest live slice, and its port then takes one more address
into the capture register.

Outcome table
~~~~~~~~~~~~~

An op takes effect once, and only when every live slice has presented it or
has been voted out. "Absent" below means timed out at the skew limit.

.. list-table:: Three live slices
   :header-rows: 1
   :widths: 40 60

   * - Copies
     - Outcome
   * - all three agree
     - execute
   * - two agree, the third differs
     - execute the majority copy, vote out the third (miscompare)
   * - two agree, the third absent
     - execute the majority copy, vote out the third (skew)
   * - all three differ
     - halt
   * - two differ, the third absent
     - vote out the absent slice (skew), then apply the two-live rule to the
       two copies
   * - one presented, two absent
     - vote out the presenter (skew) and discard its copy. The two absent
       slices stay live, and their own copies of the op are voted when they
       arrive

.. list-table:: Two live slices
   :header-rows: 1
   :widths: 40 60

   * - Copies
     - Outcome
   * - both agree
     - execute
   * - they differ, exactly one has the probation bit
     - vote out the probation slice, execute the other copy
   * - they differ, neither or both have the probation bit
     - halt
   * - one absent, and the absent one alone has the probation bit
     - vote out the absent slice, execute the presented copy
   * - one absent, and the presenter alone has the probation bit
     - vote out the presenter, discard the op
   * - one absent, neither or both have the probation bit
     - halt

With one live slice, every op executes without comparison and no skew timer
runs.

A vote-out that would leave fewer live slices than the policy allows halts
the hub instead. The policy allows simplex only when the allow-simplex bit is
set, so without it any vote-out in DMR halts. A vote-out of the last live
slice always halts. An outcome that halts this way votes out none of its
slices, also not an absent one that the policy would have allowed to leave
alone.

A discarded op is answered as follows: a read of the voted-out presenter gets
``SLVERR``, its write already had its B.

Each slice that an outcome votes out is recorded with its own reason: skew
for an absent copy and for the presenter of a discarded op, miscompare for a
differing copy. The voter counts ``EVT_SKEW_TIMEOUT`` once for an outcome
with an absent copy and ``EVT_MISCOMPARE`` once for an outcome with differing
copies. An outcome with both reports the skew timeout first and the
miscompare in the next cycle. A halt reports the events of the outcome that
led to it, so a halt for an absent copy counts ``EVT_SKEW_TIMEOUT``.

Probation
~~~~~~~~~

Only software writes the probation vector. The hub never sets or clears a
probation bit, also not at a vote-out or a join. A probation bit of a slice
that is not live has no effect.

What a vote-out does
~~~~~~~~~~~~~~~~~~~~

A vote-out clears the slice's live bit, or its joining bit, and every unit
sees the new mask in the same cycle. It records ``EVT_VOTE_OUT`` with the
reason, captures the first error if none is captured, and queues a hub event
entry to the interrupt rings of the remaining slices.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Effect on the voted-out slice
   * - PIO voter
     - its held copies are dropped. Ops waiting only for it execute. Its
       later ops are answered ``SLVERR`` and discarded, and its reads still
       waiting for a value get ``SLVERR``
   * - memory manager
     - issues nothing new to it. Outstanding transactions are drained with
       ``bready`` and ``rready`` high and their data and responses ignored
   * - read comparator
     - its copies no longer count. A reference that is voted out is replaced
       (see `Remote reads`_)
   * - replicator
     - its writer stops. Inbound ops no longer wait for its B
   * - rendezvous
     - the rendezvous no longer waits for its final word
   * - interrupts
     - ``irq_o[s]`` goes low and stays low while the slice is neither live
       nor joining

Reasons, as recorded: miscompare (0), skew (1), memory timeout (2), memory
error (3), software (4), join failure (5). Software can vote a slice out over
APB.

Two vote-outs in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~

Vote-out requests from the voter, the read comparator, the replicator, the
slice ports and APB that arrive in one cycle are applied together, slice 0
first, then 1, then 2. A request for a slice that is already out is ignored.
If applying one of them would break the policy, the hub halts at that point,
and the live mask keeps the slices removed before it. The recorded reason of
a slice is that of the first requester in the order voter, read comparator,
replicator, slice port, APB.

A software vote-out is applied in the cycle after its APB write completes.
If the voter times the same slice out in that cycle, ``EVT_SKEW_TIMEOUT`` is
counted and the vote-out keeps the software reason.

Voter self-checks
~~~~~~~~~~~~~~~~~

The voter halts the hub rather than let a wrong op, packet request, register
access, read value, vote-out or event leave when one of its own gates or
registers is stuck. Every register and gate of the voter belongs to one of
three kinds:

* a part built twice, whose copies are compared on two-rail pairs
* a data path that carries a code (parity or a second copy), which is checked
  downstream of the last point where the path can be corrupted, at the latest
  by the unit that uses the value
* a checker, which sees both code words on each of its inputs during normal
  traffic.

Every check feeds the self-check, which freezes the fabric outputs within two
cycles as described in `Halt`_. A unit that finds a bad code on a voter output
discards the value instead of acting on it, and raises the self-check in the
same cycle. No check adds a cycle to the op path, so the latency of
`Limits`_ stands.

Parts and their checks
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Part
     - Check
   * - control core (state, leader choice, FIFO read select, op numbers,
       dissent and rendezvous bookkeeping, decision)
     - second core, compared on two-rail pairs
   * - comparison of each waiting copy
     - two comparators, compared on the compare rail registers
   * - op stage of each slice (valid and the two entries)
     - a second stage for the second core, which holds only the op's parity
       and a bit that toggles with every op taken. Both stages' valid and
       ready, and the toggle and parity of the op shown, are compared on
       pairs, so a stage that shows an old op again fails the check
   * - leader FIFO entries, deadline entries
     - the entry's op number stored with the op and compared with the
       reading core's op number, and parity folded with the op number and
       with the phase of the write, which is stored beside it, checked at the
       comparison, at the decision and at the execution (see `Leader FIFO
       code`_)
   * - dissent copy
     - its op number, compared at the decision, and parity folded with the
       op number and with the stored phase of the write, checked at the
       comparison and at the decision
   * - timers (``now`` and the deadline base)
     - two copies, one per core. Each core's deadline comparison reads its
       own copy
   * - decided op at the join port
     - the op's parity, unfolded at the decision with the second core's
       head number, travels with the op, and the join logic checks it where
       it compares the op. The decided flag goes on a pair from both cores
   * - buffer of decided ops
     - the op's parity, checked at execution. A second copy of the buffer's
       control holds a bit that toggles with every decided op. Both copies'
       valid and ready, and the toggle of the op shown, are compared on
       pairs. The first copy drives the op, the second copy's valid goes to
       the second execution copy and its ready to the second core
   * - rendezvous data
     - parity per slice from its capture to the register write. The choice
       of each slice's data is made by both cores and compared
   * - execution stage (state, request register, allocation counters, read
       sequence and tag, response matching, response timer, dropped response
       count and source, read value, register access, event slot)
     - second copy, which takes the same inputs through its own input
       registers. Every register of both copies is compared on two-rail pairs
   * - output registers (vote-out, each slice's reason, halt request, event)
     - second copy from the second core, sent with the output (see
       `Checked outputs`_)
   * - miscompare event held for the next cycle
     - second copy in the second core, compared on two-rail pairs
   * - fatal flag
     - held twice, the second copy inverted and shown on a two-rail pair
   * - self-check halt
     - two registers of opposite sense, either of which freezes the hub

Leader FIFO code
^^^^^^^^^^^^^^^^

An op number has four index bits and a generation bit, which changes each
time the index wraps. When the leader's copy is written to entry *i* with op
number *n*, the entry stores the op, its deadline, the op number *n* itself,
the phase of the write, and the op's parity and the deadline's parity, each
XOR the parity of *n* and XOR that phase. All of them are written through the
same entry select. A read for op number
*m*, the op number of the second core (the slice's done count for a
comparison, the head for the decision), checks:

* the stored op number against *m*, on two-rail pairs. A whole entry written
  to the wrong place, or read from the wrong place, fails here whatever the
  number of bits in which *n* and *m* differ.
* the op and its stored parity XOR the parity of *m*, which must equal the
  stored phase. A single wrong bit of the op fails here, and so does a write
  that never happens, because the entry then holds the op of the last
  generation, whose number differs from *m* in the generation bit alone.

The parity checks of the comparison, the deadline and the decision go into
the compare tree as pairs with the stored phase (see `Checker trees`_), one
pair for each slice's comparison and deadline and one for the head at the
decision, which is enabled by the first core's execute. Each pair is a good
word while its read is not in use.

A fault in a buffer of the entry select that drives only part of an entry
misdirects that part alone. The parity shows it when the misdirected bits
change the op's parity, and the fold when *n* and *m* differ in an odd number
of bits. The other cases escape, and are counted in the known issues. The
dissent copy stores and checks its op number and its phase the same way.

Checked inputs
^^^^^^^^^^^^^^

The voter checks every input that both cores use. A fault in the source or
on the line shows as a bad code at the voter. The voter's check of the
configuration fields is registered, so it reaches the self-check one cycle
after the register block's own check of the same stored parity. After an
injected parity error, ``HALT_CAUSE`` and ``HALT_INFO`` therefore hold the
register block's report.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Input
     - Source
     - Code
   * - op valid of each slice
     - slice port
     - two valid lines, the second from a second count of the slice's op
       queue. Each core reads its own, and the pair is compared
   * - op and its parity
     - slice port
     - parity, checked at the op stage output and after each storage
   * - live and probation masks
     - membership
     - the masks and their complements from two registers, on two-rail pairs.
       The complement of the live mask is written from the second copy of
       the membership update. The first core reads the masks, the second the
       complements
   * - enable, allow-simplex, skew limit, PIO read timeout
     - register block
     - the stored parity of each register (one bit over enable and
       allow-simplex, one over each limit), checked every cycle
   * - hub halt, join hold
     - self-check, join logic
     - on a pair. Each core reads its own line. The second halt line comes
       from the self-check's inverted halt register alone, and the second
       join hold from a second register in the join logic
   * - execution ready (request, register access and read value readies)
     - destination table, register block, the input queue of the
       rendezvous and interrupt unit (in front of the replicator)
     - two ready lines from the consumer, the second from a second count of
       the consumer's queue (the hold queue, the input queue) or a second
       ready register. Each copy of the execution stage reads its own, and
       the pair is compared
   * - read responses and failures
     - acceptance, transmitters, destination table
     - parity stored beside the fields in the source's output register, over
       every field of a response and over the sequence number and tag of a
       failure. Each copy of the execution stage checks it on the registered
       fields and matches no response or failure whose parity is bad
   * - allocation results
     - destination table
     - parity over the sequence number and tag, made as the report is
       written into the table's report queue and stored with it, checked in
       each copy of the execution stage as the result arrives

Checked outputs
^^^^^^^^^^^^^^^

Every output carries its code to the unit that takes it, and that unit checks
it at its input port, before any register of its own, so no line lies
between the voter's output and the check. The valid of each output goes on a
pair from both copies. A consumer that finds a bad code raises a two-rail
input of the self-check of its own.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Output
     - Code
     - Checked in
   * - packet request
     - parity over the request, valid on a pair
     - destination table, as the request is written, and the transmitter
       before the first beat
   * - register access
     - parity over the write flag, offset, data and strobes, parity of each
       slice's data, valid on a pair
     - register block, before the access is applied
   * - read value
     - parity over the whole entry (value, error flag, length and the
       fields that are fixed for a read value), valid on a pair
     - rendezvous and interrupt unit, as the value enters the inbound order.
       The queue carries the voter's parity unchanged, and the slice port
       checks it again before the R response is driven
   * - vote-out, each slice's reason, halt request
     - second copy from the second core, on two-rail pairs
     - membership, before the masks change
   * - event
     - second copy from the second core, on two-rail pairs
     - register block, before the event is logged or queued
   * - decided op and flag
     - folded parity, flag on a pair
     - join logic
   * - op ready of each slice
     - second copy from the second core, on a pair
     - slice port, before the op is popped

The destination table keeps the voter's parity with each request in its
hold queue and passes it to the transmitter with the request. It computes
the parity itself for the read responses and notices that it sends, and
adjusts it for the two response bits that it sets, so the transmitter
checks every packet that it takes, against the table's single valid. A
register access or read value with a bad code is held at the consumer's
ready, as a packet request is, and a voter event whose copies differ is
neither counted nor recorded.

Each consumer check is a small check module (``qtm_code_check``), which the
consumer instantiates at its input. An output sent with a second copy is
compared bit by bit in ``qtm_copy_check`` instead. It passes the valid on only while both
valid lines are high and the parity over the value and its parity bit is
even. Its verdict goes to the self-check on a two-rail pair built from three
pairs: the computed and the received parity, the two valid lines, and the
voter's phase (``phase_o`` and ``phase_n_o``), each inverted on both rails in
odd cycles. A bad code or a split valid gives a non-code word at once, and
the hub freezes two cycles later. The pair is used instead of a fatal line
because a fatal line is never raised in fault-free traffic, so it would hide
its own stuck-at-0 fault, while the pair takes both code words in every two
cycles.

The fault simulation boundary holds the same modules, fed from the voter's
outputs and given the phase, so their gates are in the fault list, and a flag
counts only where one of them raises it.

Checker trees
^^^^^^^^^^^^^

A checker whose output is stuck would hide the next fault, so every two-rail
tree and every parity check is exercised during normal traffic. A phase
register toggles every cycle, and every pair is inverted on both rails in odd
cycles before it enters a tree, so each input of each tree sees both code
words while its data is steady. The state tree and the request trees of the
execution stage, which take thousands of pairs, follow a slow phase instead,
which toggles every 64 cycles, to keep their switching down. Each of its two
registers is toggled by a counter of its own. The output word of a two-rail tree is the XOR
of its input pairs' values, plus a constant. Each tree therefore takes an odd
number of inverted pairs. A pair from the phase register and a second,
inverted phase register is added where the count is even, and two such pairs
of opposite value where it is odd, so that both phase registers are checked
in every tree. Its output word then
changes with the phase in every cycle in which the XOR of its input values is
steady, and takes both code words during normal traffic whatever the data.
The self-check flags non-code words only, as before, and does not predict the
output word. A single stuck rail in a tree, its output included, therefore
gives a non-code word.

A stored parity is written folded with the phase of its write, and that
phase is stored beside it in one more bit. The check's output equals the
stored phase for a good word, and the two go into a tree as a pair, inverted
in odd cycles like every other pair, so the output of the parity tree takes
both values during normal traffic. A parity that arrives from another unit
without a phase is checked by two trees, whose outputs are compared on a
pair. For the configuration both outputs are registered, the first raises
the fatal flag, and the pair shows a tree that is stuck.

The new checks report as the present ones do. A non-code pair gives
``EVT_TWORAIL`` and the voter's fatal flag gives ``EVT_PARITY_FATAL``, both
with the self-check's information word.


Outbound operations
-------------------

An executed PIO op becomes one of the following.

* Remote memory write: a ``WRITE`` packet to the destination node with the
  strobed bytes as payload (1 to 8 bytes) and the remote address of the first
  strobed byte.
* Remote interrupt: an ``INTERRUPT`` packet, built the same way.
* Remote memory read: a ``READ_REQ`` with ``len`` 2^``arsize`` and the
  remote address. The op stream of every slice waits until the read value is
  known.
* Hub register access: executed in the hub, see `Registers`_. A register
  read also blocks the op stream until its value is taken.

Packets to one destination leave in op order. Nothing stops a destination
equal to the hub's own node ID. Such a packet is sent on the fabric like any
other.

The read value
~~~~~~~~~~~~~~

Every PIO read value (from a ``READ_RSP``, a hub register, or a failure) is
appended to the inbound order as a read-value entry. Slice *s* gets its R
response only when its writer reaches that entry, that is, after slice *s*
has the B of every inbound write accepted before the value was taken. Read
values and accepted packets enter the inbound order through one queue, in
the order in which they were taken, so a read value never overtakes an
earlier write. All live slices get the same value and response. A slice's
R can therefore be later than another's, but never before its earlier
inbound writes.

A remote PIO read fails with ``SLVERR`` (``EVT_PIO_READ_FAIL``) in three
cases:

* no matching ``READ_RSP`` is accepted within the PIO read timeout, counted
  from the cycle in which the voted read is handed to the transmit side,
  which is no earlier than the AR handshake of the last live slice's copy
  and no later than the first beat of its ``READ_REQ`` (so it includes any
  wait for the destination's sync packet)
* the ``READ_RSP`` has its error flag set, or a length other than the
  request's
* the destination goes down.

The hub has one PIO remote read pending at a time. It matches a ``READ_RSP``
by source node, the echoed sequence number and the echoed tag.


Inbound operations
------------------

Access windows
~~~~~~~~~~~~~~

The access table holds 512 windows. Each has a valid bit, read and write
rights, a source node and source mask, a 40-bit slice base address and a size
in bytes (up to 8 MB). A packet names a window with address bits [31:23] and
an offset with bits [22:0]. A ``WRITE`` or ``READ_REQ`` of *L* bytes is
allowed when all of these hold:

* the window is valid
* it grants write (``WRITE``) or read (``READ_REQ``)
* (``src`` XOR source node) AND source mask is zero
* offset + *L* is at most the size.

An ``INTERRUPT`` is allowed when the window is valid, grants write and the
source matches. Its offset and length are not checked. The slice address of a
byte is base + offset, modulo 2^40.

The check is made once per packet at acceptance and covers the whole range
before any slice access. An APB commit of a window (see `Registers`_) is
written in one step. Lookups pause while a commit is pending, so packets
checked after it see the new entry, and a packet checked before it keeps
its result, even if its slice writes are still in progress.

A parity error in the entry read for a packet drops the packet without an
ACK, records ``EVT_ACC_PARITY`` with the window, and queues a hub event entry
so that software can rewrite the entry. Later packets from the same source
then wait behind it (they are out of window), and other sources are not
affected. Once the entry is rewritten, the sender's retry is accepted.

Inbound writes
~~~~~~~~~~~~~~

An accepted ``WRITE`` is written to every live and joining slice at its
slice address. The write is split at 4 KB boundaries of the slice address.
Each burst covers the 32-byte words that hold the range, and ``wstrb`` marks
exactly the written bytes. Every live and joining slice gets the same bursts.
Each slice has its own writer, which walks the inbound order at its own pace,
so a slow slice holds buffer slots but does not stall the others. An inbound
op retires, and frees its slot, when every live and joining slice has its B.
A slice that leaves no longer counts.

Besides the read that fetches a long payload from the buffer, a writer reads
each inbound op from the queue once: when it offers the op's first address,
hands a read to the read comparator or hands a read value to the slice port.
For a write it then moves what the data beats need (the burst lengths, the
byte offset and end, the place of a short payload and the op's place in the
inbound order) into a queue of its own of four writes, and the data beats are
sent from that queue. The beats of a write never wait for its addresses to be
taken, because a slice may hold ``awready`` low until it sees ``wvalid``. The
beats of the second burst of a write split at 4 KB can therefore be offered
before its address. A writer sends one data beat per cycle, and the first
address of a fifth write is not offered until the last data beat of the
oldest write in its queue is offered.

The writer's queue keeps a parity bit per entry and checks it at the head.
The place in the inbound order of the entry at the head must be that of the
write whose beats are due, and the number of entries must equal the number
of writes whose first address has been offered and whose last beat has not.
A mismatch in any of these is a parity error in control state. When a slice
leaves, or is dropped from a join, its writer stops at once and empties its
queue. The slice port still sends every data beat of each burst whose
address it has taken. A beat already offered at that moment keeps its data
and strobes, and the later beats have ``wstrb`` zero. The slice therefore
returns a B for each of those bursts, and a soft reset does not wait for data
that never comes.

The memory write timeout counts the cycles in which a write waits for the
slice. A write waits while its address on AW or a beat on W is offered and
not taken, and while its address and last beat have been sent and its B has
not come. The count restarts at every AW, W and B handshake with the slice,
pauses while the hub holds ``bready`` low, and returns to zero while no write
waits. A slice whose count reaches the timeout is voted out (memory
timeout), or dropped from the join if it is joining. A slow slice that keeps
taking beats is not timed out. A B with a response other than ``OKAY`` votes
the slice out (memory error).

Ordering per slice
~~~~~~~~~~~~~~~~~~

Inbound reads and writes reach each slice in the inbound order:

* a read is not issued to slice *s* until every earlier write has its B from
  slice *s*
* a write is not issued to slice *s* until every earlier read has its last R
  beat from slice *s*.

Reads may overlap other reads and writes may overlap other writes.

Remote reads
~~~~~~~~~~~~

An accepted ``READ_REQ`` of *L* bytes holds a buffer slot and a transmitter
table entry from acceptance. It is fetched from every live slice, at its
place in the inbound order, as reads split at 4 KB boundaries. Every slice
returns its reads in order on ``arid`` 1.

The first slice to return a slot's first beat is its reference. The
reference's bytes are stored, and the other slices' bytes are compared with
them word by word. A slice that owes read data and returns no R beat for
more than the memory read timeout is voted out (memory timeout). The count
restarts at every R beat and pauses while the hub holds ``rready`` low, so a
slice that is ahead and waiting is never timed out. An R beat with a response
other than ``OKAY`` votes out its own slice (memory error).

If the reference is voted out while the slot is open, a live slice that has
matched every stored word so far becomes the reference and its later beats
fill the slot.

A slot is fetched from the slices that are live when its read enters the
inbound order. A slice that becomes live later, by a join, is never handed
that read, and the verdict does not wait for it. In the table below, "Live"
counts the slices that are live at the verdict among the slices the slot was
fetched from.

.. list-table:: Verdict of a first fetch
   :header-rows: 1
   :widths: 12 38 50

   * - Live
     - Result
     - Action
   * - 3
     - reference and both others match
     - release
   * - 3
     - reference and one other match
     - release, vote out the dissenter (miscompare)
   * - 3
     - neither other matches the reference
     - vote out the reference (miscompare), fetch again from the other two
   * - 2
     - match
     - release
   * - 2
     - mismatch, exactly one probation bit
     - vote out the probation slice, then release if the survivor wrote or
       matched every stored word, otherwise fetch again
   * - 2
     - mismatch, neither or both probation bits
     - halt
   * - 1
     -
     - release if the survivor wrote or matched every stored word, otherwise
       fetch again

In DMR, when the reference has left and the two surviving copies both
differ from the stored words, no slice is voted out and the hub does not
halt. The slot is fetched again.

A released slot is sent as a ``READ_RSP`` of *L* bytes. Released slots of one
transmitter leave in acceptance order, except that a response that moves to
the other port with a rebind of its destination (see `Port binding, retry
and failover`_) can leave after later responses to other nodes. The slot is freed when its last word
has been sent.

Repeated fetches
~~~~~~~~~~~~~~~~

A repeated fetch, after a reference vote-out or for a replay, is appended to
the inbound order as a new read. It therefore falls between the same writes
on every live slice. It goes ahead of read values and accepted packets, also
in the cycles in which a join starts, so it waits only while the inbound
queue is full (see `Slots, queue entries and progress`_).

Replayed read responses
~~~~~~~~~~~~~~~~~~~~~~~

A ``READ_RSP`` that must be retried is fetched again from every live slice as
a repeated fetch. Its data may therefore include writes accepted after the
original request. A mismatch on a replay never votes out a slice and never
halts. The replay sends the majority data if at least two live slices agree,
or the one copy in simplex. Otherwise it sends a ``READ_RSP`` with the error
flag and no payload. The retried packet keeps its sequence number and tag.

Because only the reference's copy is stored, a TMR replay in which the two
other slices agree with each other but not with the reference is fetched
once more with another slice as the reference. The error response is sent
only when that second fetch has no majority either. A simplex replay whose survivor did not write or
match every stored word is fetched again.

Timeouts and AXI errors during a replay are slice faults as in a first fetch.

Slots, queue entries and progress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hub has 32 buffer slots and an inbound queue of 32 ops, of which 16 can
carry a payload of up to 16 bytes in the queue itself. No slot and no queue
entry is kept in reserve. With no other traffic holding slots, 32 reads can
therefore be open at once, and a ``READ_REQ`` is refused for want of a slot
only when 32 are open.

A slot is held by one of the following, and each of them gives it up
without waiting for a new packet to be accepted:

* the payload of an inbound ``WRITE`` of more than 16 bytes, freed when the
  write retires from the inbound queue
* an open read that is not decided yet, which is decided once its slices
  have returned it
* a decided response that has not been handed to the transmit side
* a response on the transmit side, freed when its last word has been sent or
  when its destination fails.

Receive staging keeps one slot per receiver ready for the payload of a long
packet. It takes it only while more than six slots are free, and hands its
unused slots back while at most three are free, so those slots never keep a
read out. While 26 or more slots are held, a ``WRITE`` of more than 16 bytes
therefore finds no slot and is dropped without an ACK (``EVT_RX_DROP``), and
its sender retries it.

A replay needs a free slot, because the slot of a response is freed when the
response has been sent. A waiting replay takes the next slot that is freed,
ahead of receive staging and acceptance. Responses on the transmit side can
wait for the replay (a sync packet holds back every later packet to its
destination, and the destination table serves requests in order), so every
slot can be held while none is freed. A replay that has waited 32 cycles
without a slot therefore borrows the slot of a decided response that has not
been handed to the transmit side. That response gives up its data, and it is
fetched again into the same slot once the replay has been sent, so it keeps
its place in the response order of its transmitter. One slot is borrowed at a
time. The transmit side holds at most a few responses, so while replays wait,
the other slots decide and become borrowable, and the hub never deadlocks
for want of a slot.

The inbound queue needs no reserve either. An op retires once every live and
joining slice has completed it: a write at its last B, a read when it is
handed to the read comparator, a read value when the slice port takes it.
None of these waits for a verdict, a slot, the transmit side or software,
so a full queue always drains, and a repeated fetch, which goes first, waits
at most until the next op retires. With reads alone, every queued op holds a
slot of its own, and a slot's earlier read has retired long before its
repeated fetch is appended, so reads alone never find the queue full. Short
writes, interrupts, read values and ring entries share the queue with reads.
Because a write waits for the R beats of the reads ahead of it and a read
for the B of the writes ahead of it (see `Ordering per slice`_), a queue
that mixes them retires slowly, and a ``READ_REQ`` can then be refused for
queue space although fewer than 32 reads are open (*Known issues*).

A joining slice that stops taking writes or returning their B responses
holds the retirement of inbound ops, and the slots of their payloads, for at
most the memory write timeout from its last write handshake (see `Inbound
writes`_). It is then dropped from the join and the ops it held retire. The live slices' writers do not wait for it, but once the queue
or the free slots run out, new packets are dropped without an ACK
(``EVT_NO_RESOURCE`` at acceptance, ``EVT_RX_DROP`` at the receiver) and
their senders retry them. A joining slice's stall can therefore keep new
inbound ops from the live slices for up to the memory write timeout. Nothing
is lost as long as that timeout stays below the peers' give-up time (see the
register guide), and once the slice is dropped the live slices take inbound
writes at their earlier rate again.


Membership changes
------------------

Join
~~~~

Software starts a join by setting a slice's joining bit over APB. The slice
must be neither live nor joining, a soft reset of it must have completed
since it was last live or joining (``SOFT_RESET`` reads 0 after a request;
a force-clear alone does not count), no other slice may be joining, and the
hub must be enabled and not halted. Otherwise the write is ignored. A slice
that has not been live or joining since the global reset also needs a
completed soft reset.

#. The join starts at an op boundary. The joining slice's writer starts at
   the first inbound op that no writer has begun (an op is begun once a
   writer has issued its first AW or handed it to the read comparator). From
   then on the slice gets every inbound write, reflection and ring entry.
   It gets no inbound read and no PIO read value until it is live, and a
   read or read value that entered the inbound order before it became live
   is never handed to it.
#. The join-started status bit is set once every inbound op before that
   point has its B from every live slice. Software copies memory to the
   joining slice only after that, so the copy includes every op that the
   joining slice did not receive.
#. Until its marker, the joining slice's PIO ops are answered ``SLVERR`` and
   discarded.
#. The live slices commit the join with a voted write to the join register.
   The joining slice writes the same register as its alignment marker. The
   marker is answered ``OKAY``. The joining slice's ops after its marker wait
   in its queue.
#. When both the commit and the marker are in, the slice becomes live and
   its joining bit clears. Its first op after the marker is compared with the
   live slices' first op after the commit.
#. If the commit and the marker are more than the skew limit apart, in
   either order, the join fails and the slice is dropped (join failure).

A joining slice that times out on a replicated write or returns an error
response is dropped from the join, with the same reasons as a vote-out.

Slice port soft reset
~~~~~~~~~~~~~~~~~~~~~

Software can reset one slice port over APB, only while that slice is neither
live nor joining. Otherwise the command is ignored. You must keep the slice's
link controller idle or in reset from the command until the reset is done.

From the command on, the port's PIO channels accept nothing and present no
response, and its manager issues no new transaction. Outstanding memory
transactions drain with ``bready`` and ``rready`` high and their responses
are ignored. The reset takes effect once no memory transaction is
outstanding. It then clears the op queue, the PIO responses not yet taken,
the manager state and the timers in one cycle, and ``SOFT_RESET`` reads 0
from then on. A late B or R can therefore never be matched to a new
transaction.

A slice whose link controller died with transactions outstanding would never
finish its soft reset. The force-clear command completes it at once. It is
allowed only while the slice is neither live nor joining, and software must
hold that slice's link controller in reset while it issues it. It clears the
outstanding counts, drops every pending AXI output of the port (valid signals
go low, which the AXI rules would not allow a running link controller to
see), clears the op queue and timers, and completes the soft reset.

An access presented in the first cycle after a soft reset completes is
handled like any other: the slice is not live, so it is answered ``SLVERR``.


Rendezvous and interrupts
-------------------------

Hub registers for slices
~~~~~~~~~~~~~~~~~~~~~~~~

Region 00 of the PIO map holds the slice-visible registers listed in
`Registers`_: the join register, the ring consumer index, the read-only ring
producer index and the rendezvous registers. Every access to them is a voted
op. The ring base, the ring size (*N* entries) and the rendezvous block
address are APB registers.

Their responses follow `Responses`_. A write is posted like every valid
write, so its B is ``OKAY`` whatever register it names. A write to a
read-only register (``HUB_ID``, ``RING_PRODUCER``) or to an offset that
`Registers`_ does not list is therefore answered ``OKAY`` and changes
nothing when it executes. A read of an unlisted offset is answered
``SLVERR`` after the vote, and a read of a write-only register returns zero.

Rendezvous
~~~~~~~~~~

Each slice writes its own 32-byte proposal to the first four words of
``RENDEZVOUS`` (offsets 0x100 to 0x118). These writes are compared on
address and strobes only, and each slice's data goes to its own register.
The word at 0x118 is the final word. When every live slice has written its
final word, the hub appends a reflection
to the inbound order. It writes a 128-byte block to the rendezvous block
address (an APB register, 128-byte aligned) of every live and joining slice,
followed by a rendezvous-done ring entry. The "written" flags then clear for
the next round.

=========== ====================================================
Bytes       Contents
=========== ====================================================
0 to 31     slice 0's proposal (zero if slice 0 is not live)
32 to 63    slice 1's proposal (zero if not live)
64 to 95    slice 2's proposal (zero if not live)
96 to 99    reflection sequence number, 1 for the first after reset
100         live mask at the reflection
101 to 127  zero
=========== ====================================================

Interrupt ring
~~~~~~~~~~~~~~

Each slice's memory holds a ring of *N* 16-byte entries at the ring base
address, where base and *N* are APB registers (*N* a power of two, base
aligned to 16 bytes). Entry *i* lies at base + 16 (*i* mod *N*). The producer
index counts entries appended to the inbound order and the consumer index is
written by software, both modulo 65536. Interrupts are queued in arrival
order, never prioritized.

Hub events, overflow entries, rendezvous-done entries and the reflection's
eight ops are inserted between the ops that acceptance and the voter hand
over. An inserted op waits behind at most three of those ops. When the
bound is reached, it takes the next place, and a packet that finds the
input queue full in that cycle is dropped without an ACK
(``EVT_NO_RESOURCE``), as for any missing resource.

=========== ===================================================================
Bytes       Contents
=========== ===================================================================
0 to 7      ``INTERRUPT``: payload bytes, zero-filled. Hub event: bytes 0 to 2
            the event info, the rest zero
8           kind: 1 ``INTERRUPT``, 2 hub event, 3 overflow, 4 rendezvous done
9           ``INTERRUPT``: payload length. Otherwise 0
10 to 11    ``INTERRUPT``: window index. Hub event: event code. Otherwise 0
12          ``INTERRUPT``: source node. Otherwise the hub's own node
13          zero
14 to 15    the entry's producer index
=========== ===================================================================

Hub events carry these codes and info: vote-out (15, info [2:0] the slice as
a one-hot mask, [6:4] the reason), destination down (13, info [7:0] the
node), access table parity (9, info [8:0] the window). A rendezvous-done
entry carries the reflection sequence number in bytes 0 to 3.

The last free entry is kept for an overflow entry. An ``INTERRUPT`` that
arrives when *N* - 1 entries are in use is still accepted and acknowledged,
its entry is dropped and counted (``EVT_RING_OVERFLOW``), and an overflow
entry is written in the last entry if it is free. The overflow entry tells
software to poll its sources. Hub events wait in a queue of eight until
fewer than *N* - 1 entries are in use. An event that finds that queue full
is lost, counted (``EVT_RING_OVERFLOW``) and reported by an overflow entry
like a dropped ``INTERRUPT``. The rendezvous-done entry has a place of its
own, waits for the same free entries and goes ahead of queued hub events.
It is never lost. If another round completes before it is placed, the entry
carries the later round's sequence number, which tells software that the
earlier round is done as well.

Software reads the producer index (a voted read, so every slice gets the
same value, and only after its own entries up to that value are written),
processes the entries up to it and then writes ``RING_CONSUMER``. A write to
``RING_CONSUMER`` that would move the consumer index beyond the producer
index is ignored. Because PIO writes are posted, its B is ``OKAY`` like that
of every valid write, so read ``RING_CONSUMER`` back if you must know that
the write took effect.

``irq_o[s]`` is high while slice *s* is live or joining and has entries whose
writes have their B and that lie beyond the consumer index. It rises only
after the entry's own B, and falls within two cycles of the consumer write
that makes the consumer index equal to slice *s*'s completed entries.
Before writing an interrupt entry, the writer of slice *s* waits for the B
of every earlier write to that slice, so an interrupt never overtakes the
data it announces.


Halt
----

The hub halts on any condition listed as halt in `Error outcomes`_ and on
the voting outcomes above. Halt is sticky until the global reset. Within two
cycles of the error:

* both fabric transmit channels drop ``tvalid``, even in the middle of a
  packet (a deliberate break of the stream protocol, so the far end discards
  a truncated packet)
* ``halt_o`` rises.

After that the memory managers issue no new transactions, every PIO access is
answered ``SLVERR``, the receivers keep ``tready`` high and discard every
packet without an ACK, and APB stays available so that software can read the
error log.

The self-check reports a halt for the errors that it sees in the cycle in
which the halt starts. An error that arrives later, such as the voter's check
of a configuration register one cycle after the register block's own check,
adds no report. Some units log their own fatal event for every fatal flag that
they raise (see `Event counters and first-error capture`_). When only their
flags start the halt, their events report it and the self-check adds none.
Otherwise the self-check logs one event with one of these codes:

* ``EVT_TWORAIL`` when a two-rail pair shows a non-code word
* otherwise ``EVT_PARITY_FATAL`` when a unit that does not log its own fatal
  event raises its fatal flag
* otherwise ``EVT_HALT`` when membership asks for a halt (a voting outcome or
  the policy).

The register block logs a configuration parity error itself, with the mask of
the failing registers as its information word (see `Configuration parity`_).

The destination table logs one ``EVT_PARITY_FATAL`` when its fatal flag first
rises after reset. A damaged entry can be read again before the halt stops
requests, and the later rises add no report. When the table reports a failed
packet in the same cycle, the ``EVT_DEST_DOWN`` goes first and the fatal event
follows in the next cycle that has no failure to report. Its information word
is given below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Contents
   * - 7:0
     - the destination whose state entry failed its parity check when bit 16
       is set, otherwise zero
   * - 15:8
     - zero
   * - 16
     - a state entry failed its parity check
   * - 17
     - an entry of the completion queue failed its parity check
   * - 18
     - the completion queue overflowed
   * - 19
     - the bound ports kept for acceptance failed their parity check
   * - 23:20
     - zero

The information word of the self-check's report is given below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Contents
   * - 0
     - a two-rail pair showed a non-code word
   * - 1
     - a fatal flag was raised, including the flag of a unit that logs its own
       event
   * - 2
     - membership asked for a halt
   * - 7:3
     - zero
   * - 23:8
     - bit 8 + *n* is the fatal flag of the unit whose fatal bit is *n* (see
       `Event counters and first-error capture`_). The read comparator's flag
       (fatal bit 16) has no bit in the word


Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - two sources write one window
     - the order between sources is free. Each source's packets stay in sequence order.
       Every slice sees the acceptance order
   * - packets from both ports reach acceptance in one cycle
     - order free. Every slice sees the same order
   * - APB writes a window that packets are using
     - packets accepted before the commit keep the old result, later ones get
       the new one
   * - inbound read and write to the same bytes
     - the later accepted sees the earlier on every slice
   * - replayed read after a later write to the same bytes
     - the replay includes the write on every slice
   * - PIO read value and earlier inbound write to its bytes
     - every slice has the write before it gets the value
   * - two vote-outs in one cycle
     - applied together, slice 0 first, see `Two vote-outs in one cycle`_
   * - vote-out of the reference during a slot
     - promotion or repeated fetch, see `Remote reads`_
   * - vote-out during a replicated write
     - the slice's writer stops. The op retires without its B
   * - vote-out during a held PIO op
     - the op executes if every other live slice has presented it
   * - join during inbound traffic
     - the joining writer starts at the first op no writer has begun. Earlier
       ops come from software's memory copy
   * - ``INTERRUPT`` and the data it announces
     - the entry is written after the B of every earlier write to that slice
   * - two slices' rendezvous words
     - each goes to its own register. The reflection waits for every live
       slice's final word
   * - retry on the other port while the original arrives late
     - the later of the two is a duplicate, acknowledged ``OK`` again and not
       delivered
   * - ACK of an entry already freed, reused or retired by an earlier ACK
     - stale, counted and dropped
   * - software reset of a destination with packets outstanding
     - its unacknowledged and queued packets, and its requests waiting in the
       destination table, are failed as at a destination down, then the new
       incarnation starts. ACKs for the failed packets are stale. A software
       reset fails them without a hub event entry. A response that has not
       reached the destination table by then is sent in the new incarnation
   * - reset or down of a destination while a packet of one port's table to it
       waits in the other port's transmitter
     - both transmitters take the failure in the same cycle, for a reset the
       first cycle in which ``BUSY`` reads 0. The packet's first beat does not
       become valid after that cycle. A read response whose slot read has
       begun is discarded and its slot freed
   * - software rebind of a destination with packets outstanding
     - packets first sent after the rebind use the new port. Sent packets
       follow their own retry rule
   * - APB write of the probation vector while a vote is pending
     - the verdict uses the vector of the cycle in which it is made. The
       order of the two is free
   * - software vote-out and a hardware vote-out of the same slice in one
       cycle
     - one vote-out, with the hardware requester's reason
   * - soft reset or force-clear of a slice that is voted out in the same
       cycle
     - the command sees the slice as still live and is ignored
   * - halt and a vote-out in the same cycle
     - the hub halts. The live mask after a halt is informative only
   * - copies of one op from two slices enter the voter in the same cycle
     - the outcome is the same in either order
   * - ``RING_CONSUMER`` write and a new ring entry in the same cycle
     - order free, and ``irq_o`` follows the resulting indices
   * - second joining request while a slice is joining
     - ignored. One slice joins at a time
   * - PIO read value taken in the cycle a packet is accepted
     - the read value goes first. Every slice sees the two in that order
   * - PIO read value and a later inbound write to its bytes
     - order free. The later write can reach a slice's memory before that
       slice takes its R


Error outcomes
--------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Outcome
   * - two-rail checker disagreement, uncorrectable buffer ECC, parity error
       in control state, illegal state encoding, byte parity error at an
       output
     - halt (``EVT_TWORAIL``, ``EVT_ECC_FATAL`` or ``EVT_PARITY_FATAL``)
   * - correctable buffer ECC
     - corrected, counted and logged (``EVT_ECC_CORRECTED``)
   * - access table parity
     - packet dropped without ACK, logged (``EVT_ACC_PARITY``), hub event entry
   * - CRC error, wrong destination, malformed packet
     - dropped, counted per port (``EVT_CRC``, ``EVT_BAD_DST``,
       ``EVT_MALFORMED``)
   * - duplicate sequence
     - acknowledged again, not delivered (``EVT_DUPLICATE``)
   * - out-of-window sequence
     - dropped without ACK (``EVT_OUT_OF_WINDOW``)
   * - no hardware resource
     - dropped without ACK (``EVT_NO_RESOURCE`` or ``EVT_RX_DROP``)
   * - unsynchronized source or old incarnation
     - ``RESYNC``, not delivered (``EVT_RESYNC_SENT``)
   * - access denied
     - ``DENIED``, source record in the denied state (``EVT_DENIED_SENT``)
   * - retry limits exhausted, ``RESYNC`` or ``DENIED`` received
     - destination down, hub event entry, a pending PIO read returns
       ``SLVERR`` (``EVT_DEST_DOWN``)
   * - link stall
     - port down, traffic moves to the other port (``EVT_LINK_STALL``)
   * - stale ACK
     - dropped (``EVT_STALE_ACK``)
   * - interrupt ring full
     - accepted, entry dropped and counted, overflow entry
       (``EVT_RING_OVERFLOW``)
   * - slice timeout or AXI error
     - vote-out (``EVT_MEM_TIMEOUT`` or ``EVT_MEM_ERROR``, then
       ``EVT_VOTE_OUT``)
   * - PIO miscompare or skew timeout
     - per the outcome table (``EVT_MISCOMPARE``, ``EVT_SKEW_TIMEOUT`` or
       both)
   * - PIO remote read timeout
     - ``SLVERR`` to every live slice (``EVT_PIO_READ_FAIL``)


Limits
------

============================================== ================================
Limit                                          Value
============================================== ================================
PIO op queue per slice                         16 ops
leader's ops held in the voter                 16 ops
leader's lead over the slowest live slice      34 ops
skew limit                                     up to 450,000 cycles (1 ms)
payload per packet                             512 bytes
remote reads in flight (buffer slots)          32
inbound queue                                  32 ops, 16 with a short payload
reads outstanding per slice memory port        32
writes begun ahead of their data per slice     4
unacknowledged packets per transmitter         32, of which 4 kept for PIO
requests waiting in the destination table      16
nodes                                          256
access windows                                 512
============================================== ================================

Latency. From the W handshake of the last live slice's copy of a PIO write
(or its AW handshake, if that is later) to the first beat of the resulting
packet on ``f<f>_tx_tvalid`` is at most 12 cycles when the bound port is
idle (no packet in progress, ``tready`` high). On a busy port the packet can
wait at most 34 beats more (the packet in progress and one ACK), with
``tready`` high, when no older packet to the same destination is still
waiting to be sent. Packets to one destination leave in sequence order, so
a PIO packet to a node whose older read responses are queued also waits for
each of them (33 beats for a 512-byte response) and one ACK at each packet
boundary. At most two such responses can wait besides the one in progress,
and one more in the destination table. A packet to a node with older packets
waiting to be sent again waits for them in the same way. Packets held for
their own node, after a rebind or in the destination table of a stalled
port, do not hold a PIO ``WRITE`` or ``INTERRUPT`` to another node, which
waits only for the packet in progress and one ACK. This holds while the
hold queue of the destination table has a place for PIO requests and the
transmitter has a free entry for the write (see `Port binding, retry and
failover`_). Once the hold queue is full, which takes at
least 4 PIO requests to held destinations because read responses take at
most 12 places, for example when PIO writes to a stalled port fill it
before the link stall limit marks the port down, a PIO packet to another
node waits until a place frees. A PIO ``READ_REQ`` leaves within the same
bounds as a write. While the hold queue has a place for PIO requests, a
write or interrupt held for a stalled port or a rebound destination does not
hold a ``READ_REQ`` to another node. Once it has none, the read waits with
every other PIO request until a place frees, which takes as long as the
older held request waits for its own destination: the link stall limit, the
rebind hold, or the ACK timeout times one plus both retry limits for a sync
packet that is never acknowledged. An older
``READ_REQ`` that has not yet been taken or failed does, until it is taken or
failed. Such a read can be in the table only after the PIO read timeout has
answered it, because the voter sends no later request while a remote read
waits for its response.

Throughput. With 512-byte remote reads, requesters bound to both ports, both
ports busy and a slice memory latency of 200 cycles, each transmit port must
carry ``READ_RSP`` payload at no less than 90% of 7.2 GB/s, that is 14.4
payload bytes per cycle averaged over the measurement. The figure is for
remote reads alone. Inbound writes mixed into the reads are ordered against
them on every slice (see `Ordering per slice`_), which lowers the read rate.


This release
------------

This release builds every part that this document specifies: remote reads
with the read comparator, the rendezvous and interrupt unit, and joins. The
targets that it misses and the weaknesses that are known are listed in
*Known issues*.

.. include:: registers.rst
