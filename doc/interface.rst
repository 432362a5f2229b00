==========================
Tincal-RC interface
==========================

Tincal-RC is the transaction layer of a PCIe root complex with up to eight root ports. Host
agents reach the devices through one AXI4 slave, devices reach host memory through one AXI4
master, and software programs the block over APB4. Each root port has a TLP stream toward its
data link layer, with the TLP header carried beside the data, and a credit exchange. Interrupts
and error messages leave as records on a separate stream. The block runs on one clock.

Build parameters
================

One configuration struct (``tcl_cfg_t``) sets the build. Each legal value below is tested.

.. list-table::
   :header-rows: 1
   :widths: 30 25 15

   * - Parameter (field)
     - Legal values
     - Default
   * - Root ports (``ports``)
     - 1 to 8
     - 4
   * - Data width (``data_bits``)
     - 256 or 512 bits
     - 512
   * - Tags per port (``tags``)
     - 32 to 1024, power of two
     - 256
   * - Reassembly buffer per port (``buffer_kib``)
     - 8 to 256 KiB, power of two
     - 64 KiB
   * - Host AXI ID width (``axi_id_bits``)
     - 4 to 12 bits
     - 8
   * - DMA slots per port (``dma_slots``)
     - 4 to 64, power of two
     - 32
   * - Largest MPS (``max_payload_bytes``)
     - 512 bytes
     - 512
   * - Largest MRRS (``max_read_request_bytes``)
     - 4096 bytes
     - 4096

The reassembly buffer is made of 64-byte cells, so the default build has 1024 cells per port.
RCB (64 or 128 bytes), MPS (128 to 512 bytes), MRRS (128 to 4096 bytes), the completion
timeout and the tag limit are run-time register fields of each port.

Signal conventions
==================

Every valid/ready pair follows the AXI rules. A source never waits for ready before asserting
valid, and it holds valid and the payload stable until the beat is taken. A beat is
transferred in a cycle where both valid and ready are high.

Ports
=====

Clock and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Signal
     - Dir
     - Meaning
   * - ``clk_i``
     - in
     - The only clock, 533 MHz in the reference flow
   * - ``rst_ni``
     - in
     - Active-low reset, may be asserted and released at any time, synchronized inside

Host slave (AXI4)
-----------------

The host slave takes reads and writes from the cores and hub agents. Data is
``data_bits`` wide and addresses are 64 bits. The signals not listed (lock, cache, prot, QoS,
region) are absent, and the block behaves as if they were at their AXI defaults. AR carries one
user bit that turns the read into a flush read.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Dir
     - Meaning
   * - ``s_axi_arid``, ``s_axi_araddr``, ``s_axi_arlen``, ``s_axi_arsize``, ``s_axi_arburst``
     - in
     - Read address channel, AXI4 meaning
   * - ``s_axi_aruser[0]``
     - in
     - Flush read (see Flush reads)
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - Read address handshake
   * - ``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``, ``s_axi_rlast``
     - out
     - Read data channel
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - Read data handshake
   * - ``s_axi_awid``, ``s_axi_awaddr``, ``s_axi_awlen``, ``s_axi_awsize``, ``s_axi_awburst``,
       ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - Write address channel
   * - ``s_axi_wdata``, ``s_axi_wstrb``, ``s_axi_wlast``, ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - Write data channel
   * - ``s_axi_bid``, ``s_axi_bresp``, ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - Write response channel

The host must keep to AXI4. ARSIZE is never larger than the bus, the reserved burst type is
never used, a WRAP burst has 2, 4, 8 or 16 beats and an address aligned to its beat size, and a
flush read has ARLEN 0. Assertions in the RTL check these rules in simulation. Until the write
path is built, ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_bvalid`` stay low.

DMA master (AXI4)
-----------------

The DMA master carries device reads and writes of host memory. It has the same widths as the
host slave, no user bits, and an ID of ``3 + log2(dma_slots)`` bits (8 in the default build).
The top three ID bits hold the port number, so the ID of a transaction never changes with the
number of ports in the build, and the bits below are zero. Every read of a port carries the
same ARID and every write the same AWID, so host memory returns a port's R data and B responses
in request order, without interleaving the R beats of two reads of one port. Reads of
different ports may interleave. A burst is always INCR with the full bus size and never crosses
4 KB. Each port has at most ``dma_slots`` reads waiting for their completions and 16 writes
waiting for B.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Dir
     - Meaning
   * - ``m_axi_ar*``, ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - Read address (id, addr, len, size, burst)
   * - ``m_axi_r*``, ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - Read data (id, data, resp, last)
   * - ``m_axi_aw*``, ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - Write address (id, addr, len, size, burst)
   * - ``m_axi_w*``, ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - Write data (data, strb, last)
   * - ``m_axi_b*``, ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - Write response (id, resp)

The ports take turns at AW and at AR by weighted round-robin, one burst per grant, with each
port's weight from its ``DMA_WEIGHT`` register. W beats follow AW order. Every channel passes a
register slice at the block's ports. The master takes every B at once, and R is held only while
the completer of the port it belongs to has no room (see Device requests).

Register port (APB4)
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Dir
     - Meaning
   * - ``apb_paddr[15:0]``
     - in
     - Byte address of a 32-bit register
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_pprot``
     - in
     - APB4 control
   * - ``apb_pwdata[31:0]``, ``apb_pstrb[3:0]``
     - in
     - Write data and byte strobes
   * - ``apb_pready``, ``apb_prdata[31:0]``, ``apb_pslverr``
     - out
     - Completion, read data and error

The register map, the access rules and the meaning of every field are given in the section
Register map.

Interrupt records
-----------------

Interrupts, error messages and block events leave as one record per valid/ready transfer on
``irq_valid_o``, ``irq_ready_i`` and ``irq_record_o`` (``tcl_irq_record_t``).

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Width
     - Meaning
   * - ``kind``
     - 4
     - ``IRQ_MSI``, ``IRQ_INTX``, ``IRQ_ERR_COR``, ``IRQ_ERR_NONFATAL``, ``IRQ_ERR_FATAL`` or
       ``IRQ_EVENT``
   * - ``port``
     - 3
     - Root port that the record comes from
   * - ``requester_id``
     - 16
     - Requester ID of the MSI write or message
   * - ``address``
     - 64
     - MSI address, zero for other kinds
   * - ``data``
     - 32
     - MSI data, or for ``IRQ_INTX`` the pin in bits 1:0 (0 for INTA to 3 for INTD) and bit 8
       set for Assert_INTx and clear for Deassert_INTx, or the event code

The message and interrupt unit is not yet built, so ``irq_valid_o`` stays low. The ports
already form their records (see Device requests) and hold them until the unit takes them.

Link ports
----------

Every signal below is a vector with one element per root port. The transmit stream carries
TLPs from the block to the data link layer and the receive stream carries them the other way.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Dir
     - Meaning
   * - ``tx_valid_o``, ``tx_ready_i``
     - out, in
     - Transmit handshake
   * - ``tx_hdr_o``
     - out
     - 128-bit header, valid on the sop beat
   * - ``tx_data_o``
     - out
     - Payload beat, ``data_bits`` wide
   * - ``tx_sop_o``, ``tx_eop_o``
     - out
     - First and last beat of a TLP
   * - ``tx_dw_count_o``
     - out
     - Valid payload DWs in the beat
   * - ``rx_valid_i``, ``rx_ready_o``, ``rx_hdr_i``, ``rx_data_i``, ``rx_sop_i``, ``rx_eop_i``,
       ``rx_dw_count_i``
     - in, out
     - Receive stream, same format
   * - ``fc_update_i``
     - in
     - Partner's InitFC and UpdateFC (``tcl_fc_update_t``)
   * - ``fc_release_o``
     - out
     - Receive credits freed this cycle (``tcl_fc_release_t``)
   * - ``fc_advert_o``
     - out
     - Our initial credit advertisement (``tcl_fc_advert_t``)
   * - ``link_up_i``
     - in
     - Data link layer is up
   * - ``link_disable_o``
     - out
     - Request to take the link down

TLP beat format
~~~~~~~~~~~~~~~

The header is placed on the sop beat as a 128-bit sideband. DW *i* of the header is
``hdr[32*i+31:32*i]``, and bit 31 of a DW is bit 7 of its first byte, as PCIe draws it, so
Fmt sits in ``hdr[31:29]`` and Type in ``hdr[28:24]``. A 3-DW header leaves DW 3 zero.

Payload DWs are packed from DW lane 0 of the sop beat and continue in lane order on the
following beats. DW lane *k* is ``data[32*k+31:32*k]``, and the bytes inside a DW are
little-endian by address. ``dw_count`` gives the valid DWs of a payload beat (1 to
``data_bits/32``), and every beat but the last of a TLP is full. A TLP without payload is one
beat with sop and eop set and ``dw_count`` zero.

For example, a CplD with a 3-DW header and 20 DWs of payload on a 512-bit build is two beats.
The first has sop, the header and ``dw_count`` 16, and the second has eop and ``dw_count`` 4.

Valid may drop between the beats of one TLP in either direction, and the receiving side must
accept that.

Credit exchange
~~~~~~~~~~~~~~~

``fc_update_i`` carries one flow-control update per cycle while its ``valid`` bit is set. With
``init`` set it is the partner's InitFC for the class in ``fc_class``, and a header or data value
of zero means that field is infinite. With ``init`` clear it is an UpdateFC and carries the new
credit limit for the class, as the DLLP does. The block keeps an 8-bit header and a 12-bit data
credit limit and consumed count per class and sends a TLP only when
``(limit - (consumed + need)) mod 2^n <= 2^(n-1)`` holds for both, or the field is infinite.

``fc_advert_o`` is constant. It gives the receive buffers of the port and infinite completion
credits, because every read is issued only with its buffer space reserved.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Class
     - Header credits
     - Data credits (16 bytes each)
   * - Posted
     - 64
     - 512
   * - Non-posted
     - 32
     - 32
   * - Completion
     - 0 (infinite)
     - 0 (infinite)

``fc_release_o`` reports each received posted or non-posted TLP whose buffer has drained, as one
header credit and its data credits, at most one TLP per cycle. The data link layer adds
them up for its UpdateFC. A received TLP beyond the advertised credits is a receive overflow, a
fatal error of the port.

When ``link_up_i`` falls, every credit limit and count of the port is cleared. The port sends
nothing while ``link_up_i`` is low, and after it rises it sends a class only once the partner's
InitFC for that class has arrived. An UpdateFC for a field that InitFC made infinite is ignored.

Link state
~~~~~~~~~~

``link_up_i`` comes from the data link layer. ``link_disable_o`` is raised by containment to
take the link down and is released when software releases the port. Containment is not yet
built, so ``link_disable_o`` stays low.

Host reads
==========

A host read is decoded to a target, cut into pieces, and each piece is sent as one request
TLP with its own tag. The completions of a piece are checked against the piece and gathered in
the reassembly buffer of the port. Once a piece is complete, and every earlier read of the same
AXI ID has been answered, its data leaves on R.

Address decode
--------------

The front end decodes an AR by its start address only, in this order:

#. The ECAM window, when enabled, covers the 256 MiB at the ECAM base (address bits 63:28 equal
   the base). Address bits 27:20 give the bus, 19:15 the device, 14:12 the function and 11:0
   the register byte address. The read goes to the lowest-numbered port whose secondary to
   subordinate bus range holds the bus. The secondary bus gets a Type 0 request and higher buses
   get Type 1. A port with secondary bus 0 claims no bus, because bus 0 is the root bus.
#. Each port has two memory windows, each with an enable, a base and an inclusive limit. The
   read goes to the lowest-numbered port with an enabled window that holds the address.
#. Anything else is answered by the local responder.

Windows sit on a 4 KiB grid, so a legal AXI burst that starts in a window lies in it whole.
Software must keep windows of different ports from overlapping.

The local responder answers with ``len+1`` beats of zero data. The response is DECERR for an
address that decodes nowhere, and for an ECAM address whose bus no port claims. It is SLVERR
for an ECAM read that is not one beat of at most four bytes (ARLEN 0 and ARSIZE 2 or less), and
for a flush read to the ECAM window.

Read pieces
-----------

The outbound request engine cuts every memory AR into pieces. Each piece is a contiguous byte
range that becomes one MRd with one tag. A piece always starts and ends on beat boundaries of
its burst.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Burst
     - Pieces
   * - INCR
     - The byte range from the start address to the end of the last beat, cut at every
       MRRS-aligned address and every 4 KB boundary.
   * - WRAP
     - The wrapping range becomes one piece, or two when the start address is not at the
       bottom of the wrap range. The first runs from the start address to the top of the wrap
       range and the second from the bottom of the range up to the start address. MRRS cuts
       apply to each piece as for INCR.
   * - FIXED
     - One piece per beat, each re-reading the same bytes.
   * - Flush
     - One zero-length piece (see Flush reads).

Beat addresses follow AXI. Beat 0 is at the start address, which may be unaligned, and each
later beat is at the previous address aligned down to the beat size plus the beat size. A narrow
beat (ARSIZE below the bus width) carries only its own bytes. The piece's byte range runs from
the first byte of its first beat to the last byte of its last beat.

MRRS is ``128 << CTRL.MRRS`` bytes, read from the port's register when the AR is cut,
and it resets to 512 bytes.

Examples with MRRS 512 on a 512-bit build:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - AR
     - Pieces (byte ranges)
   * - INCR, 0x1000_0F80, len 7, size 6
     - 0x0F80 to 0x0FFF (2 beats), 0x1000 to 0x117F (6 beats)
   * - INCR, 0x2000_0040, len 15, size 6
     - 0x0040 to 0x01FF (7 beats), 0x0200 to 0x03FF (8 beats), 0x0400 to 0x043F (1 beat)
   * - INCR, 0x3000_0013, len 0, size 6
     - 0x0013 to 0x003F (1 beat, 45 bytes)
   * - WRAP, 0x4000_00C0, len 3, size 6
     - 0x00C0 to 0x00FF (1 beat), 0x0000 to 0x00BF (3 beats)
   * - FIXED, 0x5000_0100, len 3, size 3
     - 0x0100 to 0x0107, four times
   * - INCR, 0x6000_0002, len 3, size 0
     - 0x0002 to 0x0005 (4 narrow beats)

A piece needs a free tag, a slot in the non-posted queue and a reservation of every 64-byte cell
that its byte range touches. Pieces of one port leave in the order their ARs were accepted, so
the oldest piece always gets its reservation first and the buffer cannot deadlock.

Request header
--------------

Every piece is sent as a header-only TLP with the fields below. Fields not listed are zero.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - Fmt and Type
     - MRd32 (0x00) when address bits 63:32 are zero, otherwise MRd64 (0x20)
   * - TC, Attr
     - TC0, RO, NS and IDO clear
   * - Length
     - DWs from the DW holding the first byte to the DW holding the last byte
   * - Requester ID
     - The port's ``REQUESTER_ID`` register
   * - Tag
     - Tag bits 7:0 in the Tag field, bits 9:8 in T9 and T8 (DW0 bits 23 and 19)
   * - First BE
     - The bytes of the first DW that lie in the piece
   * - Last BE
     - The bytes of the last DW that lie in the piece, or 0000 when Length is 1
   * - Address
     - The piece's first byte address with bits 1:0 cleared

Tags 0 to 255 are always available. Tags 256 and above exist only in builds with more than 256
tags and are handed out only while the port's ``CTRL.TEN_BIT_TAGS`` is set. The ``TAG_LIMIT``
register caps the tags outstanding on the port (0 means the build's count). Which free tag a piece
gets is the block's choice, and a test must not depend on it.

Configuration reads
-------------------

An ECAM read that passes decode becomes a CfgRd0 (0x04) or CfgRd1 (0x05) with Length 1, TC0, no
attributes, Last BE 0000 and First BE set for the bytes of the beat inside its DW. DW2 holds the
bus, device and function from the address, the extended register number from address bits
11:8 and the register number from bits 7:2. Each port has one configuration request
outstanding at a time, and a later one waits in order behind it.

The completion's DW is placed by the request's address, so the R beat shows the requested
bytes on their address lanes.

A UR completion to a configuration read returns all-ones data with OKAY, so that enumeration can
probe empty slots.

In this release a CRS completion to a configuration read fails the read, which returns an
error beat. CRS software visibility and re-issue are specified below under CRS retry and are
not yet built.

Flush reads
-----------

An AR with ``s_axi_aruser[0]`` set to a memory window is a flush read. It becomes one
zero-length MRd (Length 1, First BE 0000, Last BE 0000) at the start address, and it returns one
R beat with zero data once its completion arrives. Because an MRd cannot pass an earlier
posted write, the answer tells the host that every earlier write to that port has reached the
device.

Completion checks
-----------------

The receive parser sends every completion whose Requester ID equals the port's
``REQUESTER_ID`` to the reassembly engine. A completion with another Requester ID is for
peer-to-peer routing, which is not yet built, so it is dropped and counted as unexpected.
Received requests and messages go to the inbound path (see Device requests).

The parser drops and counts as malformed every TLP with a prefix or an unknown type, a locked
completion (CplLk or CplDLk), a completion with a 4-DW header, and a completion whose first beat
does not fit its Length (it ends although Length asks for more, it goes on although Length fits
in it, or its DW count is wrong). A Length of 0 is read as 1024 DWs and a Byte Count of 0 as
4096. A TLP that the parser drops never changes a tag.

A completion whose later beats break its Length (a beat before eop that is not full, or a
payload DW count that differs from Length) is found only at its last beat, after its first beats
have gone to the reassembly engine. The parser counts it as malformed, and the engine fails the
piece it was checked against in the same way as a payload mismatch, so the piece answers with
error beats and its tag is quarantined. No byte of such a completion is ever returned as data,
and beats past its Length are never stored. The engine checks the header on the first beat, so
what that beat found is counted as well (a failed check below, no waiting tag, or EP set), and a
completion that has already failed or met no waiting tag changes nothing more at its last beat.
For example, a 512-byte completion in the middle of a 2 KiB read whose fourth beat is short
fails the read and counts once in ``MALFORMED_CPL``.

The reassembly engine tracks, per tag, the bytes still to come and the Lower Address that the
next completion must carry. A piece starts with the Byte Count and Lower Address below.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Piece
     - Byte Count expected first
     - Lower Address expected first
   * - Memory read
     - Last byte address minus first byte address plus 1
     - Bits 6:0 of the first byte address
   * - Flush read
     - 1
     - Bits 6:0 of the DW-aligned address
   * - Configuration read
     - 4
     - 0

Every completion is then checked in the order below, and the first failing check decides.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - On failure
   * - The tag exists in the build and is waiting for completions
     - Unexpected completion, dropped
   * - TC matches the request's TC
     - Unexpected completion, dropped
   * - Status is SC, UR or CA, or CRS for a configuration read
     - The piece fails, counted as malformed
   * - Byte Count equals the bytes still to come
     - The piece fails
   * - Lower Address equals the expected Lower Address
     - The piece fails
   * - An SC completion carries data, and its payload fits the bytes still to come
     - The piece fails
   * - A completion that does not finish the piece ends on an RCB boundary
     - The piece fails
   * - EP is clear
     - The data is kept, and the R beats read from its cells return with an error

The Completer ID is never compared. A device answers with bus 0 and device 0 before its first
configuration write, and a switch reports UR with its own ID, so both would be rejected
wrongly. A UR or CA completion ends the piece at once whatever its Byte Count and Lower
Address. After a successful completion the bytes still to come drop by its payload bytes and the
expected Lower Address moves to the byte after its payload. A piece is complete when its bytes
still to come reach zero. RCB is 64 or 128 bytes by the port's ``CTRL.RCB_128``.

What the host sees
------------------

A piece answers with exactly the R beats it covers. Its response is set by how it ended.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Outcome of the piece
     - RRESP
     - RDATA
   * - Every check passed
     - OKAY
     - Data
   * - EP set on a completion
     - Error on the beats read from the poisoned completion's cells, OKAY on the others
     - Data on the good beats
   * - UR or CA on a memory read, or a failed check
     - Error on every beat
     -
   * - UR on a configuration read
     - OKAY
     - All-ones
   * - CA or CRS on a configuration read
     - Error on every beat
     -
   * - Timeout
     - Error on every beat
     -

An error beat carries all-ones data. Its response is SLVERR, or OKAY when the port's
``CTRL.ERROR_ALL_ONES`` is set. Unexpected completions and TLPs that the parser drops are never
seen on R. Every outcome bumps its counter in the register block.

R data and order
----------------

The R beat of address A presents the data row that holds A with every byte on its address lane,
as AXI expects for narrow and unaligned beats. Lanes outside the beat's bytes are undefined and
must not be checked. RLAST is set only on the last beat of the last piece of a burst, and RID is
the AR's ID.

Reads of one AXI ID return in the order their ARs were accepted. Reads of different IDs pass one
another freely. The beats of one piece are never interleaved with other beats, but the pieces
of one burst can be separated by pieces of other IDs, from the same port or from other ports.
The ports take turns at the R channel piece by piece, round-robin, and a port that is flushing
after a fatal error goes first.

A read of one ID is held at the front end while that ID has reads outstanding at another
target (a port or the local responder), and it stays held until they have all returned RLAST.
In builds with IDs wider than 8 bits, IDs whose low eight bits agree share one count and hold
each other in the same way. One ID can have at most ``2*tags - 1`` reads outstanding, and a
further read of it waits. Because AR is a single channel, the held read also holds every read behind it
(see Requests that meet).

The target for latency is at most 8 cycles from the last beat of the final completion of a
piece on the receive stream to its first R beat, when every earlier read of the ID has been
answered and R is free. The target for throughput is R at least 85% busy in the default build
for 256-byte reads with completions split at 64 bytes in random tag order, 800 cycles of device
latency and an unthrottled TLP side.

Timeouts
--------

Each port has a 16-bit tick counter that advances once per wheel tick, whose length is given
with the ``PRESCALER`` register. A piece's deadline is the tick count when it
issues plus ``TIMEOUT.TICKS``, and deadlines are compared modulo 2^16. A hand visits one tag per
cycle and fails every waiting tag whose deadline has been reached. With P the tick period and T
the programmed ``TIMEOUT.TICKS``, a piece that has not completed is failed no earlier than
(T-1)·P and no later than (T+1)·P cycles after it issued. Software must program T between 1 and
16383, because a tag that fails early is held in quarantine until its deadline plus T, which
must stay within half the counter range.

A timed-out piece is answered as a failure and its tag is quarantined until its deadline plus T
more ticks have passed. A late completion for a quarantined tag is dropped as unexpected. A
piece that fails the status, Byte Count, Lower Address, payload or RCB check, or meets a
completion whose Length is found broken at its last beat, is quarantined in the same way,
because more completions can follow. A piece that ends with UR, CA, CRS or its
final completion frees its tag as soon as it has been answered, because nothing can follow it.

The block relies on one limit of the device. A late completion must arrive before its tag's
deadline plus one timeout period. A completion later than that can meet a piece that has reused
the tag, and it is then checked against that piece and fails it unless its Byte Count and Lower
Address happen to match.

Device requests
===============

Devices reach host memory with memory writes and reads, and they send MSI writes and messages.
The receive parser sorts every received TLP by class. Completions go to the reassembly engine,
posted requests (memory writes and messages) to a posted queue, and non-posted requests to a
non-posted queue. The queues are sized by the credits the port advertises, so a device that
keeps to its credits never stalls the receive stream, and a posted request never waits behind a
non-posted request or a completion. ``rx_ready_o`` comes from a flop. It falls only while the
completion path toward the reassembly engine is full, or while a queue is full because the
device sent more than its credits allow, and it rises in the second cycle after reset ends.

Posted requests are handled one at a time in arrival order, and so are non-posted requests, each
class on its own. Every decision below is taken from the header and the global ``DMA_*`` and
``MSI_*`` registers. An address is in a window when the window's enable bit is set and the
address lies between its base and its inclusive limit, and the MSI window is checked first.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request
     - Outcome
   * - MWr in the MSI window
     - An ``IRQ_MSI`` record with the MWr's address, requester ID and first payload DW, after
       its posted barrier. Nothing is written
   * - MWr in the DMA window
     - One AXI write burst (see Device writes)
   * - MWr with Length 1 and First BE 0000 in the DMA window
     - Nothing is written
   * - MWr outside both windows
     - Dropped, ``UNSUPPORTED_REQ``
   * - MWr with EP set
     - Dropped, ``POISONED_REQ``
   * - MRd in the DMA window and outside the MSI window
     - One AXI read burst and its completions (see Device reads)
   * - MRd with Length 1 and First BE 0000 in the DMA window
     - One CplD with Length 1, Byte Count 1, the Lower Address of the DW-aligned address and
       zero data, after its posted barrier and without an AXI read
   * - MRd outside the DMA window or in the MSI window
     - One Cpl with UR, ``UNSUPPORTED_REQ``
   * - MRdLk, IORd, IOWr, CfgRd0, CfgRd1, CfgWr0, CfgWr1, FetchAdd, Swap, CAS
     - One Cpl with UR, Byte Count 4 and Lower Address 0, ``UNSUPPORTED_REQ``
   * - Assert_INTx, Deassert_INTx (routing 100, no data)
     - An ``IRQ_INTX`` record after its posted barrier
   * - ERR_COR, ERR_NONFATAL, ERR_FATAL (routing 000, no data)
     - An ``IRQ_ERR_COR``, ``IRQ_ERR_NONFATAL`` or ``IRQ_ERR_FATAL`` record with the message's
       requester ID after its posted barrier, and the ``MSG_ERR_*`` error on arrival
   * - Vendor-defined Type 1 message (code 0x7F)
     - Dropped silently, as PCIe allows
   * - Any other message
     - Dropped, ``UNSUPPORTED_REQ``

Every ``UNSUPPORTED_REQ`` also counts ``DECODE_ERROR``. A UR completion to a memory read
carries the Byte Count and Lower Address that its first completion would have had.

Malformed requests
------------------

The parser drops a request as malformed (``MALFORMED_TLP``, counted in ``MALFORMED_CPL``) when it
breaks one of the rules below. The rules for TLP prefixes, unknown types and the payload shape
of the first beat are those of completions (see Completion checks).

* A memory request whose bytes cross a 4 KB boundary.
* An MWr whose Length is larger than the port's MPS.
* A memory request with Length 1 and a Last BE other than 0000, or with a longer Length and a
  First BE or Last BE of 0000.
* A memory request with non-contiguous byte enables (First BE not 1111, 1110, 1100 or 1000, or
  Last BE not 1111, 0111, 0011 or 0001), unless its Length is 1, or 2 with a QW-aligned
  address.
* An I/O or configuration request with a 4-DW header, a Length other than 1 or a Last BE other
  than 0000.
* A request whose later beats break its Length. It is found at the last beat and counted once,
  and the request never reaches AXI, a record or a completion.

Credits of a dropped request are released at once, and those of a queued request when it leaves
its queue, posted ones after their last payload beat. ``fc_release_o`` carries one TLP a cycle.

Device writes
-------------

An MWr becomes one INCR burst at the DW address of its first DW, sized to the bus, with one beat
for every bus beat its DWs touch. The payload is moved to its address lanes, and WSTRB enables
the bytes of the First BE and Last BE and every byte between them. For example, on a 512-bit
build an MWr of Length 10 at 0x1_0038 with First BE 1100 and Last BE 0011 is a burst of two
beats at 0x1_0038. The first enables bytes 0x1_003A to 0x1_003F, and the second bytes 0x1_0040
to 0x1_005D.
A write's payload reaches AXI only once the whole TLP is in the posted queue. SLVERR or DECERR on
B raises ``DMA_AXI_ERROR``, and the write still counts as visible.

Device reads
------------

An MRd waits for its posted barrier, then reserves its completion space in the port's outbound
completion queue (the payload DWs of all its completions and their number), and is then issued
as one INCR burst at its DW address, covering every bus beat of its DWs. The data returns in
completions that end at every address aligned to the port's MPS, so every completion but the
last ends on an RCB boundary at either RCB and carries at most MPS bytes. The first completion
carries the Lower Address of the first enabled byte and the Byte Count from there to the last
enabled byte, and each later one the bytes left from its own start, as PCIe defines them. The
Completer ID is the port's ``REQUESTER_ID``, TC and attributes are copied from the request, and
EP is clear.

For example, with MPS 128 an MRd at 0x2000_0034 with Length 80, First BE 1100 and Last BE 0011
covers bytes 0x36 to 0x171 and is answered by three CplDs.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Bytes
     - Length
     - Byte Count
     - Lower Address
   * - 0x036 to 0x07F
     - 19
     - 316
     - 0x36
   * - 0x080 to 0x0FF
     - 32
     - 242
     - 0x00
   * - 0x100 to 0x171
     - 29
     - 114
     - 0x00

A completion leaves only once all its R beats have arrived. When any of them carries SLVERR or
DECERR, that completion becomes one Cpl without data with CA (for SLVERR) or UR (for DECERR), the
Byte Count of the bytes left from its start and its Lower Address, and no later completion of
the request is sent. The completions before it leave with their data, and ``DMA_AXI_ERROR`` is
raised once. The completions of one port, UR and zero-length answers included, leave in the
order their requests arrived.

The completer tells the completion queue how much of a reservation will not be used
(``ib_cpl_unused``), after an AXI error and for results dropped by containment.

Inbound ordering
----------------

Every queued posted request of a port (a DMA write, an MSI write, an INTx or an error message)
takes the next inbound posted number when its last beat is received. A number retires when its
request is visible: a write when its B returns, a record when the message unit takes it, and a
dropped or zero-length write when it leaves the posted queue. Numbers retire in order, because
writes of a port return B in order and a record is offered only once every number before it has
retired. The reassembly engine holds a completion for a host read until the number current at
its arrival has retired. A device read waits until every posted number taken before it arrived
has retired, so it never passes an earlier posted write of its port. RO and IDO do not relax
this wait.

While the port is contained, received TLPs are dropped and counted in ``LATE_DROPPED``, and
their credits are released. Queued requests are discarded at one header or payload beat a
cycle, and their posted numbers retire as they leave the queues. A write whose AW has gone out still sends all its W beats
and retires on its B. Reads on AXI finish, and their completions are dropped. A record not yet
taken is withdrawn and discarded. A port's ``dma_busy`` stays high until its last R or B has
returned.

.. include:: registers.rst

Error responses
===============

Every error is counted in the register block. The table gives what the host sees and the
counter that counts it (a port counter unless marked global).

.. list-table::
   :header-rows: 1
   :widths: 42 30 28

   * - Cause
     - Host sees
     - Counter
   * - AR decodes to no port, or to an ECAM bus that no port claims
     - DECERR on ``len+1`` beats
     - ``DECODE_ERRORS`` (global)
   * - ECAM read not one beat of at most 4 bytes, or a flush read to ECAM
     - SLVERR on ``len+1`` beats
     - ``DECODE_ERRORS`` (global)
   * - Completion timeout
     - Error beats
     - ``TIMEOUT``
   * - Byte Count, Lower Address, RCB or payload mismatch
     - Error beats
     - ``BYTE_COUNT_ERROR``, ``LOWER_ADDR_ERROR``, ``RCB_ERROR``, ``PAYLOAD_ERROR``
   * - Status that the request does not allow
     - Error beats
     - ``MALFORMED_CPL``
   * - UR completion, memory read
     - Error beats
     - ``UR_CPL``
   * - UR completion, configuration read
     - OKAY, all-ones
     - ``UR_CPL``
   * - CA completion
     - Error beats
     - ``CA_CPL``
   * - CRS completion, configuration read
     - Error beats (until CRS retry is built)
     - ``CRS_CPL``
   * - Poisoned completion
     - Error on the beats from its cells
     - ``POISONED_CPL``
   * - Completion without a waiting tag, with a wrong TC or for another requester ID
     - Nothing
     - ``UNEXPECTED_CPL``
   * - TLP that the parser drops as malformed
     - Nothing
     - ``MALFORMED_CPL``
   * - Completion whose Length is found broken at its last beat
     - Error beats for the piece it was checked against
     - ``MALFORMED_CPL``
   * - Received request that the block does not support, or outside the DMA window
     - Nothing (a UR completion to the device for a non-posted request)
     - ``DECODE_ERROR``
   * - Received request that breaks a header, length, 4 KB, MPS or byte-enable rule
     - Nothing
     - ``MALFORMED_CPL``
   * - Received TLP beyond the advertised credits
     - Nothing (fatal error of the port)
     - ``RX_OVERFLOW``

Error beats carry all-ones data with SLVERR, or with OKAY where the port's
``CTRL.ERROR_ALL_ONES`` is set. APB accesses to an address with no register return PSLVERR.

Requests that meet
==================

The table lists every place where two requests, or a request and an event, meet on one
address, tag, AXI ID, queue or buffer. Where the order is free, a test must accept either
result.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Same AXI ID, reads to one port
     - R returns in AR order. The second read's TLP can leave before the first read's data
       returns.
   * - Same AXI ID, reads to two ports (or to a port and the local responder)
     - The second read waits at the front end until every read of the ID at the first target
       has returned RLAST. AR is blocked for every ID meanwhile.
   * - Different AXI IDs, any targets
     - Order is free. Pieces of one burst may be interleaved with pieces of the other.
   * - Different AXI IDs that share their low eight bits (ID width above 8)
     - The target rule treats them as one ID, so a read to a second target waits as above. R
       order between them is still free.
   * - Two reads of the same address from different IDs
     - Order is free. Each gets the data the device returned for its own request.
   * - A read and a write of the same address
     - With the write path, a read accepted after the write's B on the same port reaches the
       device after every TLP of the write. A read accepted before that B is free to see old or
       new data.
   * - Two ports' windows or bus ranges overlap
     - The lowest-numbered port wins. An ECAM address wins over every memory window.
   * - The tag pool is empty, or ``TAG_LIMIT`` tags are outstanding
     - The piece waits and the pieces behind it on the port wait. Once the port takes no more
       reads, the front end holds the next read for that port at its head, which holds AR for
       every port.
   * - The reassembly buffer cannot hold the piece's cells
     - The piece waits until enough cells have drained, with the same backpressure.
   * - The port has no NP header credit, or its link is down
     - The MRd waits in the non-posted queue (16 entries) while its tag's timer runs, and issue
       stops when the queue is full. A piece that times out there is answered with an error,
       and its MRd is still sent once credits return. Until containment is built, an MRd that
       waits longer than its tag's quarantine can leave after the tag has been reused.
   * - A configuration read while one is outstanding on the port
     - It waits for the first to be answered. Later pieces of the port wait behind it.
   * - A completion and the timeout of its tag in the same cycle
     - The timeout is applied first and the completion is dropped as unexpected.
   * - A completion and the timeout of its tag in different cycles
     - Whichever reaches the tag first decides. If the final completion came first the read
       returns its data and the timeout is ignored.
   * - A late completion for a quarantined tag
     - Dropped as unexpected.
   * - Tag reuse after quarantine
     - A tag leaves quarantine only after its deadline plus one more timeout period, then a new
       piece can take it. A completion that arrives after that is taken as the new piece's and
       is checked against it.
   * - Several completions of one tag on consecutive cycles
     - Each is checked against the state that the one before left.
   * - Completions of different tags
     - Order is free. Each tag is checked on its own.
   * - A piece completes in the same cycle that its ID's previous read is picked for R
     - It is queued for R exactly once and follows the previous read with no gap.
   * - Two ports have a piece ready for R
     - Round-robin by piece. A flushing port goes first.
   * - R is held by the host (``s_axi_rready`` low)
     - Cells stay held, new pieces stop at admission once the buffer is full, and no data is
       lost.
   * - A containment flush meets a tag that is waiting
     - The tag fails and is answered with an error.
   * - A containment flush meets a tag that is complete or being picked
     - The pick answers with an error because the port is contained. The read is answered
       exactly once.
   * - A containment flush meets a streaming tag
     - The tag finishes streaming with its own data and responses.
   * - A completion and a containment flush of its tag in the same cycle
     - The flush is applied first and the completion is dropped.
   * - A register write that changes a window, the ECAM base, MRRS or the requester ID
     - It applies to ARs accepted after the APB access completes. An AR accepted in the few
       cycles before may see either value, so a test changes such a setting only while the
       port is idle.
   * - A register write that changes RCB, the timeout, the tag limit or 10-bit tags under
       traffic
     - RCB applies to every completion checked after the write. A deadline keeps the timeout
       it was issued with, while quarantine release uses the current value. Outstanding tags,
       including tags from 256 up, finish normally, and new tags follow the new limit.
   * - A device write, then a device read of the same bytes on one port
     - The read waits for the write's B and returns the new data.
   * - A device read, then a device write of the same bytes on one port
     - Order is free. The write may pass the read, as PCIe lets posted requests pass, so the
       read returns old or new data, byte by byte.
   * - Device requests of two ports to the same bytes
     - Order is free between the ports. The DMA master takes the ports' bursts by weighted
       round-robin.
   * - A device write, then an MSI write or a message on one port
     - The record is offered only after the write's B.
   * - A device read waits for its completion reservation or its posted barrier
     - Later reads of the port wait behind it, and posted requests go on.
   * - Containment meets a device read on AXI
     - A completion already on its way to the link is finished, the others are dropped and
       their reservation returned, and the R beats are still taken.
   * - Two events of one port in one cycle
     - Each counter counts its own event.
   * - A counter write and an event of that counter in one cycle
     - The event is counted after the clear (access type RC).

Reset
=====

The block has one clock and one reset, so a reset is always of the whole block. ``rst_ni`` may
fall at any time and clears every control register, every queue, every tag and every credit
count at once. Outstanding reads are dropped without responses, so the host fabric and the
data link layers must be reset with the block. Register fields return to their reset values.

The reset passes a two-stage synchronizer, so the logic leaves reset at the second rising clock
edge after ``rst_ni`` rises. Every ready and valid output of the block is low while ``rst_ni``
is low, while the logic is still in reset, and in the first cycle after that, so no port
accepts or offers a transfer while the logic behind it is in reset. From then on every port
accepts transfers, or holds ready low until it can. APB completes no access in that time,
because ``apb_pready`` is low as well. The RAMs need no initialization after reset, because the free lists start empty and
hand out never-used entries from a counter.

A root port has no reset of its own. Link down or containment takes a port out of service, and
release puts it back.

Features not yet built
======================

The features below belong to the first release and are specified here. Each is marked.

Host writes
-----------

*Not yet built.*

An AW is accepted only when its port can reserve posted buffer space for the whole burst, so W
never stalls in mid-burst behind a slow port. Memory writes become MWr TLPs cut at MPS, at 4 KB
and at strobe holes, and use the one-DW and QW-aligned two-DW byte-enable forms where they
apply. B returns OKAY once the last W beat is in the posted buffer. The burst takes its posted
number when its last W beat is in the posted buffer, and that number retires when the burst's
last TLP leaves, so a read issued after B waits for every TLP of the write while a read issued
before it does not wait for W. Writes follow the same per-ID target rule as reads for B, and
each port's ECAM range counts as a target of its own.

Configuration writes
--------------------

*Not yet built.*

An ECAM write must be one beat with its strobes inside one DW, and anything else gets SLVERR
without a TLP. It becomes a CfgWr0 or CfgWr1 chosen as for reads, and B returns from its
completion. UR returns OKAY, CA returns SLVERR, and CRS follows the retry rule of configuration
reads.

Ordering queues
---------------

*Not yet built.*

Each port has posted, non-posted and completion queues toward the link. Posted TLPs never wait
for the other two. Every non-posted and completion entry records the outbound posted number at
enqueue and leaves only when every posted TLP up to that number has left. A completion with RO
set waits for nothing, and an entry with IDO set waits only for the last posted TLP of its own
requester ID (a miss in the table of recent IDs falls back to the full barrier). On the inbound
side every host-bound posted request (DMA write, MSI, INTx and error message) takes a number
that retires in order as it becomes visible. A completion for a host read carries the number
current at its arrival and is not returned until that number has retired, with the same RO and
IDO exceptions. For a read split into several completions, every completion without RO moves
the tag's barrier to the number current at its arrival, and a completion with RO leaves it
as it was. Peer-bound posted requests join the source port's inbound numbering and retire
when they enter the egress posted queue with their outbound number, or are dropped.

Messages and interrupts
-----------------------

*Not yet built.*

The ports turn MSI writes and messages into records, as Device requests describes, and the
unit takes them. Assert_INTx and Deassert_INTx set a level per port and pin, the pin's level is the OR across
ports, and every change of a pin emits an ``IRQ_INTX`` record. A port's levels drop when its link
goes down or it is contained. ERR_COR, ERR_NONFATAL and ERR_FATAL are logged and forwarded with
the source's requester ID. Block events such as containment or a logged error emit
``IRQ_EVENT`` records where enabled.

Peer-to-peer
------------

*Not yet built.*

Posted and non-posted requests whose address falls in another port's window, and completions
whose requester bus belongs to another port, are forwarded to that port's outbound queues. A
peer non-posted request is forwarded only after its full completion size is reserved in the
requester port's outbound completion buffer. Each forwarded peer read keeps an entry (requester
ID, tag, remaining bytes and deadline) that its completions are checked against, and on timeout
or containment of either port the reservation is released and the entry is quarantined. Each
egress port arbitrates between host traffic and each peer with programmable weights, and order
holds per source and destination. A request to a contained port is dropped if posted and
answered with UR if not.

Containment
-----------

*Not yet built.*

ERR_FATAL from the device, ERR_NONFATAL where enabled, a fatal error of the port, link down and
a software trigger start containment. The port goes from running to flushing to contained, and
back to running when software releases it. Containment is not a reset, and the tag tables, the
sequencer, the DMA slots and the posted numbering keep running through it.

On entry the port raises ``link_disable_o``, stops sending requests and drops every received
TLP. A containment flag is set before any discarded inbound posted number retires, and while it
is set every pick of a tag for R answers with an error. A complete tag at the head of its ID
then goes to R without waiting for its posted barrier, because it is answered with an error
anyway. A flush is injected into every waiting
tag, so every outstanding host read is answered through the R sequencer, and every pending
configuration write gets SLVERR. Requests still queued in the port get tags and fail at once
without a TLP, and queued posted writes and completions are discarded. The front end answers
new requests to the port locally with SLVERR. Flushed tags skip quarantine, because the disabled
link can deliver no late completion. A write burst whose AW was accepted still takes all its W
beats, and its B is SLVERR unless it was already sent. DMA transactions already on AXI finish,
their results are dropped, and their IDs stay busy until they return. Every outstanding request
of the port is answered within its timeout plus 64 cycles of the trigger.

Software releases the port by a register write, which takes effect once the flush has finished
and no DMA transaction of the port is outstanding. The port then waits for link up and fresh
credits before it accepts TLPs.

Credit stall
------------

*Not yet built.*

A queue head that cannot get credits for longer than a programmable limit raises a fatal
credit-stall error, so that a dead device cannot hold the host slave.

CRS retry
---------

*Not yet built.*

A CRS completion to a configuration read is handled by the port's ``CTRL.CRS_VISIBLE``. When it
is set and the read covers the Vendor ID (register 0 with First BE bits 1:0 both set), the R
beat returns 0x0001 in the Vendor ID bytes and all-ones in the other bytes, with OKAY. Otherwise
the request is re-issued after ``CRS_RETRY.DELAY`` wheel ticks, up to ``CRS_RETRY.LIMIT`` times,
and then fails with an error beat. A CRS on a configuration write follows the same re-issue
rule. The retry enters the read-modify-write stage as an event, like a timeout. A completion
that arrives while the read waits out its CRS delay is dropped as unexpected.
