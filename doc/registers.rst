Registers
---------

The hub has two register spaces. The service processor reaches the first through the APB4 port. The slices reach the second through programmed I/O in the local region of their address map, where every access is voted like any other PIO operation. The constants for both spaces are defined once in the register package (``qtm_reg_pkg``), and the C header ``include/qtm_regs.h`` is generated from it by ``scripts/gen_regs.py``. Use the header names in software rather than the numbers below.

APB access
~~~~~~~~~~

Every APB register is 32 bits wide at a byte offset that is a multiple of four, and ``apb_paddr`` is 16 bits. Each access takes one wait state: ``apb_pready`` is low in the first cycle of the access phase and high in the second. A write takes effect at the end of the cycle in which ``apb_pready`` is high. Byte lanes whose ``apb_pstrb`` bit is low are not written, and a command bit in such a lane has no effect. ``apb_pprot`` is ignored.

An access to an offset that is not listed below, or that is not a multiple of four, completes with ``apb_pslverr`` high. A read then returns zero and a write changes nothing. A write to a read-only register, or to a read-only field, is ignored without an error. The APB port stays available while the hub is halted, so you can read the error log after a halt.

Bits not listed in a register read as zero, and you should write them as zero.

Setting up the hub
~~~~~~~~~~~~~~~~~~

After reset the hub is disabled and no slice is live. To start it, you write ``NODE_ID``, ``INC_BASE`` and ``LIVE``, place the interrupt ring and the rendezvous block, adjust the limits if the reset values do not suit the system, program the access table, and then set ``CTRL.ENABLE``. ``NODE_ID``, ``INC_BASE``, ``LIVE`` and the five ring and block registers can only be written while ``CTRL.ENABLE`` is clear, and a write to them while the hub is enabled is ignored. ``INC_BASE`` must be newer than every incarnation this node has used since the other nodes last reset, because the other nodes compare it modulo 256 over half the space.

After a reset, keep ``CTRL.ENABLE`` clear for longer than the longest time any peer can spend retrying one packet (the longest run of its ACK timeout times one plus both of its retry limits, plus the time a packet can spend in the fabric). A peer may still be retrying the sync packet of a stream whose first copy this hub delivered before the reset. Because the reset hub has lost the stream, it would accept that copy as the start of a new stream and deliver it a second time. A timeout runs for up to 9 × (``ACK_TIMEOUT`` / 8 + 1) cycles (see *Port binding, retry and failover*), so with the reset values on every node the wait is 4,617 × 7 = 32,319 cycles (72 µs) plus the fabric's packet lifetime. A resend can also wait behind other packets of its transmitter, for example behind a read response to another node that is fetched again from slice memory, so add the longest such wait (up to ``MEM_READ_TIMEOUT`` per fetch) for each of the seven copies when the peers carry remote reads.

The limit registers count clock cycles (2.222 ns at 450 MHz). A write that would leave a limit at zero is ignored, so every limit stays nonzero.

Keep ``MEM_READ_TIMEOUT`` and ``MEM_WRITE_TIMEOUT`` well below the shortest time in which any peer gives up on a packet (its ACK timeout times one plus both of its retry limits, 28,672 cycles with the reset values). A slice that stops answering holds the retirement of inbound ops until its timeout votes it out or drops it from a join, and while the inbound queue is full every packet is dropped without an ACK. A longer timeout lets the peers take this node down before the slice is removed.

APB register map
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 58

   * - Offset
     - Register
     - Access
     - Use
   * - 0x000
     - ``ID``
     - RO
     - Block identification and version
   * - 0x004
     - ``CTRL``
     - RW
     - Enable and simplex policy
   * - 0x008
     - ``NODE_ID``
     - RW
     - This node's fabric ID, writable while disabled
   * - 0x00C
     - ``INC_BASE``
     - RW
     - First incarnation for every destination, writable while disabled
   * - 0x010
     - ``LIVE``
     - RW
     - Live mask, writable while disabled
   * - 0x014
     - ``PROBATION``
     - RW
     - Probation vector
   * - 0x018
     - ``JOINING``
     - RW
     - Joining mask and join-started status
   * - 0x01C
     - ``STATUS``
     - RO
     - Membership, mode, enable and halt
   * - 0x020
     - ``SKEW_LIMIT``
     - RW
     - PIO voter skew limit
   * - 0x024
     - ``MEM_READ_TIMEOUT``
     - RW
     - Slice memory read timeout
   * - 0x028
     - ``MEM_WRITE_TIMEOUT``
     - RW
     - Slice memory write timeout
   * - 0x02C
     - ``PIO_READ_TIMEOUT``
     - RW
     - Response timer of a remote read issued for a PIO read
   * - 0x030
     - ``ACK_TIMEOUT``
     - RW
     - Transmitter acknowledgment timeout
   * - 0x034
     - ``RETRY_LIMITS``
     - RW
     - Retries on the bound port and on the other port
   * - 0x038
     - ``LINK_STALL_LIMIT``
     - RW
     - Cycles of ``tready`` low before a transmit port is marked down
   * - 0x03C
     - ``HALT_CAUSE``
     - RO
     - Halt state and the first fatal event
   * - 0x040
     - ``HALT_INFO``
     - RO
     - Information word of the first fatal event
   * - 0x044
     - ``SLICE_CTL``
     - RW
     - Soft reset, force-clear and vote-out per slice
   * - 0x048
     - ``DEST_CMD``
     - RW
     - Destination reset and port binding
   * - 0x04C
     - ``TEST``
     - RW
     - Parity injection into the configuration registers
   * - 0x050
     - ``ACC_INDEX``
     - RW
     - Access table window index
   * - 0x054
     - ``ACC_FLAGS``
     - RW
     - Staged window flags and source match
   * - 0x058
     - ``ACC_BASE_LO``
     - RW
     - Staged slice base address, bits [31:0]
   * - 0x05C
     - ``ACC_BASE_HI``
     - RW
     - Staged slice base address, bits [39:32]
   * - 0x060
     - ``ACC_SIZE``
     - RW
     - Staged window size in bytes
   * - 0x064
     - ``ACC_CMD``
     - RW
     - Access table commit, read-back and status
   * - 0x068
     - ``PORT_CMD``
     - RW
     - Fabric port down state and return to service
   * - 0x070
     - ``FIRST_ERR``
     - RW
     - First error: code, source and flags
   * - 0x074
     - ``FIRST_ERR_INFO``
     - RO
     - Information word of the first error
   * - 0x078
     - ``FIRST_ERR_MASK``
     - RW
     - Event codes that count as errors
   * - 0x080
     - ``EVT_INDEX``
     - RW
     - Event code selected for ``EVT_COUNT``
   * - 0x084
     - ``EVT_COUNT``
     - RW
     - Counter of the selected event code
   * - 0x088
     - ``EVT_CLEAR``
     - WO
     - Clears every event counter
   * - 0x090
     - ``RING_BASE_LO``
     - RW
     - Interrupt ring base in slice memory, bits [31:4], writable while disabled
   * - 0x094
     - ``RING_BASE_HI``
     - RW
     - Interrupt ring base, bits [39:32], writable while disabled
   * - 0x098
     - ``RING_SIZE``
     - RW
     - Entries in the interrupt ring, writable while disabled
   * - 0x09C
     - ``RDV_BASE_LO``
     - RW
     - Rendezvous block address in slice memory, bits [31:7], writable while disabled
   * - 0x0A0
     - ``RDV_BASE_HI``
     - RW
     - Rendezvous block address, bits [39:32], writable while disabled
   * - 0x100 to 0x17C
     - ``EVT_COUNTS``
     - RW
     - Counter of event code n at 0x100 + 4n

Register fields
~~~~~~~~~~~~~~~

In the tables below, W1 marks a command bit that acts when written as one and reads as zero, and W1C a bit that is cleared by writing one.

.. list-table::
   :header-rows: 1
   :widths: 18 18 8 8 12 36

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - ``MINOR``
     - 7:0
     - RO
     - 0x00
     - Minor version
   * -
     - ``MAJOR``
     - 15:8
     - RO
     - 0x01
     - Major version
   * -
     - ``CODE``
     - 31:16
     - RO
     - 0x5154
     - Block code
   * - ``CTRL``
     - ``ENABLE``
     - 0
     - RW
     - 0
     - The hub answers on the fabric and votes PIO operations
   * -
     - ``ALLOW_SIMPLEX``
     - 1
     - RW
     - 0
     - A vote-out may leave one live slice instead of halting
   * - ``NODE_ID``
     - ``NODE``
     - 7:0
     - RW
     - 0x00
     - Fabric node ID of this hub
   * - ``INC_BASE``
     - ``INC``
     - 7:0
     - RW
     - 0x00
     - Incarnation from which every destination starts
   * - ``LIVE``
     - ``MASK``
     - 2:0
     - RW
     - 0
     - Reads the live mask. A write while disabled sets it.
   * - ``PROBATION``
     - ``MASK``
     - 2:0
     - RW
     - 0
     - Reads and sets the probation vector
   * - ``JOINING``
     - ``MASK``
     - 2:0
     - RW
     - 0
     - Reads the joining mask. Writing one bit starts the join of that slice, see `Joins`_
   * -
     - ``STARTED``
     - 6:4
     - RO
     - 0
     - Set for the joining slice once every earlier inbound op has its B from every live slice
   * - ``STATUS``
     - ``LIVE``
     - 2:0
     - RO
     - 0
     - Live mask
   * -
     - ``JOINING``
     - 6:4
     - RO
     - 0
     - Joining mask
   * -
     - ``PROBATION``
     - 10:8
     - RO
     - 0
     - Probation vector
   * -
     - ``MODE``
     - 13:12
     - RO
     - 0
     - Number of live slices (3 is TMR, 2 DMR, 1 simplex)
   * -
     - ``ENABLE``
     - 15
     - RO
     - 0
     - Copy of ``CTRL.ENABLE``
   * -
     - ``HALT``
     - 16
     - RO
     - 0
     - The hub is halted (``halt_o``)
   * - ``SKEW_LIMIT``
     - ``VALUE``
     - 19:0
     - RW
     - 0x6DDD0
     - 450,000 cycles (1 ms)
   * - ``MEM_READ_TIMEOUT``
     - ``VALUE``
     - 19:0
     - RW
     - 0x2000
     - 8,192 cycles (18 µs)
   * - ``MEM_WRITE_TIMEOUT``
     - ``VALUE``
     - 19:0
     - RW
     - 0x2000
     - 8,192 cycles (18 µs)
   * - ``PIO_READ_TIMEOUT``
     - ``VALUE``
     - 19:0
     - RW
     - 0x80000
     - 524,288 cycles (1.17 ms)
   * - ``ACK_TIMEOUT``
     - ``VALUE``
     - 19:0
     - RW
     - 0x01000
     - 4,096 cycles (9.1 µs)
   * - ``RETRY_LIMITS``
     - ``SAME``
     - 3:0
     - RW
     - 3
     - Retries on the bound port before failover. ``SAME`` and ``OTHER`` must be at least 1
   * -
     - ``OTHER``
     - 11:8
     - RW
     - 3
     - Retries on the other port before the destination goes down. ``SAME`` and ``OTHER`` must be at least 1
   * - ``LINK_STALL_LIMIT``
     - ``VALUE``
     - 19:0
     - RW
     - 0x01000
     - 4,096 cycles (9.1 µs)
   * - ``HALT_CAUSE``
     - ``HALTED``
     - 0
     - RO
     - 0
     - The hub is halted
   * -
     - ``MEMBER``
     - 1
     - RO
     - 0
     - Membership asked for a halt, sticky until reset
   * -
     - ``FATAL``
     - 2
     - RO
     - 0
     - A fatal event was captured in ``CODE``, ``SOURCE`` and ``HALT_INFO``, sticky until reset
   * -
     - ``CFG_PARITY``
     - 3
     - RO
     - 0
     - A configuration register failed its parity check, sticky until reset
   * -
     - ``CODE``
     - 12:8
     - RO
     - 0
     - Event code of the first fatal event
   * -
     - ``SOURCE``
     - 23:16
     - RO
     - 0
     - Event source that reported it
   * - ``HALT_INFO``
     - ``INFO``
     - 23:0
     - RO
     - 0
     - Information word of the first fatal event
   * - ``SLICE_CTL``
     - ``SOFT_RESET``
     - 8s+0
     - RW
     - 0
     - Write 1 to request a soft reset of slice port s. Reads 1 until the reset has taken effect.
   * -
     - ``FORCE_CLEAR``
     - 8s+1
     - W1
     - 0
     - Force-clear slice port s
   * -
     - ``VOTE_OUT``
     - 8s+2
     - W1
     - 0
     - Ask membership to vote slice s out
   * -
     - ``IN_RESET``
     - 8s+4
     - RO
     - 0
     - Slice port s is in soft reset
   * -
     - ``BUSY``
     - 8s+5
     - RO
     - 0
     - Slice port s has memory transactions outstanding
   * - ``DEST_CMD``
     - ``NODE``
     - 7:0
     - RW
     - 0x00
     - Destination node of the command
   * -
     - ``PORT``
     - 8
     - RW
     - 0
     - Port to bind the destination to
   * -
     - ``RESET``
     - 9
     - RW
     - 0
     - 1 resets the destination, 0 rebinds it to ``PORT``
   * -
     - ``BUSY``
     - 31
     - RO
     - 0
     - The command has not yet been taken by the destination table
   * - ``TEST``
     - ``CFG_PARITY_INJECT``
     - 0
     - RW
     - 0
     - The next accepted write to a parity-protected register stores the wrong parity
   * - ``ACC_INDEX``
     - ``INDEX``
     - 8:0
     - RW
     - 0
     - Window addressed by commit and read-back
   * - ``ACC_FLAGS``
     - ``VALID``
     - 0
     - RW
     - 0
     - Window valid
   * -
     - ``READ``
     - 1
     - RW
     - 0
     - Reads (READ_REQ) allowed
   * -
     - ``WRITE``
     - 2
     - RW
     - 0
     - Writes and interrupts allowed
   * -
     - ``SRC_NODE``
     - 15:8
     - RW
     - 0x00
     - Source node to match
   * -
     - ``SRC_MASK``
     - 23:16
     - RW
     - 0x00
     - Source bits that must match ``SRC_NODE``
   * - ``ACC_BASE_LO``
     - ``BASE``
     - 31:0
     - RW
     - 0
     - Slice address of the window, bits [31:0]
   * - ``ACC_BASE_HI``
     - ``BASE``
     - 7:0
     - RW
     - 0
     - Slice address of the window, bits [39:32]
   * - ``ACC_SIZE``
     - ``SIZE``
     - 23:0
     - RW
     - 0
     - Window size in bytes, at most 8 MB (0x800000)
   * - ``ACC_CMD``
     - ``COMMIT``
     - 0
     - W1
     - 0
     - Write the staged window into entry ``INDEX``
   * -
     - ``READ``
     - 1
     - W1
     - 0
     - Load entry ``INDEX`` into the staging registers
   * -
     - ``INJECT_PARITY``
     - 2
     - RW
     - 0
     - The next commit stores the wrong parity. Cleared by that commit.
   * -
     - ``BUSY``
     - 8
     - RO
     - 0
     - A commit or read-back is in progress
   * -
     - ``PARITY_ERR``
     - 9
     - RO
     - 0
     - The last read-back found a parity error
   * - ``PORT_CMD``
     - ``DOWN``
     - 1:0
     - RO
     - 0
     - Bit f is set while fabric port f is down after a link stall
   * -
     - ``UP``
     - 9:8
     - W1
     - 0
     - Writing 1 to bit 8 + f returns port f to service
   * - ``RING_BASE_LO``
     - ``BASE``
     - 31:4
     - RW
     - 0
     - Ring base bits [31:4]. Bits [3:0] of the base are zero
   * - ``RING_BASE_HI``
     - ``BASE``
     - 7:0
     - RW
     - 0
     - Ring base bits [39:32]
   * - ``RING_SIZE``
     - ``ENTRIES``
     - 15:0
     - RW
     - 0x0040
     - Number of 16-byte ring entries *N*, a power of two from 2 to 32,768
   * - ``RDV_BASE_LO``
     - ``BASE``
     - 31:7
     - RW
     - 0
     - Rendezvous block address bits [31:7]. Bits [6:0] of the address are zero
   * - ``RDV_BASE_HI``
     - ``BASE``
     - 7:0
     - RW
     - 0
     - Rendezvous block address bits [39:32]
   * - ``FIRST_ERR``
     - ``CODE``
     - 4:0
     - RO
     - 0
     - Event code of the first error
   * -
     - ``SOURCE``
     - 15:8
     - RO
     - 0
     - Event source that reported it
   * -
     - ``MORE``
     - 30
     - RO
     - 0
     - Another error arrived while ``VALID`` was set
   * -
     - ``VALID``
     - 31
     - W1C
     - 0
     - An error is captured. Writing 1 clears it and ``MORE``.
   * - ``FIRST_ERR_INFO``
     - ``INFO``
     - 23:0
     - RO
     - 0
     - Information word of the first error
   * - ``FIRST_ERR_MASK``
     - ``MASK``
     - 31:0
     - RW
     - 0x0DFFF30E
     - Bit n set makes event code n an error
   * - ``EVT_INDEX``
     - ``INDEX``
     - 4:0
     - RW
     - 0
     - Event code read through ``EVT_COUNT``
   * - ``EVT_COUNT``
     - ``COUNT``
     - 15:0
     - RW
     - 0
     - Counter of code ``EVT_INDEX``. Any write clears it.
   * - ``EVT_CLEAR``
     - ``ALL``
     - 0
     - W1
     - 0
     - Clear every event counter
   * - ``EVT_COUNTS``
     - ``COUNT``
     - 15:0
     - RW
     - 0
     - Counter of code n at 0x100 + 4n. Any write clears it.

Slice port control
~~~~~~~~~~~~~~~~~~

``SLICE_CTL`` has one byte per slice, slice s in bits [8s+7:8s]. A soft reset request and a force-clear are accepted only while slice s is neither live nor joining, and are ignored otherwise. A soft reset request stays pending, and ``SOFT_RESET`` reads 1, until the slice port reports that the reset took effect, which it does only once its memory manager has no transaction outstanding. If the slice's link controller never returns its responses, you hold that link controller in reset and write ``FORCE_CLEAR``. The slice port then drops its outstanding counts and pending AXI outputs and completes the soft reset at once. ``VOTE_OUT`` passes a software vote-out of slice s to membership, which applies it like any other vote-out.

Joins
~~~~~

A write to ``JOINING`` starts a join when ``MASK`` has exactly one bit set, for slice s, and all of these hold: the hub is enabled and not halted, slice s is neither live nor joining, no other slice is joining, and a soft reset of slice s (requested through ``SLICE_CTL``, completed by the slice port or by a force-clear) has completed since slice s was last live or joining. Any other write is ignored. A slice that leaves a join therefore needs a new soft reset before it can join again. A slice that has not been live or joining since the global reset also needs a completed soft reset.

``STARTED`` is set for the joining slice once every inbound op ahead of its writer's starting point has its B from every live slice. Copy memory to the joining slice only after that. ``MASK`` and ``STARTED`` clear when the slice becomes live or leaves the join. A joining slice that is dropped, by a memory timeout, a memory error or a failed join, is recorded like a vote-out (``EVT_VOTE_OUT`` with reason 2, 3 or 5), so it is counted, captured as the first error when ``FIRST_ERR_MASK`` selects ``EVT_VOTE_OUT``, and reported in the rings of the live slices.

Destination commands
~~~~~~~~~~~~~~~~~~~~

A write to ``DEST_CMD`` while ``BUSY`` is clear stores ``NODE``, ``PORT`` and ``RESET``, sets ``BUSY`` and passes the command to the destination table. ``BUSY`` clears when the table takes the command. A write while ``BUSY`` is set is ignored. A reset starts a new incarnation for the destination, marks it up and makes its next packet a sync packet. A rebind moves the destination to ``PORT`` for its later packets. Both fabric transmitters take a reset in the first cycle in which ``BUSY`` reads 0, and no packet of the old incarnation starts on a fabric port after that cycle (see *Destination down* in the interface specification). A command that follows a rebind is taken only once both transmitters have taken the rebind's notice, which waits behind a request in a transmitter's queue register, for example while that port's link holds ``tready`` low, so ``BUSY`` of the later command can stay set until that link moves or the link stall limit marks the port down.

Fabric port commands
~~~~~~~~~~~~~~~~~~~~

``PORT_CMD.DOWN`` shows which fabric ports a link stall has taken down. After you have repaired the link, write 1 to ``UP`` bit 8 + f to return port f to service. The write passes a single request to the transmitter of port f, which decides when the port is up again, so read ``DOWN`` to see the result. Writing 0, or writing the bit without its byte strobe, does nothing.

Interrupt ring and rendezvous block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interrupt ring lies at ``RING_BASE`` in the memory of every slice and holds ``RING_SIZE`` entries of 16 bytes. The base only needs 16-byte alignment, so the ring need not be aligned to its size. A write to ``RING_SIZE`` of a value that is not a power of two from 2 to 32,768 is ignored and the register keeps its previous value. The rendezvous block of 128 bytes lies at ``RDV_BASE``. Place both where no access window reaches, because the hub writes them like any inbound write. The producer and consumer indices start at zero after reset, and the placement cannot change while the hub is enabled, so the slices see one ring from enable to the next reset.

Hub events (a vote-out, a destination going down and an access table parity error) wait in a queue of eight entries while the ring has fewer than two free entries. An event that finds the queue full is lost. It is counted as ``EVT_RING_OVERFLOW``, and an overflow entry is written ahead of the queued events as soon as the ring has a free entry, so that software polls the event counters. The rendezvous-done entry has a place of its own outside that queue, so it is never lost. If the next round completes before it is written, the entry carries the newer sequence number. A destination that goes down gives one entry, however many packets fail with it, and gives another only after ``DEST_CMD`` has reset it. The information word of ``EVT_RING_OVERFLOW`` holds the number of ring entries produced so far, modulo 65,536.

Access table programming
~~~~~~~~~~~~~~~~~~~~~~~~

You program one window at a time through the staging registers. Write ``ACC_INDEX``, ``ACC_FLAGS``, ``ACC_BASE_LO``, ``ACC_BASE_HI`` and ``ACC_SIZE`` in any order, then write ``ACC_CMD.COMMIT``, and poll ``ACC_CMD.BUSY`` until it clears. The new window applies to packets accepted after the commit. To read an entry, write ``ACC_INDEX`` and ``ACC_CMD.READ``, wait for ``BUSY`` to clear, and read the staging registers, which now hold the entry, and ``ACC_CMD.PARITY_ERR``. A read-back that finds a parity error also reports ``EVT_ACC_PARITY`` with the window, and queues no hub event entry. Because read-back loads the staging registers, writing ``COMMIT`` straight after a read-back rewrites the entry with good parity, which is how you repair an entry after an access table parity error.

While ``BUSY`` is set, writes to ``ACC_INDEX``, the staging registers and the ``COMMIT`` and ``READ`` bits are ignored. If ``COMMIT`` and ``READ`` are written together, only the commit is done. To test the parity check, set ``INJECT_PARITY`` before a commit. That commit stores the entry with its parity inverted, and the bit clears.

Event counters and first-error capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit reports events to the register block, one per cycle per source, with an event code and a 24-bit information word. ``FIRST_ERR.SOURCE`` and ``HALT_CAUSE.SOURCE`` give the source number of the unit in the table below. The fatal bit is the unit's place in the self-check's information word (see `Halt`_), and the last column tells whether the unit logs its own fatal event for every fatal flag that it raises.

.. list-table::
   :header-rows: 1
   :widths: 10 40 15 35

   * - Source
     - Unit
     - Fatal bit
     - Own fatal event
   * - 0
     - slice port 0
     - 0
     - yes
   * - 1
     - slice port 1
     - 1
     - yes
   * - 2
     - slice port 2
     - 2
     - yes
   * - 3
     - voter
     - 3
     - no
   * - 4
     - membership
     - 4
     - no
   * - 5
     - self-check
     - none
     - none
   * - 6
     - shared buffer
     - 5
     - yes
   * - 7
     - access table
     - 6
     - no, it raises no fatal flag
   * - 8
     - acceptance
     - 7
     - no
   * - 9
     - receiver 0
     - 8
     - no
   * - 10
     - receiver 1
     - 9
     - no
   * - 11
     - transmitter 0
     - 10
     - no
   * - 12
     - transmitter 1
     - 11
     - no
   * - 13
     - destination table
     - 12
     - yes
   * - 14
     - replicator
     - 13
     - yes
   * - 15
     - rendezvous and interrupt unit
     - 15
     - yes
   * - 16
     - read comparator
     - 16
     - yes
   * - 17
     - register block (configuration parity)
     - 14
     - yes

The register block keeps one 16-bit counter per event code, which stops at 0xFFFF. Several sources can report the same code in one cycle, and each report is counted. You read a counter either in the block at 0x100 + 4n or by writing n to ``EVT_INDEX`` and reading ``EVT_COUNT``. A write to either location clears that counter, and ``EVT_CLEAR.ALL`` clears them all. A counter includes an event two cycles after the event was reported. A clear keeps the events reported in the cycle before the clear write completes and later, and discards those reported earlier.

.. list-table::
   :header-rows: 1
   :widths: 8 24 10 58

   * - Code
     - Event
     - Error
     - Meaning
   * - 1
     - ``EVT_CRC``
     - yes
     - Packet dropped for a CRC error
   * - 2
     - ``EVT_BAD_DST``
     - yes
     - Packet for another node dropped
   * - 3
     - ``EVT_MALFORMED``
     - yes
     - Packet dropped as malformed (a gap in ``tkeep`` or a bad header or layout)
   * - 4
     - ``EVT_DUPLICATE``
     - no
     - Duplicate acknowledged again
   * - 5
     - ``EVT_OUT_OF_WINDOW``
     - no
     - Sequence number out of window, dropped
   * - 6
     - ``EVT_NO_RESOURCE``
     - no
     - Dropped for lack of a hardware resource
   * - 7
     - ``EVT_RESYNC_SENT``
     - no
     - RESYNC sent
   * - 8
     - ``EVT_DENIED_SENT``
     - yes
     - DENIED sent
   * - 9
     - ``EVT_ACC_PARITY``
     - yes
     - Access table parity error
   * - 10
     - ``EVT_STALE_ACK``
     - no
     - Stale ACK dropped
   * - 11
     - ``EVT_RETRY``
     - no
     - Packet retried
   * - 12
     - ``EVT_FAILOVER``
     - yes
     - Destination moved to the other port
   * - 13
     - ``EVT_DEST_DOWN``
     - yes
     - Destination marked down
   * - 14
     - ``EVT_LINK_STALL``
     - yes
     - Transmit port marked down after a stall
   * - 15
     - ``EVT_VOTE_OUT``
     - yes
     - Slice voted out
   * - 16
     - ``EVT_MISCOMPARE``
     - yes
     - Slices disagreed
   * - 17
     - ``EVT_SKEW_TIMEOUT``
     - yes
     - Slice missed the skew limit
   * - 18
     - ``EVT_MEM_TIMEOUT``
     - yes
     - Slice memory timeout
   * - 19
     - ``EVT_MEM_ERROR``
     - yes
     - Slice memory error response
   * - 20
     - ``EVT_ECC_CORRECTED``
     - yes
     - Buffer ECC corrected
   * - 21
     - ``EVT_ECC_FATAL``
     - yes
     - Uncorrectable buffer ECC error (fatal)
   * - 22
     - ``EVT_PARITY_FATAL``
     - yes
     - Parity error in control state (fatal)
   * - 23
     - ``EVT_TWORAIL``
     - yes
     - Two-rail checker disagreement (fatal)
   * - 24
     - ``EVT_PIO_READ_FAIL``
     - yes
     - PIO read answered SLVERR
   * - 25
     - ``EVT_RX_DROP``
     - no
     - Receiver dropped a packet it could not place
   * - 26
     - ``EVT_RING_OVERFLOW``
     - yes
     - Interrupt ring entry dropped
   * - 27
     - ``EVT_HALT``
     - yes
     - Hub halted at the request of membership (fatal)

Codes 0 and 28 to 31 are never counted and their counters read zero. The Error column gives the reset value of ``FIRST_ERR_MASK``, and you can change which codes are errors by rewriting it.

The first event whose code has its bit set in ``FIRST_ERR_MASK`` is captured in ``FIRST_ERR`` and ``FIRST_ERR_INFO``, and stays there until you write 1 to ``FIRST_ERR.VALID``. If several sources report an error in the same cycle, the lowest-numbered source is captured. An error that arrives while ``VALID`` is set only sets ``MORE``. An error reported in the cycle before the clear write completes is captured after the clear.

The fatal codes (21, 22, 23 and 27) are also captured in ``HALT_CAUSE`` and ``HALT_INFO`` whatever ``FIRST_ERR_MASK`` holds. That capture is cleared only by reset. After a halt they hold the report of the halt, which `Halt`_ describes. The same event is captured in ``FIRST_ERR`` and ``FIRST_ERR_INFO`` when ``FIRST_ERR_MASK`` selects its code and no earlier error is held there.

Configuration parity
~~~~~~~~~~~~~~~~~~~~

The registers in the table below each store a parity bit, which is checked every cycle. A mismatch is reported to self-check as a fatal error, which halts the hub and sets ``HALT_CAUSE.CFG_PARITY``. The register block also logs ``EVT_PARITY_FATAL`` from source 17 when a register starts to fail. Its information word has bit n set for each register with mask bit n that fails its check in that cycle, so after a single parity error ``HALT_INFO`` holds the bit of that register. Rewriting the register clears the mismatch, but the halt stays until reset. To test the check, set ``TEST.CFG_PARITY_INJECT``. The next accepted write to one of these registers stores the wrong parity, and the bit clears.

.. list-table::
   :header-rows: 1
   :widths: 15 35 15 35

   * - Mask bit
     - Register
     - Mask bit
     - Register
   * - 0
     - ``CTRL``
     - 8
     - ``RETRY_LIMITS``
   * - 1
     - ``NODE_ID``
     - 9
     - ``LINK_STALL_LIMIT``
   * - 2
     - ``INC_BASE``
     - 10
     - ``FIRST_ERR_MASK``
   * - 3
     - ``SKEW_LIMIT``
     - 11
     - ``RING_BASE_LO``
   * - 4
     - ``MEM_READ_TIMEOUT``
     - 12
     - ``RING_BASE_HI``
   * - 5
     - ``MEM_WRITE_TIMEOUT``
     - 13
     - ``RING_SIZE``
   * - 6
     - ``PIO_READ_TIMEOUT``
     - 14
     - ``RDV_BASE_LO``
   * - 7
     - ``ACK_TIMEOUT``
     - 15
     - ``RDV_BASE_HI``

Slice-visible registers
~~~~~~~~~~~~~~~~~~~~~~~

A slice reaches these registers through PIO in the local region (address bits [47:46] zero), at the 12-bit offset in address bits [11:0]. Each register is 64 bits wide at an offset that is a multiple of eight. Offset bits [2:0] and the strobes select the bytes, a read returns the whole register, and a write changes only the strobed bytes. Because every access is a voted PIO operation, a write stores the majority copy of the data.

.. list-table::
   :header-rows: 1
   :widths: 14 18 10 10 48

   * - Offset
     - Register
     - Bits
     - Access
     - Meaning
   * - 0x000
     - ``HUB_ID``
     - 31:0
     - RO
     - Same value as the APB ``ID`` register
   * -
     -
     - 39:32
     - RO
     - ``NODE_ID``
   * -
     -
     - 50:48
     - RO
     - Live mask
   * - 0x008
     - ``SCRATCH``
     - 63:0
     - RW
     - Scratch register, reset to zero
   * - 0x010
     - ``JOIN``
     - 63:0
     - WO
     - Join commit (live slices) and join marker (joining slice). Reads return zero
   * - 0x018
     - ``RING_CONSUMER``
     - 15:0
     - RW
     - Interrupt ring consumer index, reset to zero
   * - 0x020
     - ``RING_PRODUCER``
     - 15:0
     - RO
     - Interrupt ring producer index, reset to zero
   * - 0x100 to 0x118
     - ``RENDEZVOUS``
     - 63:0
     - WO
     - Words 0 to 3 of this slice's proposal, each slice's data to its own register. Reads return zero
   * - 0x120 to 0x1F8
     - ``RENDEZVOUS``
     - 63:0
     - reserved
     - Read zero, writes ignored

A voted write to ``JOIN`` by the live slices commits the join of the joining slice, and the joining slice's own write to ``JOIN`` is its marker. The written data is ignored. A commit while no slice is joining has no effect. A write to ``HUB_ID``, to ``RING_PRODUCER`` or to an offset in the local region that is not listed above changes nothing. Its response, and that of a read of an unlisted offset, are given in `Hub registers for slices`_.

``RING_PRODUCER`` counts the ring entries that the hub has placed in the inbound order. A write to ``RING_CONSUMER`` that would move the consumer index past the producer index is ignored. Because writes are posted, the slices see ``OKAY`` on its B as on any valid write, so read ``RING_CONSUMER`` back if you need to know that the write took effect.

A write to word 3 of ``RENDEZVOUS`` (offset 0x118) completes the round, and the hub then writes the block and a rendezvous-done entry. A rendezvous write that executes before the hub has queued the previous round's block waits until it has, because the block is read from the registers that the write would change. Later operations wait behind it. The wait ends without software action, since queuing the block depends only on the replicator.
