Register map
============

Software reaches the registers through the APB4 port. Every register is 32 bits wide at a
word-aligned byte address. A global block at 0x0000 holds identification, build readback, the
ECAM window, the count of host requests answered for a decode error, and the DMA and MSI windows
of device requests. Each root port ``p`` has a block at ``0x1000 + 0x100 * p`` with its settings,
gauges, event counters and traffic counters, the peer-to-peer router has a block at ``0x2000``
and each port an error and containment block at ``0x3000 + 0x100 * p``. The C header
``sw/include/tcl_rc_regs.h`` gives the same offsets, shifts, masks and non-zero reset values.

An access completes with zero wait states, because PREADY is high in the access phase. A read
returns the register's value in the setup phase of the access. The
exception is an access that starts while the block is in reset or just after it, which waits
with PREADY low until the register block is out of reset and then completes normally. An access to
an address that holds no register, including a port block beyond the build's port count and
any address with bits 1:0 not zero, completes with PSLVERR, reads zero and changes nothing.
Writes honor PSTRB byte by byte. Writes to read-only registers are ignored without an error.
Bits that the tables below do not list read as zero, except where a fixed value is given.
PPROT is ignored.

Access types used below:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Type
     - Meaning
   * - RO
     - Read only. Writes are ignored.
   * - RW
     - Read and write.
   * - RC
     - A 32-bit event counter. Any write to it clears it, whatever the data and strobes. It
       saturates at 0xFFFF_FFFF. An event in the same cycle as the clearing write is counted
       after the clear, so the counter then reads 1.
   * - W1C
     - Writing 1 to a bit clears it, writing 0 leaves it. An event in the same cycle as the
       clearing write sets the bit again.
   * - W1S
     - Writing 1 to a bit sets it or starts its action, writing 0 has no effect.

Global block
------------

.. list-table::
   :header-rows: 1
   :widths: 12 20 12 10 14 32

   * - Offset
     - Register
     - Bits
     - Type
     - Reset
     - Field
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0x5443_5243
     - Identification, the ASCII characters "TCRC"
   * - 0x004
     - ``BUILD0``
     - 7:0
     - RO
     - build
     - ``PORTS``, number of root ports (1 to 8)
   * -
     -
     - 31:16
     - RO
     - build
     - ``DATA_BITS``, data path width (256 or 512)
   * - 0x008
     - ``BUILD1``
     - 15:0
     - RO
     - build
     - ``TAGS``, tags per port (32 to 1024)
   * -
     -
     - 31:16
     - RO
     - build
     - ``BUFFER_KIB``, reassembly buffer per port in KiB (8 to 256)
   * - 0x00C
     - ``BUILD2``
     - 7:0
     - RO
     - build
     - ``AXI_ID_BITS``, ID width of the host slave (4 to 12)
   * -
     -
     - 15:8
     - RO
     - build
     - ``DMA_SLOTS``, DMA slots per port
   * - 0x010
     - ``ECAM_CTRL``
     - 0
     - RW
     - 0
     - ``ENABLE``, the ECAM window decodes
   * - 0x014
     - ``ECAM_BASE_LO``
     - 31:28
     - RW
     - 0
     - Base address bits 31:28. Bits 27:0 read as zero, because the window is 256 MiB.
   * - 0x018
     - ``ECAM_BASE_HI``
     - 31:0
     - RW
     - 0
     - Base address bits 63:32
   * - 0x020
     - ``DECODE_ERRORS``
     - 31:0
     - RC
     - 0
     - Host reads and writes answered by the front end with DECERR or SLVERR for a decode
       error (not those to a contained port)
   * - 0x040
     - ``DMA_CTRL``
     - 0
     - RW
     - 1
     - ``DMA_ENABLE``, device memory requests in the DMA window reach host memory
   * -
     -
     - 1
     - RW
     - 0
     - ``MSI_ENABLE``, memory writes in the MSI window become ``IRQ_MSI`` records
   * -
     -
     - 2
     - RW
     - 0
     - ``WRITE_ORDER``, a device write waits for the B responses of its port's earlier writes
       when they lie in another interleave granule (see Ordered writes)
   * -
     -
     - 11:8
     - RW
     - 4
     - ``GRANULE``, the interleave granule of host memory for ``WRITE_ORDER``, 256 bytes
       shifted left by the field (4 KiB at reset, up to 8 MiB)
   * - 0x044
     - ``DMA_BASE_LO``
     - 31:12
     - RW
     - 0
     - DMA window base, address bits 31:12. Bits 11:0 read as zero.
   * - 0x048
     - ``DMA_BASE_HI``
     - 31:0
     - RW
     - 0
     - DMA window base, address bits 63:32
   * - 0x04C
     - ``DMA_LIMIT_LO``
     - 31:12
     - RW
     - 0xFFFFF
     - DMA window inclusive limit, address bits 31:12. Bits 11:0 read as 0xFFF.
   * - 0x050
     - ``DMA_LIMIT_HI``
     - 31:0
     - RW
     - 0xFFFF_FFFF
     - DMA window limit, address bits 63:32
   * - 0x054 to 0x060
     - ``MSI_BASE_LO`` to ``MSI_LIMIT_HI``
     -
     - RW
     - 0
     - MSI window, laid out as the DMA window. ``MSI_LIMIT_LO`` bits 11:0 read as 0xFFF

At reset the DMA window covers all of memory and the MSI window is off.

With the default build ``BUILD0`` reads 0x0200_0004, ``BUILD1`` reads 0x0040_0100 and
``BUILD2`` reads 0x0000_2008.

Port block
----------

Offsets are from the port's base, ``0x1000 + 0x100 * p``. The settings drive the port and the
host front end directly.

.. list-table::
   :header-rows: 1
   :widths: 12 20 12 10 14 32

   * - Offset
     - Register
     - Bits
     - Type
     - Reset
     - Field
   * - 0x00
     - ``WIN0_BASE_LO``
     - 31:12
     - RW
     - 0
     - Window 0 base, address bits 31:12. Bits 11:0 read as zero.
   * - 0x04
     - ``WIN0_BASE_HI``
     - 31:0
     - RW
     - 0
     - Window 0 base, address bits 63:32
   * - 0x08
     - ``WIN0_LIMIT_LO``
     - 31:12
     - RW
     - 0
     - Window 0 inclusive limit, address bits 31:12. Bits 11:0 read as 0xFFF.
   * - 0x0C
     - ``WIN0_LIMIT_HI``
     - 31:0
     - RW
     - 0
     - Window 0 limit, address bits 63:32
   * - 0x10 to 0x1C
     - ``WIN1_BASE_LO`` to ``WIN1_LIMIT_HI``
     -
     - RW
     -
     - Window 1, laid out as window 0
   * - 0x20
     - ``CTRL``
     - 0
     - RW
     - 0
     - ``WIN0_EN``, window 0 decodes
   * -
     -
     - 1
     - RW
     - 0
     - ``WIN1_EN``, window 1 decodes
   * -
     -
     - 2
     - RW
     - 0
     - ``RCB_128``, Read Completion Boundary 128 bytes (else 64)
   * -
     -
     - 3
     - RW
     - 0
     - ``TEN_BIT_TAGS``, tags from 256 up may be used
   * -
     -
     - 4
     - RW
     - 0
     - ``ERROR_ALL_ONES``, error beats return OKAY with all-ones data (else SLVERR)
   * -
     -
     - 5
     - RW
     - 0
     - ``CRS_VISIBLE``, CRS software visibility for configuration reads
   * -
     -
     - 10:8
     - RW
     - 2
     - ``MRRS``, Max Read Request Size ``128 << MRRS`` bytes
   * -
     -
     - 14:12
     - RW
     - 0
     - ``MPS``, Max Payload Size ``128 << MPS`` bytes
   * - 0x24
     - ``REQUESTER_ID``
     - 15:0
     - RW
     - ``p << 3``
     - Requester ID of the port's requests (bus 0, device ``p``, function 0 at reset)
   * - 0x28
     - ``BUS``
     - 7:0
     - RW
     - 0
     - ``SECONDARY``, secondary bus number
   * -
     -
     - 15:8
     - RW
     - 0
     - ``SUBORDINATE``, subordinate bus number
   * - 0x2C
     - ``TAG_LIMIT``
     - 10:0
     - RW
     - 0
     - Most tags not free at once, quarantined tags included, 0 meaning the build's tag count
   * - 0x30
     - ``TIMEOUT``
     - 15:0
     - RW
     - 5000
     - ``TICKS``, completion timeout in wheel ticks
   * - 0x34
     - ``PRESCALER``
     - 23:0
     - RW
     - 5330
     - ``CYCLES``, clock cycles per wheel tick
   * - 0x38
     - ``CRS_RETRY``
     - 15:0
     - RW
     - 100
     - ``DELAY``, wheel ticks before a configuration request is re-issued after CRS
   * -
     -
     - 23:16
     - RW
     - 8
     - ``LIMIT``, re-issues before the request ends as for UR
   * - 0x40
     - ``STATUS``
     - 0
     - RO
     - input
     - ``LINK_UP``, the data link layer reports link up
   * -
     -
     - 1
     - RO
     - 0
     - ``CONTAINED``, the port is flushing or contained
   * - 0x44
     - ``CELLS``
     - 12:0
     - RO
     - all cells
     - ``FREE``, reassembly cells on the free lists or never used
   * -
     -
     - 28:16
     - RO
     - 0
     - ``RESERVED``, cells reserved by issued reads
   * - 0x48
     - ``TAGS_OUT``
     - 10:0
     - RO
     - 0
     - Tags not back on a free list, quarantined tags included
   * - 0x50
     - ``ORDER_WEIGHT``
     - 3:0
     - RW
     - 1
     - ``HOST``, weight of the host source of each class at the port's egress
   * -
     -
     - 11:8
     - RW
     - 1
     - ``PEER``, weight of the peer source of each class at the port's egress
   * - 0x60
     - ``DMA_WEIGHT``
     - 3:0
     - RW
     - 1
     - Bursts the port may send on the DMA master per round when other ports wait, 0 counting
       as 1
   * - 0x80 to 0xB0
     - event counters
     - 31:0
     - RC
     - 0
     - One counter per event, in the order of the table below
   * - 0xC0 to 0xF4
     - traffic counters
     - 31:0
     - RC
     - 0
     - One counter per class, direction and quantity, in the order of the traffic table

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Offset
     - Counter
     - Counts
   * - 0x80
     - ``TIMEOUT``
     - Reads failed by the completion timeout, host reads of the port and peer reads of the
       devices below it
   * - 0x84
     - ``UNEXPECTED_CPL``
     - Completions dropped because no waiting tag matches them, and completions for another
       requester ID that the peer router drops because no peer read entry matches them
   * - 0x88
     - ``MALFORMED_CPL``
     - Received TLPs that break a header or length rule, and completions whose status the
       request does not allow
   * - 0x8C
     - ``BYTE_COUNT_ERROR``
     - Byte Count mismatches
   * - 0x90
     - ``LOWER_ADDR_ERROR``
     - Lower Address mismatches
   * - 0x94
     - ``RCB_ERROR``
     - Non-final completions that do not end on an RCB boundary
   * - 0x98
     - ``PAYLOAD_ERROR``
     - Completions whose payload exceeds the bytes still expected
   * - 0x9C
     - ``POISONED_CPL``
     - Completions with EP set
   * - 0xA0
     - ``UR_CPL``
     - Completions with UR status
   * - 0xA4
     - ``CA_CPL``
     - Completions with CA status
   * - 0xA8
     - ``CRS_CPL``
     - Completions with CRS status to a configuration request (a CRS to a memory read counts
       in ``MALFORMED_CPL``)
   * - 0xAC
     - ``RX_OVERFLOW``
     - Received TLPs beyond the advertised credits
   * - 0xB0
     - ``DECODE_ERROR``
     - Received requests and messages that no unit takes: requests the block does not support
       and requests outside the DMA window

The traffic counters follow the port's transmit and receive streams and its write engine.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Offset
     - Counter
     - Counts
   * - 0xC0
     - ``TX_POSTED_TLPS``
     - Posted TLPs sent (memory writes and messages)
   * - 0xC4
     - ``TX_NONPOSTED_TLPS``
     - Non-posted TLPs sent (reads, configuration and I/O requests)
   * - 0xC8
     - ``TX_COMPLETION_TLPS``
     - Completions sent
   * - 0xCC
     - ``RX_POSTED_TLPS``
     - Posted TLPs received
   * - 0xD0
     - ``RX_NONPOSTED_TLPS``
     - Non-posted TLPs received
   * - 0xD4
     - ``RX_COMPLETION_TLPS``
     - Completions received
   * - 0xD8
     - ``TX_POSTED_BYTES``
     - Payload bytes of the posted TLPs sent
   * - 0xDC
     - ``TX_NONPOSTED_BYTES``
     - Payload bytes of the non-posted TLPs sent
   * - 0xE0
     - ``TX_COMPLETION_BYTES``
     - Payload bytes of the completions sent
   * - 0xE4
     - ``RX_POSTED_BYTES``
     - Payload bytes of the posted TLPs received
   * - 0xE8
     - ``RX_NONPOSTED_BYTES``
     - Payload bytes of the non-posted TLPs received
   * - 0xEC
     - ``RX_COMPLETION_BYTES``
     - Payload bytes of the completions received
   * - 0xF0
     - ``WRITE_BURSTS``
     - Host write bursts (AW) the port's write engine accepted, memory and configuration
       writes alike
   * - 0xF4
     - ``WRITE_RESPONSES``
     - B responses the port's write engine returned to the front end

A TLP is counted when its eop beat is transferred, in the class that the Fmt and Type of its
header give. Memory writes and messages are posted, Cpl, CplD, CplLk and CplDLk are
completions, and every other request is non-posted. The class of a TLP with a prefix is not
specified. The byte counters add the payload size
that Length gives, four bytes per DW with a Length of 0 meaning 1024 DWs, and nothing for a
TLP without data. Byte enables are not looked at, so a one-DW MWr counts 4 bytes whatever its
First BE. For example, a 256-byte read split at a 64-byte RCB adds 1 to ``TX_NONPOSTED_TLPS``,
4 to ``RX_COMPLETION_TLPS`` and 256 to ``RX_COMPLETION_BYTES``.

The receive counters count every TLP the port accepts on its receive stream, including TLPs that
are later dropped as malformed, unexpected or late. A transmitted TLP that containment cuts
before its eop beat is not counted. A TLP, a burst or a response shows in its counters two
cycles after its handshake. At the full link rate a byte counter saturates after about 136 ms
(4 GiB at 31.5 GB/s), so software that keeps totals reads and clears them more often.

An event is counted once per unit and cycle in which it occurs. Where the receive side (the
parser, or the peer router for completions of other requester IDs and for peer read timeouts)
and the reassembly engine report the same kind of event in one cycle (a malformed or an
unexpected completion, or a timeout), the counter goes up by two. In the same way a request
that the parser drops and an unsupported request of the inbound engine in one cycle add two to
``DECODE_ERROR``.

The register block registers the event pulses of the ports before it counts them, because some
of them arrive late in the cycle from the peer router. An event therefore shows in its counter
two cycles after its pulse reaches the block, and the RC rule applies to the cycle after the
pulse. A clearing write in the cycle after the pulse leaves the counter at 1, and a write in the
cycle of the pulse is followed by the count, so it also reads 1.

Port error and containment block
--------------------------------

Each root port ``p`` has a second block at ``0x3000 + 0x100 * p`` that holds its error records
and its containment control. The block sits inside the port, behind a register sub-bus, and is
described here with the rest of the map. An offset that holds no register completes with
PSLVERR.

Every error the port detects is one of the kinds below. A kind has a status bit, a mask bit, a
severity and a counter. The counter counts every occurrence, masked or not, and occurrences
of two units in one cycle count two. Unsupported requests of both lanes of the inbound engine
in one cycle count once, in ``ERR_COUNT`` and in ``DECODE_ERROR``. An unmasked occurrence sets the status bit, and the first
unmasked occurrence after ``ERR_FIRST`` was cleared is logged with its TLP header. An unmasked
occurrence of fatal severity starts containment. The severity of the three message kinds is only
reported in their ``IRQ_EVENT`` records, because messages start containment through
``CONTAIN_CTRL`` instead. A masked kind is only counted, so it starts nothing.

.. list-table::
   :header-rows: 1
   :widths: 8 28 14 50

   * - Kind
     - Name
     - Severity at reset
     - Occurrence
   * - 0
     - ``MALFORMED_TLP``
     - non-fatal
     - A received TLP breaks a header, length, type, 4 KB, MPS or byte-enable rule
   * - 1
     - ``UNEXPECTED_CPL``
     - non-fatal
     - A completion meets no waiting tag or peer entry
   * - 2
     - ``POISONED_CPL``
     - non-fatal
     - A completion with EP set
   * - 3
     - ``POISONED_REQ``
     - non-fatal
     - A request with EP set
   * - 4
     - ``UR_CPL``
     - non-fatal
     - A completion with UR status
   * - 5
     - ``CA_CPL``
     - non-fatal
     - A completion with CA status
   * - 6
     - ``CRS_CPL``
     - non-fatal
     - A completion with CRS status where the request does not allow it (a CRS to a
       configuration read is not an error)
   * - 7
     - ``TIMEOUT``
     - non-fatal
     - A completion timeout, of a host read or of a peer read from a device below the port
   * - 8
     - ``CPL_MISMATCH``
     - non-fatal
     - A Byte Count, Lower Address, RCB or payload check fails
   * - 9
     - ``RX_OVERFLOW``
     - fatal
     - A received TLP beyond the advertised credits
   * - 10
     - ``CREDIT_STALL``
     - fatal
     - A queue head waits for credits longer than ``CREDIT_STALL``
   * - 11
     - ``DMA_AXI_ERROR``
     - non-fatal
     - SLVERR or DECERR on the DMA master for this port
   * - 12
     - ``LINK_DOWN``
     - fatal
     - ``link_up_i`` falls while the port is running
   * - 13
     - ``UNSUPPORTED_REQ``
     - non-fatal
     - A received request the block does not support, or outside every window
   * - 14
     - ``MSG_ERR_COR``
     - correctable
     - An ERR_COR message
   * - 15
     - ``MSG_ERR_NONFATAL``
     - non-fatal
     - An ERR_NONFATAL message
   * - 16
     - ``MSG_ERR_FATAL``
     - fatal
     - An ERR_FATAL message

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 10 12 34

   * - Offset
     - Register
     - Bits
     - Type
     - Reset
     - Field
   * - 0x00
     - ``ERR_STATUS``
     - 16:0
     - W1C
     - 0
     - One bit per kind, set by an unmasked occurrence
   * - 0x04
     - ``ERR_MASK``
     - 16:0
     - RW
     - 0
     - One bit per kind; a masked kind is only counted
   * - 0x08
     - ``ERR_SEVERITY0``
     - 31:0
     - RW
     - 0x4669_5555
     - Two bits per kind for kinds 0 to 15 (0 correctable, 1 non-fatal, 2 and 3 fatal)
   * - 0x0C
     - ``ERR_SEVERITY1``
     - 1:0
     - RW
     - 2
     - Two bits for kind 16
   * - 0x10
     - ``ERR_FIRST``
     - 4:0
     - RO
     - 0
     - ``KIND`` of the occurrence logged last. It and the header keep their values when
       ``VALID`` is cleared, until the next occurrence is logged
   * -
     -
     - 31
     - W1C
     - 0
     - ``VALID``, a header is logged. Clearing it re-arms the log
   * - 0x14 to 0x20
     - ``ERR_HEADER0`` to ``ERR_HEADER3``
     - 31:0
     - RO
     - 0
     - Header DWs 0 to 3 of the logged TLP, zero where the kind has no TLP
   * - 0x24
     - ``ERR_IRQ_ENABLE``
     - 16:0
     - RW
     - 0
     - One bit per kind; an unmasked occurrence sends an ``IRQ_EVENT`` record
   * - 0x30
     - ``CONTAIN_CTRL``
     - 0
     - W1S
     - 0
     - ``TRIGGER``, writing 1 starts containment. Reads 0
   * -
     -
     - 1
     - W1S
     - 0
     - ``RELEASE``, writing 1 while the port is flushing or contained requests release. It
       takes effect once the flush is done, the queues are empty, the write engine is idle and
       the port has no DMA transaction outstanding, and reads 1 until then. A write while
       running is ignored
   * -
     -
     - 2
     - RW
     - 1
     - ``FATAL_MSG``, an ERR_FATAL message starts containment
   * -
     -
     - 3
     - RW
     - 0
     - ``NONFATAL_MSG``, an ERR_NONFATAL message starts containment
   * -
     -
     - 4
     - RW
     - 0
     - ``STATE_IRQ``, a change of ``STATE`` sends an ``IRQ_EVENT`` record
   * - 0x34
     - ``CONTAIN_STATUS``
     - 1:0
     - RO
     - 0
     - ``STATE``: 0 running, 1 flushing, 2 contained
   * - 0x38
     - ``CREDIT_STALL``
     - 23:0
     - RW
     - 0x10_0000
     - Cycles a queue head may wait for credits before ``CREDIT_STALL`` is raised, 0 turns
       the check off
   * - 0x3C
     - ``CONTAIN_COUNT``
     - 31:0
     - RC
     - 0
     - Times the port entered containment
   * - 0x40
     - ``LATE_DROPPED``
     - 31:0
     - RC
     - 0
     - TLPs received and dropped while the port was flushing or contained
   * - 0x80 + 4k
     - ``ERR_COUNT[k]``
     - 31:0
     - RC
     - 0
     - Occurrences of kind ``k``, saturating

Each unit of the port reports its errors as one report per cycle, with a bit for every kind and
the header of the TLP at fault. The units below report in this order, and when several unmasked
occurrences arrive in one cycle the one logged is from the first unit in the table, and of that
unit's occurrences the lowest kind.

.. list-table::
   :header-rows: 1
   :widths: 6 30 24 40

   * - Order
     - Unit
     - Kinds
     - Header logged
   * - 0
     - Receive parser
     - 0, 3, 13
     - The received header
   * - 1
     - Reassembly engine
     - 0, 1, 2, 4, 5, 6, 7, 8
     - Rebuilt from the decoded completion, so LN, TH, TD, AT and reserved bits read as zero.
       Zero for a timeout
   * - 2
     - Credit manager
     - 9
     - The received header
   * - 3
     - Ordering queues
     - 10
     - Zero
   * - 4
     - Inbound engine
     - 13, 14, 15, 16
     - The received header
   * - 5, 6
     - Inbound engine, for the write and the read responses of the DMA master
     - 11
     - Zero
   * - 7
     - Containment
     - 12
     - Zero
   * - 8
     - Peer-to-peer router
     - 1, 7
     - The received header of an unexpected completion. Zero for the timeout of a peer read

The reassembly engine reports a completion whose status the request does not allow as
``CRS_CPL`` when the status is CRS, and as ``MALFORMED_TLP`` otherwise. A Byte Count, Lower
Address, RCB or payload mismatch is one ``CPL_MISMATCH`` occurrence. An occurrence reaches the
status bit, the log and the containment trigger two cycles after the unit reports it, and its
counter one cycle later. A W1C or RC write in the cycle the occurrence arrives there is applied
first, so the occurrence is kept. ``LINK_DOWN`` occurs when ``link_up_i`` falls while
``STATE`` is running, so a link taken down by containment is not an error.

An unmasked occurrence of a kind whose ``ERR_IRQ_ENABLE`` bit is set makes one ``IRQ_EVENT``
record of that kind pending. Further occurrences of the kind while its record waits for the
record stream share that record, so no occurrence is lost and none is queued twice. With
``STATE_IRQ`` set, a change of ``STATE`` makes one containment record pending, and further
changes while it waits share it. Pending records of the port leave round-robin.

A record leaves when it is offered on the record stream (see Messages and interrupts in the
interface specification). It carries ``STATE``, or its kind's severity bits, as they are in the
cycle before it is offered, and then stays unchanged until it is taken. For example, a port
that is triggered while another record holds the stream and reaches contained before the
stream frees sends one containment record, with state 2. Triggered with the stream free, it
sends two, with states 1 and 2, because the first is offered at once.

.. list-table:: Data of an ``IRQ_EVENT`` record
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Meaning
   * - 4:0
     - Error kind, for an error record
   * - 9:8
     - The kind's two ``ERR_SEVERITY`` bits when the record left, for an error record, so 2
       and 3 both mean fatal
   * - 16
     - 1 for a containment record, 0 for an error record
   * - 1:0
     - ``STATE`` when the record left, for a containment record

Peer-to-peer block
------------------

The peer-to-peer router keeps its settings in a block of its own at ``0x2000``, behind a
register sub-bus. The router registers its answer at the end of the setup phase, and the
register block returns it in the access phase, so these accesses also complete with zero wait
states. Offsets below are from the block's base, and an offset that holds no register,
including a word for a port beyond the build's port count, completes with PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 14 18 10 8 12 38

   * - Offset
     - Register
     - Bits
     - Type
     - Reset
     - Field
   * - 0x00 + 4 * s
     - ``PEER_ENABLE`` of source port ``s``
     - ``PORTS``-1:0
     - RW
     - 0
     - Bit ``t`` lets devices below port ``s`` reach the windows of port ``t``. Bit ``s`` reads
       as zero and cannot be set.
   * - 0x20 + 4 * e
     - ``PEER_WEIGHT`` of egress port ``e``
     - 4 * ``PORTS``-1:0
     - RW
     - 1 in every field
     - Bits ``4 * s + 3`` to ``4 * s`` are the weight of source port ``s`` at port ``e``, in
       TLPs per round of each class. A weight of 0 counts as 1.

For example, writing 0x0000_000A to ``PEER_ENABLE`` of port 0 lets devices below port 0 reach
ports 1 and 3, and writing 0x0000_0710 to ``PEER_WEIGHT`` of port 0 gives sources 1 and 2 the
weights 1 and 7 there. A change applies to requests decoded and TLPs picked after the access.

Field rules
-----------

Windows have a 4 KiB grid: the base is aligned down and the limit reaches the end of its 4 KiB
page. Because an AXI burst never crosses 4 KiB, a burst that starts in a window lies in it
whole. A window decodes only while its enable bit is set. For example, a window programmed with
base 0x0000_0008_0000_0000 and limit 0x0000_0008_0FFF_F000 covers 256 MiB, and
``WIN0_LIMIT_LO`` reads back 0x0FFF_FFFF.

``MRRS`` codes above 5 (4096 bytes) and ``MPS`` codes above 2 (512 bytes) are not stored: a
write of a larger code stores the largest legal code. ``TAG_LIMIT`` values above the build's
tag count act as the tag count. The limit is not applied while the port is flushing or
contained.

A port claims the ECAM buses from ``SECONDARY`` to ``SUBORDINATE``. A port whose secondary bus
is 0 claims no bus, because bus 0 is the root bus, so at reset no port claims any bus.

The wheel tick is ``max(PRESCALER, 2 * tags)`` cycles. At reset a tick is 5330 cycles (10 us
at 533 MHz) and the timeout is 5000 ticks (50 ms).

A ``PRESCALER`` write also applies to the tick in progress. From the cycle after the access the
wheel holds that tick against the new length, so a shorter tick runs on until it reaches the
new length, and a tick that has already reached it ends at once. The wheel decides the end of a
tick a cycle ahead, so the exact rule is this: counting the first cycle of a tick as 1, the tick
ends in the first of its cycles whose number is at least the length in force two cycles
earlier. For example, if the reset value is in force and 64 is written in cycle 1000 of a tick,
that tick ends in its cycle 1003 and the next tick is 64 cycles long. If 5330 is written in
cycle 20 of a 64-cycle tick, that tick lasts 5330 cycles. A tick therefore never lasts less
than the shorter or more than the longer of the two lengths, and repeated writes cannot hold
it off.

``MPS`` is read by a port's write engine when it accepts an AW. It also sets the largest device
write a port accepts and the size of its completions to device reads. Software changes it and
the DMA and MSI windows only while no device request is in flight, because a request already
queued may see either value.

``ORDER_WEIGHT`` sets the weighted round-robin between the host and the peer source within each
class of the port's ordering queues (see Arbitration under Outbound ordering). A source of
weight w sends up to w TLPs of a class per round, and a weight of 0 acts as 1. A changed weight
applies from the next round of the merge. In the same way a changed ``DMA_WEIGHT`` applies from
the next round of the DMA master's arbiter.

Every other settings write takes effect in the cycle after the APB access completes. Software
changes a window, the bus range, the ECAM window or ``REQUESTER_ID`` only while no read or write
is in flight to the ports concerned, because requests already inside the front end's decode
pipeline may see either value.
