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

The top level is ``tcl_rc_top``, and the file list ``rtl/tcl_rc.f`` names every source it
needs in simulation, our behavioural models of the ASAP7 macros included. Its one parameter, ``Cfg``, is the configuration struct ``tcl_pkg::tcl_cfg_t``, and the
top level checks it at elaboration and stops with an error when a field is outside the legal
values below. ``tcl_cfg_make`` takes the first five fields in the order of the table and gives
the last three their defaults, so ``tcl_cfg_make(1, 256, 32, 8, 4)`` is the smallest build.
``TclCfgDefault`` is the default build.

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

The tests run the default build and builds at both ends of the first five ranges (see the
verification chapter, section Top-level tests). Every build that ``tcl_cfg_make`` makes has 32
DMA slots, so the other slot counts are legal but have not been run.

Signal conventions
==================

Every valid/ready pair follows the AXI rules. A source never waits for ready before asserting
valid, and it holds valid and the payload stable until the beat is taken. A beat is
transferred in a cycle where both valid and ready are high.

Some rules below are stated at signals between units (for example ``contained``,
``posted_take`` or ``seq_last``), because a unit testbench checks them there. Such signals are
not ports of the block, and the architecture specification lists them in section What passes
between units.

Ports
=====

Clock and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - The only clock, 533 MHz in the reference flow
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset, may be asserted and released at any time, synchronized inside

Host slave (AXI4)
-----------------

The host slave takes reads and writes from the cores and hub agents. Data is
``data_bits`` wide, addresses are 64 bits and IDs are ``axi_id_bits`` wide. The signals not
listed (lock, cache, prot, QoS, region) are absent, and the block behaves as if they were at
their AXI defaults. AR carries one user bit that turns the read into a flush read.

.. list-table::
   :header-rows: 1
   :widths: 34 8 16 42

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_axi_arid``
     - in
     - ``axi_id_bits``
     - Read address ID
   * - ``s_axi_araddr``
     - in
     - 64
     - Read address
   * - ``s_axi_arlen``, ``s_axi_arsize``, ``s_axi_arburst``
     - in
     - 8, 3, 2
     - Burst length, beat size and burst type, AXI4 meaning
   * - ``s_axi_aruser``
     - in
     - 1
     - Flush read (see Flush reads)
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``s_axi_rid``
     - out
     - ``axi_id_bits``
     - Read data ID
   * - ``s_axi_rdata``
     - out
     - ``data_bits``
     - Read data
   * - ``s_axi_rresp``, ``s_axi_rlast``
     - out
     - 2, 1
     - Read response and last beat
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1, 1
     - Read data handshake
   * - ``s_axi_awid``
     - in
     - ``axi_id_bits``
     - Write address ID
   * - ``s_axi_awaddr``
     - in
     - 64
     - Write address
   * - ``s_axi_awlen``, ``s_axi_awsize``, ``s_axi_awburst``
     - in
     - 8, 3, 2
     - Burst length, beat size and burst type
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``s_axi_wdata``
     - in
     - ``data_bits``
     - Write data
   * - ``s_axi_wstrb``
     - in
     - ``data_bits/8``
     - Write byte strobes
   * - ``s_axi_wlast``
     - in
     - 1
     - Last beat of the burst
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``s_axi_bid``
     - out
     - ``axi_id_bits``
     - Write response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - Write response
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1, 1
     - Write response handshake

The host must keep to AXI4. ARSIZE is never larger than the bus, the reserved burst type is
never used, a WRAP burst has 2, 4, 8 or 16 beats and an address aligned to its beat size, and a
flush read has ARLEN 0. The same rules hold for AW, and W carries WLAST on beat AWLEN of
every burst. Assertions in the RTL check these rules in simulation.

DMA master (AXI4)
-----------------

The DMA master carries device reads and writes of host memory. Its data is ``data_bits`` wide
and its addresses are 64 bits, as on the host slave. It has no user bits, and its IDs are
``3 + log2(dma_slots)`` bits wide (8 in the default build). The top three ID bits hold the port
number, so the ID of a transaction never changes with the number of ports in the build. A burst
is always INCR with the full bus size and never crosses 4 KB.

.. list-table::
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``m_axi_arid``, ``m_axi_araddr``
     - out
     - ``3 + log2(dma_slots)``, 64
     - Read address ID and address
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - Burst length, beat size and burst type
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - Read address handshake
   * - ``m_axi_rid``, ``m_axi_rdata``
     - in
     - ``3 + log2(dma_slots)``, ``data_bits``
     - Read data ID and data
   * - ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 2, 1
     - Read response and last beat
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - Read data handshake
   * - ``m_axi_awid``, ``m_axi_awaddr``
     - out
     - ``3 + log2(dma_slots)``, 64
     - Write address ID and address
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 8, 3, 2
     - Burst length, beat size and burst type
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - Write address handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - ``data_bits``, ``data_bits/8``, 1
     - Write data, byte strobes and last beat
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - ``3 + log2(dma_slots)``, 2
     - Write response ID and response
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - Write response handshake

Each port has ``dma_slots`` read slots, and every read carries the ID of its slot.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Transaction
     - ID (port *p*, slot *s*)
     - Outstanding per port
   * - Read
     - ``{p, s}``, with *s* from 0 to ``dma_slots - 1``
     - At most ``dma_slots``, one per slot
   * - Write
     - ``{p, 0}``
     - At most 512 waiting for B

A slot is taken when its read is sent toward AR and is free again once the R beat with RLAST
of that read has been taken, so no two reads of a port that are outstanding at the same time
carry the same ARID. Which free slot a read gets is not specified. For example, port 2 of the
default build reads with ARIDs 0x40 to 0x5F and writes with AWID 0x40. A port's reads are
sent to AR in the order their requests arrived. Host memory may return R beats of different
IDs interleaved at any beat, and R beats of one ID in order, as AXI allows. Because every
write of a port carries one ID, B responses of a port return in the order of its AWs.

The ports take turns at AW and at AR by weighted round-robin, one burst per grant, with each
port's weight from its ``DMA_WEIGHT`` register. W beats follow AW order. Every channel passes a
register slice at the block's ports. RREADY and BREADY are high in every cycle from the second
cycle after reset ends, because a read is sent only once its completer has room for every R
beat it will return (DR-27).

A read waiting for a slow slave holds only its own slot and its own lines of the read buffer.
Later reads of its port pass it while slots and lines remain. A port's reads at a slow slave
start to delay its later reads once they hold every slot, or more than about
256 - (L + 42) lines for reads to a slave of L cycles latency (two slow 4 KB reads already
leave the 100-cycle reads behind them below the link rate). Reads of other ports are not
delayed (DR-22, DR-23), provided host memory accepts every AR it is offered, or at least the
slots of every port. A slave that stops accepting ARs holds the one AR slice of the master,
and with it the reads of every port.

What the block needs from host memory depends on the ordered-write mode (``DMA_CTRL.WRITE_ORDER``,
see Device writes):

* With the mode off, which is the reset value, host memory must make a port's writes (one
  AWID) visible in the order they were issued, as PCIe requires for posted writes (DR-21). An
  interconnect that sends one ID to one slave at a time and returns B from the final
  destination does this. One that sends writes of one ID to two slaves at once and only puts
  their B responses back in order does not, and then the mode must be on.
* With the mode on, host memory need only make each write visible by the time its B returns,
  and keep one ID's writes in order within one interleave granule.
* Reads need no ordering from host memory. A read is sent only after every earlier posted
  write of its port has returned B.

All ports share the one master, so together they get one beat per cycle in each direction
(34.1 GB/s at 512 bits and 533 MHz), about 8.5 GB/s each when four ports read at once with
equal weights (DR-25). With 512 writes per port waiting for B, writes of MPS bytes fill the
link at every MPS with a B round trip of up to 1 us (533 cycles), and longer at larger MPS
(DR-26), as long as the port's writes stay at one slave. Host memory interleaved across slaves
holds a write to another slave for a B round trip, either in the interconnect (one ID at one
slave at a time) or in the block (the ordered-write mode), so a stream that moves to another
granule every *G* bytes carries *G* / (*G* / 59 + *T*) bytes per cycle for a round trip of *T*
cycles. For example, 4 KiB granules and *T* = 533 give about 6.8 bytes per cycle, 12% of the
link, and host memory that returns B from its point of ordering keeps *T* short.

Register port (APB4)
--------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 16 42

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``apb_paddr``
     - in
     - 16
     - Byte address of a 32-bit register
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1, 1, 1
     - APB4 control
   * - ``apb_pprot``
     - in
     - 3
     - Protection type, ignored
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``apb_pready``, ``apb_prdata``, ``apb_pslverr``
     - out
     - 1, 32, 1
     - Completion, read data and error

The register map, the access rules and the meaning of every field are given in the section
Register map.

Interrupt records
-----------------

Interrupts, error messages and block events leave as one record per valid/ready transfer.

.. list-table::
   :header-rows: 1
   :widths: 34 8 16 42

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``irq_valid_o``, ``irq_ready_i``
     - out, in
     - 1, 1
     - Record handshake
   * - ``irq_record_o``
     - out
     - 119
     - The record (``tcl_irq_record_t``), fields below

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 118:115
     - ``IRQ_MSI`` (0), ``IRQ_INTX`` (1), ``IRQ_ERR_COR`` (2), ``IRQ_ERR_NONFATAL`` (3),
       ``IRQ_ERR_FATAL`` (4) or ``IRQ_EVENT`` (5)
   * - ``port``
     - 114:112
     - Root port that the record comes from
   * - ``requester_id``
     - 111:96
     - Requester ID of the MSI write or message
   * - ``address``
     - 95:32
     - MSI address
   * - ``data``
     - 31:0
     - MSI data, the INTx pin and level, or the event code

.. list-table:: Record fields by kind
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Fields
   * - ``IRQ_MSI``
     - ``port``, the requester ID, address and data of the MSI write
   * - ``IRQ_INTX``
     - ``data[1:0]`` the pin (0 for INTA to 3 for INTD) and ``data[8]`` its new level, 1 for
       asserted. ``port``, ``requester_id`` and ``address`` are zero, because the level is the
       OR across ports
   * - ``IRQ_ERR_COR``, ``IRQ_ERR_NONFATAL``, ``IRQ_ERR_FATAL``
     - ``port`` and the requester ID of the message, address and data zero
   * - ``IRQ_EVENT``
     - ``port`` and the event code in ``data`` (see Port error and containment block),
       ``requester_id`` and ``address`` zero


Link ports
----------

Every signal below is a packed array with one element per root port, and element *p*
belongs to port *p*. The width given is that of one element, so for example ``tx_data_o`` of
port 2 is bits ``3*data_bits-1`` to ``2*data_bits``. The transmit stream carries TLPs from the
block to the data link layer and the receive stream carries them the other way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 14 48

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``tx_valid_o``, ``tx_ready_i``
     - out, in
     - 1, 1
     - Transmit handshake
   * - ``tx_hdr_o``
     - out
     - 128
     - Header, valid on the sop beat
   * - ``tx_data_o``
     - out
     - ``data_bits``
     - Payload beat
   * - ``tx_sop_o``, ``tx_eop_o``
     - out
     - 1, 1
     - First and last beat of a TLP
   * - ``tx_dw_count_o``
     - out
     - 5
     - Valid payload DWs in the beat
   * - ``rx_valid_i``, ``rx_ready_o``
     - in, out
     - 1, 1
     - Receive handshake
   * - ``rx_hdr_i``, ``rx_data_i``, ``rx_sop_i``, ``rx_eop_i``, ``rx_dw_count_i``
     - in
     - 128, ``data_bits``, 1, 1, 5
     - Receive stream, same format as transmit
   * - ``fc_update_i``
     - in
     - 24
     - Partner's InitFC and UpdateFC (``tcl_fc_update_t``)
   * - ``fc_release_o``
     - out
     - 42
     - Receive credits freed this cycle (``tcl_fc_release_t``)
   * - ``fc_advert_o``
     - out
     - 60
     - Our credits for the InitFC of the next link (``tcl_fc_advert_t``)
   * - ``link_up_i``
     - in
     - 1
     - Data link layer is up
   * - ``link_disable_o``
     - out
     - 1
     - Request to take the link down or keep it down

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

The three credit structs are packed in the order of the tables below, first field in the top
bits. ``fc_class`` is 0 for posted, 1 for non-posted and 2 for completion.

.. list-table:: ``tcl_fc_update_t``, 24 bits
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 23
     - An update is present this cycle
   * - ``init``
     - 22
     - InitFC when set, UpdateFC when clear
   * - ``fc_class``
     - 21:20
     - Class of the update
   * - ``hdr``
     - 19:12
     - Header credits
   * - ``data``
     - 11:0
     - Data credits

.. list-table:: ``tcl_fc_release_t``, 42 bits
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Meaning
   * - ``posted_valid``, ``posted_hdr``, ``posted_data``
     - 41, 40:33, 32:21
     - Posted credits freed this cycle
   * - ``nonposted_valid``, ``nonposted_hdr``, ``nonposted_data``
     - 20, 19:12, 11:0
     - Non-posted credits freed this cycle

.. list-table:: ``tcl_fc_advert_t``, 60 bits
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Meaning
   * - ``posted_hdr``, ``posted_data``
     - 59:52, 51:40
     - Posted header and data credits
   * - ``nonposted_hdr``, ``nonposted_data``
     - 39:32, 31:20
     - Non-posted header and data credits
   * - ``completion_hdr``, ``completion_data``
     - 19:12, 11:0
     - Completion header and data credits

``fc_update_i`` carries one flow-control update per cycle while its ``valid`` bit is set. With
``init`` set it is the partner's InitFC for the class in ``fc_class``, and a header or data value
of zero means that field is infinite. With ``init`` clear it is an UpdateFC and carries the new
credit limit for the class, as the DLLP does. The block keeps an 8-bit header and a 12-bit data
credit limit and consumed count per class and sends a TLP only when
``(limit - (consumed + need)) mod 2^n <= 2^(n-1)`` holds for both, or the field is infinite.

``fc_advert_o`` gives the credits that the data link layer sends in its InitFC. Completion
credits are always 0 (infinite), because every read is issued only with its buffer space
reserved. The posted and non-posted fields come from the receive buffers of the port in the
table below.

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

A received TLP holds its credits from the cycle after its sop beat is taken up to and including
the cycle in which it is released. A TLP dropped at its first beat is released in the cycle
after that beat, so it holds its credits for that one cycle. A TLP belongs to the old link when
its sop beat is taken before ``link_up_i`` falls or while it is low, and we call the credits
that the TLPs of the old link still hold the debt. While ``link_up_i`` is low, each posted and
non-posted field of ``fc_advert_o`` is the table's value less the debt, but never less than the
field's minimum given below. It falls for a TLP of the old link taken while the link is down
and rises as TLPs are released. In the cycle ``link_up_i`` rises the port fixes this value, and
``fc_advert_o`` keeps it until ``link_up_i`` falls again, so the data link layer may read it in
any cycle of the link up. After reset nothing is held and the advertisement is the table.

``fc_release_o`` reports each received posted or non-posted TLP that is released while
``link_up_i`` is high, as one header credit and its data credits, whichever link the TLP came
on. It is a register and shows a release in the next cycle, at most one TLP per cycle, so at
most one of its two valid bits is set. The data link layer adds the reports up for its
UpdateFC. The report of a release in the last cycle of a link shows in the cycle ``link_up_i``
falls, and the data link layer drops it with the link. A release while ``link_up_i`` is low is
not reported, because there is no link, and it raises the advertisement of the next link
instead. A TLP is a receive overflow, a fatal error of the port, once the partner has used more
than the advertisement fixed at the rise plus the releases reported since.

For example, if 3 posted TLPs of 4 data credits each are still queued when the link falls,
``fc_advert_o`` gives 61 posted header and 500 posted data credits. If one of them leaves
before the link comes up, the new link gets 62 and 504, and the other two are reported as they
leave, one header and 4 data credits each.

A field of zero would read as infinite, and PCIe sets a smallest initial advertisement for each
field:

* 1 header credit for each class,
* 32 posted data credits, an MWr of the largest MPS (512 bytes),
* 2 non-posted data credits, a CAS with 16-byte operands. This is the largest non-posted payload
  that PCIe allows, and the port answers it with UR.

When the table less the debt is below a field's minimum, the port advertises the minimum and
takes it from the spare room that the inbound queues have beyond the table. Every header queue
(posted, non-posted and the peer read queue) has 4 headers spare. The posted data FIFO keeps
``rx_ready_o`` high up to 196 beats at 512 bits (324 at 256 bits), and a TLP of *d* data
credits fills at most (*d* + 3) / 4 beats (or (*d* + 1) / 2), so 68 TLPs with 580 data credits
fit. That leaves 68 posted data credits spare in every build. Non-posted payloads are never
queued, so the non-posted data field needs no room. For a partner that keeps to its credits,
what the queues hold never exceeds the table plus the spare room, and after a single link cycle
it is at most the table plus the minimum, so a link cycle never makes ``rx_ready_o`` fall.

The debt can leave less than the minimum in the spare room only after several link cycles with
the queues stuck, and holding the link down until a TLP leaves is then the only way to avoid
an overflow. While ``link_up_i`` is low the port therefore holds ``link_disable_o`` high for as
long as the debt of some field is above the limit in the table below.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Field
     - Table
     - Spare
     - Minimum
     - Held down above
   * - Posted header
     - 64
     - 4
     - 1
     - 67
   * - Posted data
     - 512
     - 68
     - 32
     - 548
   * - Non-posted header
     - 32
     - 4
     - 1
     - 35
   * - Non-posted data
     - 32
     - no limit
     - 2
     - never

The hold is a register, so ``link_disable_o`` rises in the cycle after the debt of a field first
shows above its limit in the table and falls in the cycle after every debt is back within it.
For example, when the link falls with 32 device reads of 4 KiB queued, the reads wait for read
buffer room that only the link drains. The new link gets 1 non-posted header, and the
completions that then leave free the reads. If the link keeps falling before any read leaves,
each new link adds at most one read, and the link is held down from the fall at which 36 reads
are queued. A receive overflow can leave more held than the table and its spare room. The field
then shows its minimum, and the link is held down until the debt is back within the limit.

When ``link_up_i`` falls, every transmit credit limit and consumed count is cleared. The port
sends nothing while ``link_up_i`` is low, and after it rises it sends a class only once the
partner's InitFC for that class has arrived. An UpdateFC for a field that InitFC made infinite
is ignored.

Link state
~~~~~~~~~~

``link_up_i`` comes from the data link layer. ``link_disable_o`` asks it to take the link down or
to keep it down. It is high while the port is flushing or contained, and while the link is down
and the debt of received TLPs leaves less than a field's minimum in the spare room of the
inbound queues (see Credit exchange). Containment raises it, and it falls when software
releases the port unless the debt still holds the link down. A
received TLP is dropped as late, and counted in ``LATE_DROPPED``, when its first beat is received
while the port is flushing or contained, because the receive parser routes a TLP on its first
beat with the same containment flag. A TLP whose last beat is received before containment
raises ``link_disable_o`` is therefore always handled normally.

The data link layer must keep the link down while ``link_disable_o`` is high. A sop beat taken
while the link is down counts in ``link_disable_o`` from the second cycle after it, so the data
link layer brings the link up only after a cycle in which ``link_disable_o`` was low and no
sooner than the third cycle after the last sop beat of the old link was taken.

A transmit beat that waits for ``tx_ready_i`` when the port is contained and ``link_up_i`` is
low is withdrawn, and ``tx_valid_o`` falls without the beat being taken. This is the one
exception to the valid/ready rule of Signal conventions. The rest of that TLP is never sent, so
the data link layer discards a TLP it has started, as it must for any TLP that containment cuts.

The data link layer offers whole TLPs on the receive stream. Once it has offered the sop beat of
a TLP it offers the remaining beats up to eop, even if ``link_up_i`` falls in between, as a data
link layer that checks LCRC before it forwards a TLP does anyway. The port relies on this,
because expiries and flushes enter the reassembly engine only between received TLPs.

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
for a flush read to the ECAM window. AW is decoded in the same way (see Host writes).

Decoded reads wait in the front end's read queue until their target takes them. The queue holds
32 reads of any targets, in one list per target, so a port that takes no more reads holds only
the reads queued for it. Reads of one ID enter the lists in AR order, and a read whose ID has
reads outstanding at another target is held aside, with every later read of its ID, until those
have returned RLAST (see R data and order). Reads therefore reach a port in the order their ARs
were accepted, except that a held read reaches it only once released, so reads of other IDs
accepted behind it can pass it. A read of another ID that is not held itself reaches the port ahead of
the held read when it was accepted on AR two or more cycles before the RLAST that releases the
held read, and can reach the port before or after it when accepted later. Reads of one ID always
reach a port in AR order. For example, if ID 1 has a read open at port 0, then ID 1 reads from
port 1 and ID 2 reads from port 1, the ID 2 read reaches port 1 first and its MRd leaves first.
The same holds when both reads ask for the same bytes. Reads are never merged, so port 1 then
sends two identical MRds (a request TLP carries no AXI ID), the one of ID 2 first and the one of
ID 1 after the port 0 read has returned RLAST.
A read counts as waiting from its AR handshake to the end of the first cycle in which it is
offered to its target, so reads still in the decode stages count. While fewer than 32 reads
wait, AR keeps accepting reads for every target. With 32 waiting (for example after the host has
sent 33 reads to a port that takes none, one of them on offer), AR stalls until one of them
leaves. If that port then takes one read, the next read is offered in the following cycle and
AR accepts again one cycle after that. An accepted read therefore never waits for room in the
queue, and a read that the host offers while 32 wait is not accepted, so it comes after a held
read released in that time.

A read for a port, or for its ECAM bus range, that is accepted on AR while the port's
containment is active is answered by the local responder instead, with ``len+1`` error beats
(all-ones data with SLVERR, or with OKAY where the port's ``CTRL.ERROR_ALL_ONES`` is set). The
port's state is sampled in the cycle of the AR handshake and travels with the read, so a read
accepted just before the release is still answered locally when it reaches the read queue only
after the release. Reads accepted before containment started are handed to the port, which
answers them.

Read pieces
-----------

The outbound request engine cuts every memory AR into pieces. Each piece is a contiguous byte
range that becomes one MRd with one tag. A piece always starts and ends on beat boundaries of
its burst, and it never crosses a multiple of the port's cut size S.

S is the smaller of MRRS and the port's piece limit L. MRRS is ``128 << CTRL.MRRS`` bytes, and
it resets to 512 bytes. L is the buffer size divided by the port's usable tag count rounded down
to a power of two, but at least 512 and at most 4096 bytes. The usable tag count is the build's
tag count, at most 256 while ``CTRL.TEN_BIT_TAGS`` is clear, and ``TAG_LIMIT`` where that is
nonzero and smaller. MRRS and L are both taken from the port's registers when the AR is cut. A
root complex may issue reads smaller than MRRS, and we use that so that large MRRS values do not
cost link throughput (see the architecture specification, Budgets). S is a power of two from 128
to 4096, so a cut at every multiple of S is also a cut at every 4 KB boundary and at every MRRS
boundary.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Buffer, usable tags
     - L
     - S at MRRS 512
     - S at MRRS 4096
   * - 64 KiB, 256 tags (default build at reset)
     - 512
     - 512
     - 512
   * - 64 KiB, ``TAG_LIMIT`` 100 (rounded down to 64)
     - 1024
     - 512
     - 1024
   * - 64 KiB, ``TAG_LIMIT`` 32, or a 32-tag build
     - 2048
     - 512
     - 2048
   * - 8 KiB, 32 tags
     - 512
     - 512
     - 512
   * - 256 KiB, 1024 tags, ``TEN_BIT_TAGS`` set
     - 512
     - 512
     - 512
   * - 256 KiB, 1024 tags, ``TEN_BIT_TAGS`` clear (256 usable)
     - 1024
     - 512
     - 1024
   * - 256 KiB, 32 tags
     - 4096
     - 512
     - 4096

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Burst
     - Pieces
   * - INCR
     - The byte range from the start address to the end of the last beat, cut at every multiple
       of S.
   * - WRAP
     - The wrapping range becomes one segment, or two when the start address is not at the
       bottom of the wrap range. The first runs from the start address to the top of the wrap
       range and the second from the bottom of the range up to the start address. Each segment
       is cut at every multiple of S as for INCR.
   * - FIXED
     - One piece per beat, each re-reading the same bytes.
   * - Flush
     - One zero-length piece (see Flush reads).

Beat addresses follow AXI. Beat 0 is at the start address, which may be unaligned, and each
later beat is at the previous address aligned down to the beat size plus the beat size. A narrow
beat (ARSIZE below the bus width) carries only its own bytes. The piece's byte range runs from
the first byte of its first beat to the last byte of its last beat. Every piece after the first
of a segment starts at a multiple of S, which is also a multiple of RCB, so its completions may
be split exactly as those of a whole read.

Examples on a 512-bit build with L of 512 bytes:

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - MRRS
     - AR
     - Pieces (byte ranges)
   * - 512
     - INCR, 0x1000_0D80, len 7, size 6
     - 0x0D80 to 0x0DFF (2 beats), 0x0E00 to 0x0F7F (6 beats)
   * - 512
     - INCR, 0x2000_0040, len 15, size 6
     - 0x0040 to 0x01FF (7 beats), 0x0200 to 0x03FF (8 beats), 0x0400 to 0x043F (1 beat)
   * - 512
     - INCR, 0x3000_0013, len 0, size 6
     - 0x0013 to 0x003F (1 beat, 45 bytes)
   * - 512
     - WRAP, 0x4000_00C0, len 3, size 6
     - 0x00C0 to 0x00FF (1 beat), 0x0000 to 0x00BF (3 beats)
   * - 512
     - FIXED, 0x5000_0100, len 3, size 3
     - 0x0100 to 0x0107, four times
   * - 512
     - INCR, 0x6000_0002, len 3, size 0
     - 0x0002 to 0x0005 (4 narrow beats)
   * - 128
     - INCR, 0x2000_0040, len 3, size 6
     - 0x0040 to 0x007F (1 beat), 0x0080 to 0x00FF (2 beats), 0x0100 to 0x013F (1 beat)
   * - 4096
     - INCR, 0x7000_0000, len 63, size 6
     - Eight pieces of 512 bytes (8 beats each), 0x0000 to 0x01FF up to 0x0E00 to 0x0FFF
   * - 4096
     - INCR, 0x7000_0B40, len 15, size 6
     - 0x0B40 to 0x0BFF (3 beats), 0x0C00 to 0x0DFF (8 beats), 0x0E00 to 0x0F3F (5 beats)
   * - 4096
     - WRAP, 0x8000_0240, len 15, size 6
     - 0x0240 to 0x03FF (7 beats), 0x0000 to 0x01FF (8 beats), 0x0200 to 0x023F (1 beat)

On the link a verifier therefore sees one MRd per piece, with Length at most S/4 DWs, whose
address range never crosses a multiple of S. Pieces of one port are sent in the order their
reads reached the port, and the pieces of one burst in address order, except that the second
segment of a WRAP burst follows its first. A 4 KB INCR read at MRRS 4096 in the default build is
eight MRds with eight tags. Its R beats are the same 64 beats, in the same order and with
RLAST only on the last, but pieces of other IDs or ports may fall between its pieces on R.

A piece needs a free tag, a slot in the non-posted queue and a reservation of every 64-byte cell
that its byte range touches. Pieces of one port leave in the order their reads reached the port, so
the oldest piece always gets its reservation first and the buffer cannot deadlock. Each piece
keeps its own deadline and is answered on its own, so a timeout or a failed check of one piece
turns only that piece's beats into error beats.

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
register caps the tags of the port that are not free at once, quarantined tags included (0
means the build's count), while the port is running. Which free tag a piece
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

A CRS completion is handled as given in the next section.

CRS retry
---------

A device that is not ready yet answers a configuration request with CRS. What the port does
then depends on ``CTRL.CRS_VISIBLE`` and on the bytes the request covers.

When ``CRS_VISIBLE`` is set and the request is a configuration read of register 0 whose First
BE has bits 1:0 both set (ARSIZE 1 or 2 at offset 0), the CRS is shown to software. The R beat
returns OKAY with the DW 0xFFFF_0001 on its address lanes, so the Vendor ID reads 0x0001 and the
Device ID reads all ones.

Every other CRS to a configuration read or write has the request re-issued, with the same
header and tag, after ``CRS_RETRY.DELAY`` wheel ticks (see Timeouts). With P the tick period and D the delay,
the re-issue enters the non-posted queue no earlier than (D-1)·P and no later than D·P + 256
cycles after the CRS completion, and ahead of any piece that has not issued yet. The 256 cycles
cover the retry event's wait for its slot in the read-modify-write stage, behind the rest of a
received packet and up to two events ahead of it, and a full non-posted queue adds its own
wait. A delay of 0
re-issues at once. A request is re-issued at most ``CRS_RETRY.LIMIT`` times. The CRS that finds
the limit used up ends the request as a UR would:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Outcome after the last re-issue meets CRS
   * - Configuration read
     - OKAY with all-ones data
   * - Configuration write
     - B with OKAY when ``CTRL.ERROR_ALL_ONES`` is set, SLVERR otherwise

For example, with ``CRS_VISIBLE`` clear, a delay of 100 and a limit of 8, a read that meets CRS
nine times in a row is sent nine times, about 800 ticks apart in total, and returns all ones.

The tag keeps the deadline of the request's first issue through every delay and re-issue, so
the whole exchange must end within one completion timeout. A request still in its CRS delay
at its deadline times out like any other, with error beats or B SLVERR, and its tag is
quarantined (see Timeouts). Software should therefore keep ``DELAY`` times ``LIMIT`` well below
``TIMEOUT.TICKS`` (800 against 5000 at reset). A completion that arrives while the request
waits out its delay is dropped and counted as unexpected, and a containment flush in the delay
fails the request. ``CRS_CPL`` counts every CRS completion, shown, retried or final. A CRS
completion to a memory read has a status the request does not allow, so it fails the piece and
counts as malformed.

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
``REQUESTER_ID`` to the reassembly engine. A completion with another Requester ID goes to the
peer-to-peer router (see Peer-to-peer), which forwards it or drops it and counts it as
unexpected.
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
   * - Configuration read or write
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
   * - Status is SC, UR or CA, or CRS for a configuration request
     - The piece fails, counted as malformed
   * - Byte Count equals the bytes still to come
     - The piece fails
   * - Lower Address equals the expected Lower Address
     - The piece fails
   * - An SC completion carries data, and its payload fits the bytes still to come (for a
       configuration write, an SC completion carries no data)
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
   * - CA on a configuration read
     - Error on every beat
     -
   * - CRS on a configuration read
     - See CRS retry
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
each other in the same way. One ID can have at most ``2*tags - 1`` reads handed to their
targets and not yet answered, and a further read of it waits in the read queue. A held read waits aside in the read queue with the later
reads of its ID, so that ID keeps its order while reads of other IDs pass. The oldest held read
of each ID is checked against the rule, one ID per cycle in rotation.

The target for latency is at most 8 cycles from the last beat of the final completion of a
piece on the receive stream to its first R beat, when every earlier read of the ID has been
answered, the piece's posted barrier has passed (see Host read completions) and R is free. R
is free when RREADY is high and R carries no beat of another port's piece or of a piece that
the port sends ahead of this one. Where such pieces take R, the first R beat comes at the
latest in the cycle after their last beat. A port sends its pieces in the order they become ready to leave, and in one cycle a
piece that passes its barrier on arrival goes ahead of a held piece that is released. A
configuration write sends no R beat, does not make R busy and never delays a piece.

Expiries, flushes and CRS re-issues of a port share one slot with its completion beats at the
reassembly engine, one event at most every other cycle, and an event lets completion beats go
first. For every event that the engine accepts, ``rx_ready_o`` is low for one cycle at the next
TLP boundary on the receive stream, never in two cycles in a row for events, and the event
takes the slot that this leaves free. Only an event that eight completions have started ahead
of takes the slot ahead of a beat, which these gaps prevent. A completion whose payload, placed at
its address, needs one more buffer row than it has beats is followed by one cycle with
``rx_ready_o`` low while fewer than three of the port's four cell banks hold five free cells,
so that its last row can take a slot of its own. A beat refused in these cycles is taken once
``rx_ready_o`` is high again, and its latency counts from there. For example, an expiry that the
engine accepts in cycle 10, during a stream of one-beat completions, makes ``rx_ready_o`` low
in cycle 12, and every completion of the stream keeps the 8 cycles from the cycle it is taken.

The target for throughput is R at least 85% busy in the default build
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

Deadlines are kept in ticks, so a ``PRESCALER`` write (see Field rules under Register map)
changes the length of the ticks that a waiting piece has still to wait, and not its
deadline. A piece that issued before the write is failed within one tick of its deadline, no
earlier than (T-1) times the shorter and no later than (T+1) times the longer of the two tick
lengths after it issued. A piece that issues in the cycle after the access or later has the
range of the new length. For example, with T = 4 a piece that issued with a tick of 4000 cycles
is failed no earlier than 4500 cycles after it issued if 1500 is written while it waits. CRS
delays and quarantine are counted in ticks as well and change in the same way.

A timed-out piece is answered as a failure and its tag is quarantined until its deadline plus T
more ticks have passed. A late completion for a quarantined tag is dropped as unexpected. A
piece that fails the status, Byte Count, Lower Address, payload or RCB check, or meets a
completion whose Length is found broken at its last beat, is quarantined in the same way,
because more completions can follow. So is a piece failed by a containment flush, with the
exceptions given under Flush. A piece that ends with UR, CA, CRS or its
final completion frees its tag as soon as it has been answered, because nothing can follow it.
The tag counts as answered when the piece's last beat enters the port's R output buffer, so up
to three R beats of the piece can still wait for their handshake when a new piece takes the
tag.

The block relies on one limit of the device. A late completion must arrive before its tag's
deadline plus one timeout period. A completion later than that can meet a piece that has reused
the tag, and it is then checked against that piece and fails it unless its Byte Count and Lower
Address happen to match.

Host writes
===========

The front end decodes an AW by its start address in the same order and with the same windows as
an AR. Decoded writes go to their targets one at a time, in the order their AWs were accepted.
The write at the head goes once the per-ID target rule allows it and its target takes it. A
port takes an AW only with posted buffer space for the whole burst reserved, so it then takes
every W beat of the burst without waiting on its link.

W beats follow the accepted AWs in order, each burst to the target of its AW. W may arrive
before its AW, and then waits. Up to 8 writes can be handed to their targets ahead of their W.

For B the per-ID target rule counts a write from its hand-over until its B is accepted by the
host. The targets are each port's memory windows, each port's ECAM range and the local
responder, so an ID that has a configuration write open on a port holds its posted writes to
the same port until that write's B has returned. Because every ID has writes open at one
target at a time, and every target answers in order, B keeps AXI per-ID order. B from the ports
and from the local answers is merged round-robin.

An ECAM write waits at the head until its one W beat has arrived, and the front end checks it
before the port sees the write. The write must be one beat of at most four bytes (AWLEN 0 and
AWSIZE 2 or less), and its strobes must lie inside the DW that its address names. Any strobe
pattern inside that DW, none included, is handed to the port, which sends it as the First BE.
For example, a write to offset 0x44 on a 512-bit build may set only strobes 7:4.

The front end answers a write itself, after taking all its W beats, in these cases:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Write
     - B
     - Counted in ``DECODE_ERRORS``
   * - Address decodes to no window, or to an ECAM bus that no port claims
     - DECERR
     - yes
   * - ECAM write of more than one beat, of more than four bytes, or with strobes outside the
       addressed DW
     - SLVERR
     - yes
   * - To a port whose containment is active when the write reaches the head
     - SLVERR
     - no

A write already offered to a port when the port's containment starts is still handed to it,
and the port takes it and answers it.

The AW queue is one queue, so a write that waits at the head holds every write behind it, and
W with it. A write waits there for the per-ID rule, for a port without posted space, or, if it
is an ECAM write, for its W beat. Writes to other targets cannot pass it, because W beats arrive
in AW order, so passing would mean buffering the waiting burst's W (up to 16 KiB) in the front
end. The wait ends when the port frees posted space or its containment starts.

A port frees posted space only as its device returns posted credits. When a device stops
returning them, the port's posted queue head waits for credits, the posted buffer fills, and
the next write for the port stops at the head with the writes of every other port behind it.
The credit-stall error bounds that wait. Once the head has waited ``CREDIT_STALL`` cycles the
error starts containment, the ordering queues then drop the port's TLPs at one beat per cycle,
and the rows come back as the write engine reads its TLPs out. The port takes the waiting
write as soon as its rows are free and answers it (with SLVERR, because its B is loaded while
the port is contained), and the writes behind it move on. With S the value of
``CREDIT_STALL``, R the rows in the port's posted buffer and T the TLPs they hold, the AW
channel takes the next write again at most S + R + T + 32 cycles after the eop of the last
posted TLP that the port sent. For example, with S = 2000 and a buffer full of 4 KiB
full-strobe bursts at MPS 512 on a 512-bit build (256 rows in 32 TLPs), writes to the other
ports resume within 2320 cycles. No write is lost. Every write gets one B, and every write to
another port sends its TLPs as usual. ``CREDIT_STALL`` resets to 2^20 cycles (about 2 ms), so a
host that needs a shorter bound programs a smaller value.

The port's part follows. Memory writes become MWr TLPs cut at MPS, at 4 KB
and at strobe holes, and use the one-DW and QW-aligned two-DW byte-enable forms where they
apply. B returns OKAY once the last W beat is in the posted buffer. The burst takes its posted
number when its last W beat is in the posted buffer, and that number retires when the burst's
last TLP leaves, so a read issued after B waits for every TLP of the write while a read issued
before it does not wait for W.

Posted buffer
-------------

Each port buffers write data in 256 rows of ``data_bits``. A memory burst reserves ``len+1``
rows when its AW is accepted, so every legal AXI4 burst fits, including a FIXED burst of 256
full-width beats. Beats of an INCR or WRAP burst that follow one another in the same
``data_bits``-aligned row share that row, except that a WRAP burst starts a new row at its wrap
point. The rows a burst does not use return when its last beat arrives. The other rows return as the burst's TLPs leave. A port also holds at most 8
memory-write B responses and 2 configuration writes that it has not answered, and an AW waits
while none is free. The W beats of accepted bursts are always taken at once.

Write TLPs
----------

A beat carries the bytes from its address to the end of its size-aligned slot, as AXI defines
it, and strobes outside those bytes are ignored. A burst is first split into address ranges:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Burst
     - Ranges
   * - INCR
     - One range, from the start address to the last byte of the last beat.
   * - WRAP
     - The range from the start address to the top of the wrap range, then the range from its
       bottom up to the start address (only the first when the start is the bottom), as for
       read pieces.
   * - FIXED
     - One range per beat.

Each range is cut at every address that is a multiple of MPS (``128 << CTRL.MPS`` bytes, read
when the AW is accepted). Because 4 KB is a multiple of MPS, no TLP crosses 4 KB. Inside each
cut, the bytes whose strobe is set form runs of consecutive addresses, and the runs are sent
from the lowest address up:

#. A run is one MWr, from the DW holding its first byte to the DW holding its last. Its First
   BE and Last BE enable the run's bytes in those DWs, and every DW between them is full.
#. When a run ends inside the QW (aligned 8 bytes) where it starts, the MWr also takes every
   later run that ends inside that QW. Such an MWr is one DW, or two DWs at a QW-aligned
   address, and PCIe allows any non-zero byte enables in both forms.

So a burst never sends more MWr than it has runs, and a hole inside a DW can split that DW
between two MWr, each enabling its own bytes. A beat or a cut with no strobe set sends
nothing.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - Fmt and Type
     - MWr32 (0x40) when address bits 63:32 of the TLP are zero, otherwise MWr64 (0x60)
   * - TC, Attr
     - TC0, RO, NS and IDO clear
   * - Length
     - DWs from the first DW to the last (at most MPS/4)
   * - Requester ID
     - The port's ``REQUESTER_ID`` register
   * - Tag
     - Zero, with T9 and T8 clear
   * - First BE, Last BE
     - The MWr's bytes in its first and in its last DW, Last BE 0000 for a one-DW TLP
   * - Address
     - Address of the first DW

Payload bytes that the MWr's byte enables leave out are sent as zero. A burst's TLPs leave in the order of its
ranges and in address order inside a range, and the bursts of a port leave in AW order. A
burst with no strobe set sends no TLP.

Examples with MPS 128 on a 512-bit build, full strobes unless given:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Burst and strobes
     - MWr TLPs (address, Length, First BE, Last BE)
   * - INCR, 0x1000_0040, len 3, size 6
     - 0x1000_0040, 16, 1111, 1111; 0x1000_0080, 32, 1111, 1111; 0x1000_0100, 16, 1111, 1111
   * - INCR, 0x2000_0002, len 0, size 6
     - 0x2000_0000, 16, 1100, 1111
   * - INCR, 0x3000_0000, len 0, size 6, strobes on bytes 0, 1, 6 and 7
     - 0x3000_0000, 2, 0011, 1100 (QW-aligned pair)
   * - INCR, 0x3000_0000, len 0, size 6, strobes on bytes 4, 5, 8 and 9
     - 0x3000_0004, 1, 0011, 0000; 0x3000_0008, 1, 0011, 0000
   * - INCR, 0x3000_0000, len 0, size 6, strobes on bytes 0 to 5 and 8 to 63
     - 0x3000_0000, 2, 1111, 0011; 0x3000_0008, 14, 1111, 1111
   * - INCR, 0x3000_0000, len 0, size 6, strobes on bytes 0, 2 and 4 to 11
     - 0x3000_0000, 1, 0101, 0000; 0x3000_0004, 2, 1111, 1111
   * - INCR, 0x3000_0000, len 0, size 6, strobes on bytes 1 to 20 and 22 to 63
     - 0x3000_0000, 6, 1110, 0001; 0x3000_0014, 11, 1100, 1111
   * - WRAP, 0x4000_0028, len 15, size 3
     - 0x4000_0028, 22, 1111, 1111; 0x4000_0000, 10, 1111, 1111
   * - FIXED, 0x5000_0102, len 3, size 1
     - 0x5000_0100, 1, 1100, 0000, four times

In the third example the runs (bytes 0 and 1, bytes 6 and 7) both lie in the first QW, so they
share one two-DW MWr. In the sixth, bytes 0 and 2 share a one-DW MWr, while the run of bytes 4
to 11 leaves the QW and is sent on its own. In the seventh, the hole at byte 21 splits DW
0x14 between the two MWr.

B responses and posted numbers
------------------------------

When the last W beat of a memory burst is in the buffer, the burst takes the port's next
outbound posted number (see Outbound ordering), unless it sends no TLP, and its B (OKAY,
``ecam`` clear) is queued.
Memory-write B responses of a port leave in AW order, and with no B waiting ahead of it a B is
offered in the third cycle after the handshake of its burst's last W beat, whatever the link
does. These cycles are counted at the port's write engine, and the delay at the host slave's B
channel is not specified. The TLPs of a burst can leave before its
last beat has arrived, but the TLP that retires the burst's number (the one with ``seq_last``)
never leaves before the number is taken. The B register is loaded the cycle before B is
offered, and a B loaded while the port's ``contained`` is asserted carries SLVERR instead of
its response. A B already offered keeps its response. A burst accepted before containment
still takes all its W beats and still sends its TLPs, which the ordering queues discard.

Configuration writes
--------------------

An ECAM write must be one beat with its strobes inside one DW, and anything else gets SLVERR
without a TLP. It becomes a CfgWr0 or CfgWr1 chosen as for reads, with Length 1, First BE from
the strobes, Last BE 0000 and the DW as payload. It takes a tag and follows the configuration
request rules of reads: one configuration request outstanding per port, in order with the
port's pieces, and the Byte Count 4 and Lower Address 0 expected of its completion. B returns
from the completion, which must be a Cpl without data.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Outcome
     - B response
   * - SC
     - OKAY
   * - UR or CA, or CRS once its re-issues are used up
     - OKAY when ``CTRL.ERROR_ALL_ONES`` is set, SLVERR otherwise
   * - A failed check (status not allowed, Byte Count, Lower Address, a completion with data)
     - SLVERR
   * - Timeout, containment flush, or pending while the port is contained
     - SLVERR

CRS follows the rule of section CRS retry. B for SC, UR or CRS past its limit waits for the
inbound posted barrier of its completion, as a read's data and a configuration read's UR answer
do (see Host read completions), whether ``CTRL.ERROR_ALL_ONES`` makes a UR or CRS answer OKAY or
SLVERR. B for CA, a failed check, a timeout or a flush does not wait. The answer is not ordered
against reads, of its own AXI ID or another, so B can return before the R beats of a read
accepted earlier, as AXI allows. A write held at its barrier keeps its place among the held
reads, which leave in the order they completed (see Host read completions), and its answer
reaches the write engine in the cycle after it leaves.

The write engine takes the beat and hands the read engine a record (``cfg_wr``) with the AXI ID,
the address, the kind, the DW of the beat that holds the address and a First BE made of that
DW's strobes. Strobes outside the beat's bytes are ignored, as for memory writes. Records leave
in AW order. The B of a configuration write has ``ecam`` set and carries the response that the
reassembly engine returns with ``cfg_wr_done``, or SLVERR when it is loaded while the port is
contained. When a configuration answer and a memory-write B are both waiting, the configuration
answer goes first. They never belong to one ID, because the front end's per-ID rule keeps a
port's ECAM range and its memory windows apart.

Device requests
===============

Devices reach host memory with memory writes and reads, and they send MSI writes and messages.
The receive parser sorts every received TLP by class. Completions go to the reassembly engine,
posted requests (memory writes and messages) to a posted queue, and non-posted requests to a
non-posted queue. Each queue holds the table of Credit exchange and its spare room, which is
all the credits the port advertises can fill, also after a link cycle. A device that keeps to
its credits therefore stalls the receive stream only for the single cycles that the
reassembly engine asks for (see R data and order) and in the peer cases of section
Peer-to-peer, and a posted request never waits behind a non-posted request or a completion.
``rx_ready_o`` comes from a flop. It falls only while the completion path toward the
reassembly engine is full, while a queue is full because the device sent more than its credits
allow, in the peer cases of section Peer-to-peer, and for the single cycles that the reassembly
engine needs for its events and spilled rows (see R data and order). It rises in the third
cycle after reset ends.

Posted requests are handled one at a time in arrival order. Non-posted requests also leave in
arrival order, each class on its own, and a read can leave every cycle, so single-beat reads
keep the completion stream full. Every decision below is taken from the header and the global ``DMA_*`` and
``MSI_*`` registers. An address is in a window when the window's enable bit is set and the
address lies between its base and its inclusive limit, and the MSI window is checked first.
A request that acts after its posted barrier waits until every posted request that the port
received before it is visible (see Inbound ordering).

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
A write's payload reaches AXI only once the whole TLP is in the posted queue. The AW of a write
may leave while the write ahead of it still sends its payload, so W carries back-to-back writes
without an idle cycle. SLVERR or DECERR on
B raises ``DMA_AXI_ERROR``, and the write still counts as visible.

A port keeps up to 512 writes waiting for B. Its posted number waits in a FIFO until the B
returns, and a write waits to send its AW while 512 are waiting.

Ordered writes
~~~~~~~~~~~~~~

Host memory built from several slaves, each owning interleave granules of the address space,
can make a write to an idle slave visible before an earlier write to a busy one. A device
that writes a buffer and then a flag in another granule could then have its flag seen before
its data. With ``DMA_CTRL.WRITE_ORDER`` set, a device write goes to AXI only when it cannot be
reordered that way: its AW is sent when no write of its port is waiting for B, or when its
first and last byte lie in the granule of the writes that are waiting. Otherwise it waits until
every earlier write of the port has returned B. The granule is ``256 << DMA_CTRL.GRANULE``
bytes and is aligned to its size, so the reset value 4 gives 4 KiB granules.

For example, with 4 KiB granules a 512-byte write to 0x1_0000 is followed by a 16-byte write to
0x1_1000. The second write sends its AW only after the B of the first, so a reader that sees
the flag at 0x1_1000 also sees the data at 0x1_0000. A third write to 0x1_0200 then waits for
the B of the flag, and a fourth to 0x1_0240 goes straight behind the third.

The rules a test can check, with the mode on, for the writes of one port:

* When an AW is sent and writes are waiting for B, all of them and the new write lie in one
  granule.
* A write that covers two granules (possible with granules under 4 KiB) is sent only when no
  write is waiting, and the next write waits for its B.
* Writes of other ports are not affected, and reads and messages keep their posted barriers as
  before.

A change of ``WRITE_ORDER`` or ``GRANULE`` takes effect with the next AW. A write sent after
``GRANULE`` has changed waits for every write sent before the change, so software may change
either field at any time. The mode costs a B round trip each time a port's writes move to
another granule, and nothing while they stay in one.

Device reads
------------

An MRd waits for its posted barrier and is then issued as one INCR burst at its DW address,
covering every bus beat of its DWs. Before its AR is sent it takes a free read slot of its
port and room for all its R beats in the port's read buffer of 256 beats, so the R beats of a
read always find their place. The data returns in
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

Each R beat is written into the read buffer beside the other beats of its own read, whatever
beats of other reads arrive between them. A completion is whole once all its R beats have
arrived, and whole completions leave one at a time, each after it has reserved its payload DWs
and one TLP in the outbound completion queue. When any R beat of a completion carries SLVERR
or DECERR, that completion becomes one Cpl without data with CA (for SLVERR) or UR (for
DECERR), the Byte Count of the bytes left from its start and its Lower Address, and no later
completion of the request is sent. The completions before it leave with their data, and
``DMA_AXI_ERROR`` is raised once.

Completion order follows PCIe. Each completion leaves whole, with no beat of another TLP of
the inbound engine between its beats. The completions of one request leave in address order,
and completions of other requests may come between them. Completions of different requests
leave in any order, in practice the order in which they became whole. A UR or zero-length answer is
whole when its request reaches the completer, so it may pass the completions of an earlier
read still waiting for R. For example, with MPS 128 a 256-byte read A to a slow slave and a
64-byte read B to a fast slave, requested in that order, can leave as B, A0, A1 or A0, B, A1,
but never with A1 before A0, and never with B between the two beats of A0.

Inbound ordering
----------------

Every queued posted request of a port (a DMA write, an MSI write, an INTx or an error message)
takes the next inbound posted number when its last beat is received. A number retires when its
request is visible: a write when its B returns, a record when the message unit takes it, and a
dropped or zero-length write when it leaves the posted queue. Numbers retire in order, because
writes of a port return B in order and a record is offered only once every number before it has
retired. A device read waits until every posted number taken before it arrived has retired,
so it never passes an earlier posted write of its port, whatever its RO and IDO bits. A
completion for a host read waits at the same numbering (see Host read completions).

While the port is contained, received TLPs are dropped and counted in ``LATE_DROPPED``, and
their credits are released. Queued requests are discarded at one header or payload beat a
cycle, and their posted numbers retire as they leave the queues. A write whose AW has gone out still sends all its W beats
and retires on its B. Reads on AXI finish, and their completions are dropped. A record not yet
taken is withdrawn and discarded. A port's ``dma_busy`` stays high until its last R or B has
returned.

Host read completions
---------------------

A completion for a host read carries the inbound posted number current at its arrival, and
the read's data is not returned until that number has retired. A completion arrives in the
cycle its first beat is taken from the receive stream, and a posted request counts before it
only when the request's last beat was taken in an earlier cycle. For example, a device write
or a message taken one cycle after the only completion of a read never holds that read, while
a write taken one cycle before it holds the read until the write's B. For a read split into several
completions, every completion without RO moves the tag's barrier to the number current at its
arrival, and a completion with RO leaves it as it was. A read whose completions all carry RO
waits for no posted write, whatever the tag's earlier use. IDO does not relax the wait. The
reassembly engine sees no posted number per requester ID, so it treats a completion with IDO
and without RO like one without IDO, which never lets it pass a posted request it should wait
for.

A read that is complete but waits at its barrier is held apart from the per-ID order, so reads
of other IDs whose barrier has passed go ahead of it. Later reads of its own ID stay behind it
in AXI order. Held reads leave in the order they completed, so one whose barrier has passed can
wait behind an earlier one for as long as that one waits. A held read goes on in the first
cycle in which it is at the front of the held reads and its barrier has passed, however many
other reads complete around it. It reaches the front no earlier than 6 cycles after its final
completion beat on the receive stream in builds with 256 tags or more, and 4 cycles with 128
tags or fewer, so a barrier that passes sooner releases it then. A read that completes in its
release cycle and does not wait for a barrier goes on in that cycle too, ahead of the held
read. Error answers never wait, with one exception. A configuration request answered UR, or CRS
past its re-issue limit, waits like data, both a read (all-ones with OKAY) and a write (B OKAY
or SLVERR, see Configuration writes). While the port is contained, every held read is released
once it reaches the front, without waiting for its barrier, and answered with an error.

Peer-bound posted requests join the source port's inbound numbering and retire when they enter
the egress posted merge with their outbound number, or are dropped.

Outbound ordering
=================

Each port sends three classes of TLP on its transmit stream: posted writes (MWr from host
writes and from peers), non-posted requests (the host's MRd, CfgRd and CfgWr, and peer
requests) and completions (for device reads through the inbound engine, and from peers). Every
class has a host source and a peer source. TLPs leave whole and one at a time, and the TLPs of
one source leave in the order that source gave them.

Ordering
--------

A posted write is earlier than a non-posted or completion entry when its posted number was
taken in an earlier cycle than the one in which the entry was queued. A host write burst takes
its number when its last W beat is in the posted buffer (its ``posted_take`` pulse) and a peer
write in the cycle its first beat enters the queue, so a number taken in the same cycle as an
entry is queued does not bind that entry.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Later TLP
     - Relation to an earlier posted write on the same port
   * - Posted write
     - Stays behind it when both come from one source. Writes of the host and of a peer are
       not ordered against each other
   * - Non-posted request
     - Never passes it. With IDO set it waits only for writes whose Requester ID equals its own
   * - Completion
     - Never passes it, unless RO is set, or IDO is set and the write's Requester ID differs
       from the completion's Completer ID

Host writes carry the port's ``REQUESTER_ID``. Posted writes never wait for non-posted
requests or completions, and completions never wait for non-posted requests, because every
class has its own queue and its own credits. The recent peer requester IDs sit in a table of
four, and an IDO entry whose ID is not in it waits for every peer write up to the newest one of
an ID that has left the table. For example, once four other peers have written since peer
0x0200 last did, 0x0200 has left the table, and an IDO read from 0x0200 waits for every peer
write up to the last one of 0x0200, whatever their IDs.

A host write burst keeps one number, which retires once its last TLP (marked ``seq_last``) has
entered the transmit register, because every later TLP follows it on the link. A peer write
retires its own number in the same way.

The table orders the TLPs that are sent. A posted write that containment discards, at the head
of AW or in the ordering queues, never reaches the link, so it holds back no later request or
completion (see Containment).

Arbitration
-----------

Between TLPs the port picks among the classes whose head has passed its posted barrier and has
credits, round-robin by TLP starting from the class after the last one sent. A class whose head
is ready therefore waits for at most two TLPs of the other classes, and a steady stream of
posted writes cannot starve reads or completions. Within a class the host and the peer source
take turns by weighted round-robin by TLP. A source of weight w sends w TLPs per round, and a
weight of 0 counts as 1. The weights are the ``HOST`` and ``PEER`` fields of the port's
``ORDER_WEIGHT`` register, both 1 at reset.

A class can send TLPs back to back at the full beat rate, because the credit test made after a
TLP is picked also covers one more TLP of the largest payload (512 bytes). When credits run
short, the next TLP of that class waits one cycle for a fresh test.

Queues and the completion buffer
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Queue
     - Size
     - Backpressure
   * - Host non-posted
     - 16 requests
     - The read engine issues a piece only with a free slot
   * - Peer non-posted
     - 4 requests of one beat
     - Ready to the router
   * - Host and peer posted
     - None of their own
     - The write engine's posted buffer holds host writes, and peer writes wait in the router
   * - Inbound completions, peer completions
     - 8 KiB each (128 lines of 64 bytes on a 512-bit build, 256 lines of 32 bytes on a
       256-bit build)
     - Reservation

A completion source reserves all the completions of one request before it sends the request
onward, with ``reserve_valid``, the payload DWs (``reserve_dws``) and the number of completions
(``reserve_tlps``) held until it is taken. A completion of d payload DWs takes at most d divided
by the DWs of a beat, rounded down, plus one line, so the buffer counts reserved DWs and
completions. The held bound of a buffer is

   floor(reserved DWs / beat DWs) + reserved completions,

and it never exceeds the lines of the buffer. ``grant`` leaves a register for both sources, so
a source's request never reaches its own grant in the same cycle. The two sources use it in
different ways.

* The inbound engine reserves one completion at a time, of at most 128 DWs (MPS 512 bytes).
  Its ``grant`` is high in a cycle when the held bound of the cycle before left room for two
  such completions, that is, when it was at most the lines of the buffer minus
  2 x (128 / beat DWs + 1). A request is taken in every cycle in which ``reserve_valid`` and
  ``grant`` are both high, so one completion can be reserved every cycle. ``grant`` may be high
  with nothing shown, and it is high in the first cycle after reset.
* The router reserves whole peer reads, which may need the whole buffer. A request is compared
  in the cycle it is shown and is taken when

     floor((reserved DWs + requested DWs) / beat DWs) + reserved completions + requested
     completions <= lines of the buffer,

  and ``grant`` is then high in the next cycle. The request is still shown in that cycle and is
  not taken again, so a peer reservation takes two cycles at least.

A beat frees its DWs when it leaves the queue toward the transmit register or is dropped, and a
last beat frees its completion. The ``unused`` pulse returns the DWs and completions of a
reservation that will never be sent, for example after an AXI error or containment. A source
must never send a completion it has not reserved, and an assertion checks that no beat is
refused. For example, on a 512-bit build a peer reservation of 32 completions of 48 DWs fills
the 128 lines exactly, while the inbound engine's ``grant`` falls once the held bound passes
110 lines (222 of 256 lines on a 256-bit build). With no beat leaving the queue it then takes
29 completions of 48 DWs, one a cycle, and holds the 30th. The two completion sources have separate buffers, so a
stalled peer cannot hold completions of the port's own device.

Credit-stall pulse
------------------

A class head that has passed its barrier counts the cycles it waits without credits. When the
count reaches ``CREDIT_STALL`` the port raises ``credit_stall`` for one cycle, on the next
cycle, once per wait. The count restarts when the head gets its credits, and it does not run
while the port is contained. ``CREDIT_STALL`` 0 turns the check off. The pulse is the port's
``CREDIT_STALL`` error, fatal at reset, so a device that stops returning credits cannot hold
the host slave for longer than the limit.

Containment of the queues
-------------------------

While ``contained`` is high no TLP is picked. The beat already in the transmit register stays
on offer until it is taken, so a TLP on the link can be cut after that beat, and the data link
layer, which containment disables, discards it. If ``link_up_i`` is low while ``contained`` is
high, the beat is withdrawn instead, one cycle later, because a data link layer that is down
takes nothing and the flush waits for an empty transmit register. Every queue drops one beat per cycle and every
source is taken in every cycle it offers a beat, so no source stalls. A TLP cut at the start of
containment is dropped up to its last beat even if containment ends first, and also when its
source offers none of the rest while the port is contained. A dropped host burst
retires its number at its ``seq_last`` beat and a dropped peer write at its last beat, so
nothing queued after release waits for them. Lines of dropped completion beats are freed at
once.

``queues_empty`` is high when every queue and the transmit register are empty, every posted
number has retired and no completion source is in the middle of a TLP. Reservations of
completions that have not arrived yet do not count.

Messages, peer-to-peer and containment
======================================

Messages and interrupts
-----------------------

MWr requests in the MSI window become ``IRQ_MSI`` records after their posted barrier.
Assert_INTx and Deassert_INTx set a level per port and pin, and the pin's level is the OR across
ports. A port's levels are held at zero while its link is down or it is contained, and an INTx
message that arrives then is ignored. ERR_COR, ERR_NONFATAL and ERR_FATAL are logged in the
port's error block as they arrive and forwarded with the source's requester ID once their posted
barrier has passed. The inbound engine reports the message two cycles after its last beat is
taken, whatever waits ahead of it in the posted queue. For example, an ERR_FATAL behind writes
that cannot send their AW is logged at once and starts containment where
``CONTAIN_CTRL.FATAL_MSG`` is set. The writes that have not sent their AW are then dropped, and
the record follows once the writes that did have their B.
Block events, a logged error or a change of containment state, emit ``IRQ_EVENT`` records where
enabled.

The unit sends an ``IRQ_INTX`` record whenever a pin's level differs from the level it sent last
for that pin, so the records of one pin alternate between 1 and 0, starting with 1 after reset.
With the stream free, a change of a pin leaves as a record two cycles after the message that
caused it.

A record leaves when it is offered, that is, in the first cycle in which ``irq_valid_o`` is high
with it. An ``IRQ_INTX`` record carries its pin's level as set by the messages
that reached the unit up to two cycles before it is offered, and a pin whose level then equals
the level it sent last is not offered. Once offered, the record stays on the stream unchanged
until it is taken, as Signal conventions require. While the stream is held, changes of a pin
therefore merge into the pin's next record, and a pin that is back at the level it sent last
by the time the stream can offer it sends nothing. In a cycle with no record on the stream,
every pin's level, taken the same way, equals the level it sent last.

For example, with ``irq_ready_i`` low and an MSI record on offer, an Assert_INTA followed by a
Deassert_INTA sends no record. With ``irq_ready_i`` low and nothing on offer, the Assert_INTA
record is offered at once, because a source never waits for ready, so the same pair sends 1 and
then 0.

The message records of every port, the event records of every port and the INTx pins take turns
at the record stream round-robin. A full stream holds the sources back and never drops a record,
and no port waits for another port's records. MSI and error message records and event records
leave in the order each port handed them over. The inbound engine may withdraw an MSI or INTx
record that is still waiting when its port is contained, from the first cycle of containment on,
and retires its inbound number then. An error message that arrived before containment started
keeps its record, which leaves after its posted barrier also while the port is contained, so the
record of an ERR_FATAL is not lost to the containment it starts. An error message that arrives
while the port is contained is neither logged nor forwarded.

Peer-to-peer
------------

The router is shared by all ports. A device request whose address falls in a memory window of
another port goes to that port's ordering queues, posted requests to its posted merge and reads
to its peer non-posted queue, with the requester's ID, tag and every header bit unchanged. A
completion whose requester bus lies in another port's range from ``SECONDARY`` to
``SUBORDINATE`` goes back to that port's peer completion queue, also unchanged. For example,
with port 2's window at 0x3_0000_0000 to 0x3_0FFF_FFFF, an MWr from a device below port 0 to
0x3_0000_1000 leaves port 2 as the same MWr, and a CplD that port 2's device returns for
requester 0x2000 goes out of the port whose buses include 0x20.

Decode
~~~~~~

The receive parser of each port hands the router the address of every memory request and gets
the decode result one cycle later. The address is compared with both windows of every other port,
and the lowest port wins where windows overlap. A port's own windows never hit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - What the parser does
   * - ``hit`` low
     - The request is not a peer request and goes on to the host DMA window decode
   * - ``hit`` and ``allowed``
     - The request goes to the router with ``target``
   * - ``hit`` without ``allowed``
     - The pair is disabled in ``PEER_ENABLE``. The request gets UR like any other unsupported
       request, a read a UR completion from the inbound engine and a write nothing

Only memory reads and writes are peer requests. A peer read is one beat (header only). A
refused read is answered as a memory read that misses every inbound window, so its UR
completion carries the Byte Count and Lower Address of its first completion. A refused request
is counted by the inbound engine as an unsupported request, in
``DECODE_ERROR`` of the port and as ``UNSUPPORTED_REQ`` in its error block. A peer-bound write
still takes an inbound posted number (see Containment, enables and numbering) and holds an entry
of the inbound posted queue without its payload, so its header and data credits are released
when its number retires. A TLP whose later beats break its Length is handed on whole with its
last beat marked bad, counted as malformed by the parser, and dropped by the router.

A peer read waits in the parser's peer read queue until the router's source queue of its port
takes it, and the parser releases the read's header credit at that moment. The peer read queue
holds 38 reads, the 32 non-posted header credits that the port advertises, the 4 spare headers
of Credit exchange and two more on their way in, so a device that keeps to its credits never
fills it. Its completions and posted
requests therefore pass its waiting peer reads on the receive stream, however long the router
holds them for a table entry, a reservation or the egress port. The reads leave in arrival
order as entries and reservations come free. The reads in the queue keep their credits, so
the device has fewer non-posted credits left for its other requests while they wait. For
example, when the device below port 0 sends 24 reads of 4 KiB to port 1, one read is forwarded
(its reservation fills port 0's peer completion buffer), two wait in the router's source queue
with their credits released, and 21 wait in the parser's queue holding 21 credits. The CplDs
of port 1's device for the forwarded read still enter port 1's receive stream, even while port
1's own device also has 4 KiB reads waiting for port 0.

The parser's queues of peer writes and peer completions hold four beats each and drain only as
fast as the router's source buffers take them. Besides the cases in Device requests,
``rx_ready_o`` therefore also falls while a peer-bound write waits for its egress port, and
for a few cycles at a time while peer completions arrive faster than the router forwards them
(see Peer reads).

Interfaces
~~~~~~~~~~

The router sits inside the block, and the signals below connect it to each root port. None of
them is a port of the block.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Signals (per port)
     - Direction
     - Content
   * - ``decode_addr``, ``decode_hit``, ``decode_allowed``, ``decode_target``
     - in, out
     - Window decode, result one cycle after the address
   * - ``posted``, ``posted_target``, ``posted_bad``
     - in
     - Peer-bound writes from the port's parser, valid/ready, target held on every beat, and the
       last beat marked bad when the parser found the Length broken
   * - ``posted_retire``
     - out
     - Pulse per peer-bound write that entered the egress ordering queues or was dropped, in
       arrival order, for the source port's inbound numbering
   * - ``np``, ``np_target``
     - in
     - Peer-bound reads, one beat each
   * - ``cpl``, ``cpl_bad``
     - in
     - Completions from the port's parser whose requester ID is not the port's own
   * - ``peer_posted``, ``peer_np``, ``peer_cpl``, ``peer_cpl_reserve_*``, ``peer_cpl_grant``,
       ``peer_cpl_unused_*``
     - out, in
     - The port's ordering queue inputs (Outbound ordering)
   * - ``contained``, ``tick``
     - in
     - The port's containment level and its timer wheel tick
   * - ``unexpected_cpl``, ``timeout``
     - out
     - Pulse per completion dropped without a matching entry (at the completing port) and per
       peer read that timed out (at the requester port). The port counts them in
       ``UNEXPECTED_CPL`` and ``TIMEOUT`` and logs them as errors of the same kinds, an
       unexpected completion with its header and a timeout with a zero header

The router reads the windows, bus range, ``REQUESTER_ID`` and ``TIMEOUT.TICKS`` of each port
from the port settings.

Arbitration and order
~~~~~~~~~~~~~~~~~~~~~

Writes and completions are buffered whole before they are offered to the egress port, in a
buffer of two largest TLPs per source and class. A TLP that its source stops halfway therefore
never holds an egress merge. At each egress port and for each class, every other port is a
source of a weighted round-robin by TLP, with the weight the egress port's ``PEER_WEIGHT``
gives it (0 counts as 1). The router's own answers (see below) are one more completion source
of weight 1. The winner feeds the port's single peer input, which the ordering queues weigh
against the host. With weights 1 and 7 for two busy sources, the second gets 7 of every 8
TLPs.

Each source keeps one queue per class, so the TLPs from one port to another leave in arrival
order within each class. A write that waits for a busy egress port also holds the later
writes of its source to other ports, as a switch ingress queue does.

Peer reads
~~~~~~~~~~

Each requester port has a table of 32 peer read entries, so 32 peer reads may be outstanding per
requester port. An entry holds the requester ID, tag, remaining bytes, the next expected Lower
Address, the payload DWs and completions it still holds reserved, the deadline, the target
port and the TC and attributes of the read.

A read is forwarded only when an entry is free and its worst case is reserved in the requester
port's peer completion buffer (DR-2). The worst case is the read's Length in payload DWs and
one completion per 64-byte block that the read touches, because a completer may end a
completion at every 64-byte Read Completion Boundary. The router asks the ordering queues with
``peer_cpl_reserve_valid``, ``peer_cpl_reserve_dws`` and ``peer_cpl_reserve_tlps`` held until
``peer_cpl_grant``, exactly as the inbound engine reserves its completions (see Queues and the
completion buffer), and the read at the head of the requester port's peer read queue takes an
entry with that reservation. The same reservation covers the router's own answer, a completion
without data, because a read that is answered has at least one completion left. A grant that
the head can no longer use, because the requester port was contained or the head changed, is
given back at once.

A forwarded completion uses its payload DWs and one completion of the entry. An entry that ends
gives back what it did not use with ``peer_cpl_unused_valid``, ``peer_cpl_unused_dws`` and
``peer_cpl_unused_tlps``, and an answered entry keeps the completion of its answer. The ordering
queues free the rest as the beats leave. Several entries can end in one cycle, so the router
adds up what is owed and gives it back over the following cycles.

The largest read, 4 KiB on a 64-byte boundary, reserves 1024 DWs and 64 completions, which is
floor(1024 / 16) + 64 = 128 lines and fills an empty buffer of a 512-bit build exactly, so every
legal read is forwarded once the buffer has drained. For example, a 128-byte read at address
offset 0x20 has Length 32 and touches three 64-byte
blocks (0x00, 0x40 and 0x80), so it reserves 32 DWs and 3 completions, which hold
floor(32 / 16) + 3 = 5 lines of a 512-bit build. If the completer returns it in one CplD of 32
DWs, the entry ends with 0 DWs and 2 completions unused and gives them back. If the read times
out after a first CplD of 8 DWs (0x20 to 0x3F), the CA answer uses one more completion, and
24 DWs and 1 completion go back.

A completion is forwarded when it matches a waiting entry by requester ID, tag and completing
port, its Byte Count equals the remaining bytes, its payload DWs fit in what the entry holds, it
leaves the entry at least one completion unless it is the last, and, for a successful
completion, it carries data and its Lower Address is the expected one. A completion with a status other than SC ends the entry and is
forwarded, whatever its Lower Address, because completers differ in what they put there. Any
other completion is dropped whole and counted in ``unexpected_cpl`` at the completing port, and
the entry keeps waiting. While the requester port is contained, its completions are dropped
without a count. Once the port runs again, a completion for an entry that is still quarantined
is counted in ``unexpected_cpl`` at the completing port.

The first beat of a completion waits one cycle at the head of its source buffer while its entry
is looked up, and is checked and offered to the egress port in the next cycle. The checks use
the entry as it was looked up, which stays current because only completions of the same
completing port change it. An entry that the hand ends in that cycle no longer waits, so the
completion is dropped. One completing port therefore forwards at most one completion every two
cycles when its completions are one beat long (64-byte completions on a 512-bit build), and a
completion of n beats takes n + 1 cycles.

A hand visits one entry per cycle and ends an entry in one of three ways:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Deadline passed (the requester port's ``TIMEOUT.TICKS`` in wheel ticks since the read
       was forwarded)
     - The requester gets a Cpl with CA for the remaining bytes, ``timeout`` pulses, and the
       entry is quarantined
   * - Target port contained
     - The requester gets a Cpl with UR for the remaining bytes, and the entry is quarantined
   * - Requester port contained
     - No answer (the port's queues drop everything), the whole reservation is given back, and
       the entry is quarantined

An answer carries the target root port's ``REQUESTER_ID`` as Completer ID, the entry's
requester ID, tag, TC and attributes, the remaining bytes as Byte Count and the expected Lower
Address, so the device sees a normal completion ending its request (DR-16). A quarantined entry
drops every completion for its requester ID and tag from its target port until the requester
port's timeout has passed once more, and is then free. This holds even when the device has
reused the tag for a new read that waits in another entry (DR-38). For example, after a 128-byte
read with tag 20 to port 1 times out, a new read with tag 20 to port 1 gets no completion until
the quarantine ends, and times out in turn, because a late completion of the first read would
pass every check of the second. The hand visits every entry within 32 cycles, and the wheel tick
is at least 64 cycles, so a timeout fires within one tick of the programmed value. When a target
port is contained, the hand fails every entry waiting for it within those 32 cycles, and each
answer leaves one cycle after its entry failed while nothing else waits for the requester's
egress port, so a full table's last answer leaves within about 35 cycles.

Peer throughput
~~~~~~~~~~~~~~~

A peer write waits for nothing but space in the router and posted credits at the target port,
so a stream of peer writes between two otherwise idle ports is limited by the links and by the
share that the egress merges give it, never by the target's latency. Each write is buffered
whole at its source before it is offered to the egress port, which adds about one TLP time of
latency but costs no throughput while the next write arrives into the second buffer.

A peer read holds its table entry and its reservation from the cycle it is forwarded until its
last completion has left the requester port, which is the target's latency plus about 50
cycles. Two limits of the requester port cap the reads it has outstanding: its 32 table entries,
and the 8 KiB of its peer completion buffer, into which every read reserves its Length and one
completion per 64-byte block. With L the target's latency in cycles and N the reads that fit,
the requester port receives about N times the read size per L + 50 cycles. At 2 us (1066
cycles) on a 512-bit build:

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 20 20

   * - Read (aligned)
     - Lines reserved
     - Reads the reservation holds
     - Reads outstanding
     - Bytes per cycle (share of the 59.1 the link carries)
   * - 64 bytes
     - 1 + 1 = 2
     - 64
     - 32 (table)
     - 1.8 (3.1%)
   * - 128 bytes
     - 2 + 2 = 4
     - 32
     - 32 (both)
     - 3.7 (6.2%)
   * - 256 bytes
     - 4 + 4 = 8
     - 16
     - 16 (reservation)
     - 3.7 (6.2%)
   * - 512 bytes
     - 8 + 8 = 16
     - 8
     - 8 (reservation)
     - 3.7 (6.2%)
   * - 4 KiB
     - 64 + 64 = 128
     - 1
     - 1 (reservation)
     - 3.5 (5.9%), its 64 beats adding to the hold

From 128 bytes up the reservation is the limit, so more table entries would not raise peer
reads of any size but 64 bytes. The reservation holds no more than 4 KiB of payload at a time,
because half of its lines are kept for the worst-case count of completions. The link needs
about 63 KB in flight at 2 us, which is 123 reads of 512 bytes. Reads near the link rate would
therefore need a peer completion buffer of about 128 KiB per requester port (twice the data in
flight, for the same reason) and a table of about 128 entries.

That buffer is not built. It would add to every port a second completion buffer, twice the
size of the port's 64 KiB reassembly buffer, for a path that the requirements give no
throughput target, so peer reads stay at about 6% of the link at 2 us. Peer writes, which do
not wait for the target, fill the link. ``make target-peer-throughput`` measures peer writes and
reads of 512, 256 and 128 bytes, with a target that answers every read after 2 us.

Containment, enables and numbering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write to a contained port is dropped and a read to one is answered with a UR completion
without data, Byte Count the request's bytes, from an entry that is freed as soon as the answer
has left. The router checks ``PEER_ENABLE`` again when a request leaves its source queue, so a
request decoded just before its pair was disabled is treated as a request to a contained port
and counted nowhere. TLPs of a contained
source are dropped whole, including TLPs buffered before containment whose first beat has not
yet left the router and one whose tail arrives after release. No egress port waits for a contained one, because a dropped TLP is
removed at one beat per cycle and a contained port's ordering queues take every beat offered
to them.

A peer-bound write retires its source port's inbound number when its first beat enters the
egress port's ordering queues, which is where it takes its outbound number, or when it is
dropped (DR-17). Each of the router's three TLP outputs ends in an input slice of the ordering
queues, and a beat enters when its slice takes it, before the merge picks it and before the class
has credits for it. A slice takes a beat while it holds at most one, or at most two while the
egress port is contained, so a write held behind a full slice has not entered. The pulses of one
port come in the order the writes arrived.

After reset every pair is disabled and every weight is 1, the tables are empty and the router
holds no reservation. The router's input readies follow its buffer space during reset, so its sources
must be held in reset with it, as they are in the block.

Containment
-----------

Containment takes a failing port out of service without touching the other ports. Any of these
starts it:

* an unmasked error of fatal severity (see Port error and containment block), which at reset is
  a receive overflow, a credit stall or link down while running,
* an unmasked ERR_FATAL message while ``CONTAIN_CTRL.FATAL_MSG`` is set, as it is at reset, or an
  unmasked ERR_NONFATAL message while ``CONTAIN_CTRL.NONFATAL_MSG`` is set,
* a write of 1 to ``CONTAIN_CTRL.TRIGGER``.

The port then goes from running to flushing to contained, and back to running when software
releases it. ``CONTAIN_STATUS`` shows the state and ``CONTAIN_COUNT`` counts the entries into
flushing. A trigger while the port is flushing or contained has no further effect. Containment
is not a reset, and the tag tables, the sequencer, the DMA slots and the posted numbering keep
running through it. ``link_disable_o`` rises three cycles after a unit reports a fatal error,
two cycles after the access phase of the ``TRIGGER`` write and four cycles after ``link_up_i``
falls. The receive parser reports one cycle after the beat that shows the error, the credit
manager two cycles after the sop beat of an overflowing TLP, and the inbound engine two cycles
after the last beat of an error message.

While the port is flushing or contained, ``link_disable_o`` is high and every unit of the port
sees its containment flag. The flag is the same register for every unit, so the reassembly
engine sees it in the cycle the inbound engine first may retire a discarded posted number.

.. list-table::
   :header-rows: 1
   :widths: 24 60 16

   * - Unit
     - While the port is flushing or contained
     - Built
   * - Containment walk
     - Injects a flush into every waiting tag, as described below
     - yes
   * - Reassembly engine
     - Answers every pick of a tag for R with error beats. A complete tag at the head of its
       ID goes to R without waiting for its posted barrier, because it is answered with an error
       anyway. A flushed tag is quarantined unless no completion for it can arrive (see
       Flush). The port has strict priority at the R merge
     - yes
   * - Message unit
     - Holds the port's INTx levels at zero
     - yes
   * - Front end
     - Answers new requests to the port itself (see Address decode and Host writes), reads
       with error beats and writes with SLVERR, and counts none of them in ``DECODE_ERRORS``.
       Reads that it accepted for the port and writes that it offered to it before
       ``contained`` rose are still handed to the port, so a port keeps taking reads and writes
       while it is flushing or contained and answers them with errors
     - yes
   * - Receive parser
     - Drops every received TLP and counts it in ``LATE_DROPPED``
     - yes
   * - Non-posted queue
     - Sends nothing and drops its queued requests, whose pieces fail through the flush
       without a TLP
     - yes
   * - Posted and completion queues
     - Send nothing. Queued posted writes are discarded and their posted numbers retire, and
       queued completions are discarded
     - yes
   * - Write engine
     - A burst whose AW was accepted still takes all its W beats, and its B is SLVERR unless it
       was already sent. Every pending configuration write gets SLVERR
     - yes
   * - DMA master
     - Transactions already on AXI finish, their results are dropped, and their IDs stay busy
       until they return
     - yes

Flush
~~~~~

The containment unit reads the tag state flops one tag per cycle, round and round, for as long
as the port is flushing or contained. For every tag it finds waiting, or waiting out a CRS
delay, it hands the reassembly engine a flush, and the walk stops until the engine has taken it. The engine fails a tag that is
still waiting when the flush reaches its read-modify-write stage, and the failed tag is answered
through the R sequencer. A flush that finds the tag no longer waiting changes nothing. Because the
walk goes on, a piece that takes a tag behind the walk (a request that was still queued in the
port) is flushed on the next pass. A piece that takes a tag while the port is flushing or contained
does not wait for the walk, though. Its tag is handed to the engine as a flush of its own in the
first cycle in which the walk has no waiting tag to hand over, so pieces that wait for a tag
(under ``TAG_LIMIT``, for example) are answered one after another at the pace of the R channel.
``TAG_LIMIT`` does not apply while the port is flushing or contained, because none of its
requests reaches the link then.

A data link layer may keep the link up through containment, so the device can still answer a
request that reached the link before the trigger. A flushed piece is therefore quarantined as an
expired one is, until its deadline plus one timeout period, and a late completion for it is
dropped as unexpected. A completion of a request issued before the containment is never taken
for a read issued after the release. The quarantine is left out where no completion can arrive:

* A piece that took a free tag while the port was flushing or contained sent no request, and
  its tag is freed as soon as its error beats have been answered.
* Once ``link_up_i`` has been low while the port is flushing or contained, no completion of a
  request sent before can arrive, because the data link layer starts afresh. Every tag the port
  holds at that point is then freed without quarantine. A tag still to be answered is freed
  when its last beat is answered, and a tag already quarantined (by the flush, a timeout or a
  failed check) is freed when the timer hand next visits it, within one tick period, also
  after the release.

For example, a port with 40 reads outstanding whose link stays up through containment keeps
those 40 tags quarantined for up to two timeouts after the trigger, and a port whose data link
layer takes the link down gets them back within one tick period of link down.

A piece that finds no free tag while the port is flushing or contained borrows a quarantined
one, so a read that has no tag at the trigger does not wait for a quarantine to end. The piece
sends no request, and no completion can reach the reassembly engine while ``link_disable_o`` is
high once the completions received before it rose have been checked. Loans therefore start four
cycles after the port holds no such completion, in its receive FIFO or as the rest of a TLP
whose first beat came earlier. The borrowed tag never expires, the flush fails the piece like
any other piece issued while the port is contained, and once its error beats have been answered
the tag goes back to quarantine with its own end unchanged. A free tag is always taken before a
quarantined one, and no tag is lent after the release. For example, with every usable tag
flushed into quarantine and the link kept up, four reads queued behind them borrow tags as soon
as the first flushed tags have been answered, and the release still finds every flushed tag
quarantined until its own deadline plus one timeout period.

A pass is clean when every tag it visited was free or quarantined, no piece took a tag during the
pass and the ordering queues were empty throughout. A piece that takes a tag after the port is
contained makes the last clean pass stale, and the release then waits for the next one. The first clean pass ends the flush, and the
port goes from flushing to contained. At that point every host read of the port has been
answered. For example, with 256 tags and 40 tags waiting, the walk takes about 256 cycles for the
first pass, and the port is contained after the pass in which the last failed tag has streamed
its error beats.

Every tag that is waiting when containment starts leaves WAITING within 4·``tags`` + 16 cycles
of the trigger. The walk visits one tag per cycle, and while it hands over flushes one after
another the reassembly engine takes a flush at least every fourth cycle, because it takes an
event at most every other cycle and alternates between expiries and flushes. A contained port
hands no new completion to the engine, so a flush waits at most for the rest of a completion
that was being received when containment started (see R data and order). The wheel tick is at
least 2·``tags`` cycles, so with ``TIMEOUT.TICKS`` of 2 or more every read is answered within its timeout plus 64 cycles of the
trigger, as long as the host takes R.

Release
~~~~~~~

Software releases the port by writing 1 to ``CONTAIN_CTRL.RELEASE``. The write is ignored while
the port is running. Otherwise the release waits, and ``RELEASE`` reads 1, until all of these
hold in one cycle:

* the port is contained and its last pass was clean, no piece has taken a tag since that pass
  began, and no flush is waiting for the engine,
* the ordering queues are empty and the write engine has sent every burst it accepted,
* no DMA transaction of the port is outstanding, and the port's completer holds no read slot,
  read buffer line, request or completion,
* every TLP received before the last fall of ``link_up_i`` has released its credits (see Credit
  exchange).

The port counts the debt down with every release, whichever link its TLP came on, header and
data credits apart, and the last condition holds once the debt is zero. While the link is down
every held TLP is of the old link, so there it means that the port holds no TLP.

A release that waits takes effect within 2·``tags`` + 16 cycles of the cycle in which the last
of these conditions came true, because the walk must finish a whole clean pass. In the same way
the port reaches contained within 2·``tags`` + 16 cycles of its last R beat when nothing else is
pending. The port is then running again and ``link_disable_o`` falls. The port waits for link up
and for the partner's InitFC before it sends, as after any link down. A port whose link stayed
down until the release holds no TLP by then, so the new link gets the whole table. If the data link layer
never took the link down, the port goes on with the credits it had. Tags that are quarantined stay so
until their deadline plus one timeout period, unless the link went down during containment (see
Flush), and a later completion for one of them is dropped as unexpected. Software can release as soon as it has written the trigger, and the port leaves
containment by itself once it is idle.

A device write is outstanding from the cycle its port offers it to the DMA master until its B
returns, whether or not host memory has accepted its AW. For example, a write whose AW host
memory holds on AWVALID through the whole containment holds the release until host memory
has taken it and returned its B.

Release does not wait for the front end's read queue. A read accepted on AR before the trigger
that the port takes only after the release, for example one held all that time by the per-ID
target rule, reaches a running port and is answered normally, with an MRd and its data.

A read that the local responder answered because the port was contained is a read at the local
responder under the per-ID target rule, also when its answer leaves after the release. A read
of its ID accepted after the release is held until that answer has returned RLAST, and reads of
other IDs accepted behind it, two or more cycles before that RLAST, reach the port and send their
MRds first (see Address decode). For example, if ID 6 has a local answer waiting for R when the
port is released, and the host reads the port with ID 6 and after that with ID 4, and takes the
answer's RLAST two or more cycles after the ID 4 AR, the ID 4 MRd leaves first.

Every write whose B has left by the release is finished by then. A write that the front end
answered because the port was contained sends no TLP at all, and one that the port took has
sent or dropped all its TLPs, because the release waits for the write engine and the ordering
queues. A write answered SLVERR because of containment therefore sends no TLP after the
release, whenever its B leaves, and a later read does not wait for it. For example, a write
that reaches the head of AW 10 cycles before a release that finds the port idle gets SLVERR
from the front end, and a read issued after that B leaves after the release with no MWr of the
write ahead of it or behind it.

Isolation
~~~~~~~~~

No state, queue or channel of another port ever waits on a contained port. The table gives
each place where ports share something and why it cannot wait.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Shared resource
     - Rule
   * - AR and AW channels of the host slave
     - New requests to a contained port are answered by the front end, so the channel never
       waits for the port. A read whose ID has reads outstanding at the contained port waits
       for them under the per-ID target rule, and the flush bounds that wait. Such reads, and the
       reads answered locally, take entries of the shared 32-entry read queue like any other, so
       AR can stall for every port while they wait. The general case is DR-19 in the Design
       review.
   * - W channel
     - A contained port takes every W beat of the bursts it accepted.
   * - R merge
     - The contained port's error beats go first, and a port with no beat is skipped, so the
       merge never holds a beat of another port for it. Nothing reserves R bandwidth for the
       other ports, though. While the flush answers stream they get no beat, and the local
       answers to later reads of the contained port take their round-robin turn, so on a
       saturated R channel the other ports' share can fall while the port is contained.
   * - B merge
     - The contained port's write engine answers its bursts itself, and the merge takes those B
       responses round-robin like any other.
   * - DMA master
     - The contained port's transactions finish on AXI and their results are dropped. Slots are
       per port, and release waits for the port's own transactions, so the master never waits
       for the port.
   * - Interrupt record stream
     - The message unit takes the ports round-robin, and a contained port's INTx levels drop to
       zero.
   * - Registers
     - Accesses to the contained port's blocks complete with zero wait states.
   * - Peer-to-peer router
     - A request to a contained port is dropped if posted and answered with UR if not, and peer
       read entries of either port release their reservation and are quarantined.

Reset
=====

The block has one clock and one reset, so a reset is always of the whole block. ``rst_ni`` may
fall at any time and clears every control register, every queue, every tag and every credit
count at once. Outstanding reads are dropped without responses, so the host fabric and the
data link layers must be reset with the block. A TLP that the reset cuts on either stream is
never finished, and the data link layer discards it, so a beat taken at the last clock edge
before ``rst_ni`` fell still belongs to the TLP before the reset. Register fields return to
their reset values.

The reset passes a two-stage synchronizer, so the logic leaves reset at the second rising clock
edge after ``rst_ni`` rises. Every ready and valid output of the block is low while ``rst_ni``
is low, while the logic is still in reset, and in the first cycle after that, so no port
accepts or offers a transfer while the logic behind it is in reset. From then on every port
accepts transfers, or holds ready low until it can. APB completes no access in that time,
because ``apb_pready`` is low as well. ``fc_update_i`` is ignored while the logic is in reset, so
the data link layer sends InitFC no earlier than the first cycle after reset ends. The RAMs need
no initialization after reset, because the free lists start empty and
hand out never-used entries from a counter.

A root port has no reset of its own. Link down or containment takes a port out of service, and
release puts it back.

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
   * - AW decodes to no port, or to an ECAM bus that no port claims
     - DECERR on B, after every W beat
     - ``DECODE_ERRORS`` (global)
   * - ECAM write not one beat of at most 4 bytes, or with strobes outside its DW
     - SLVERR on B, after every W beat
     - ``DECODE_ERRORS`` (global)
   * - Read or write to a port whose containment is active
     - Error beats on R, or SLVERR on B after every W beat
     - None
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
   * - CRS completion, configuration request
     - See CRS retry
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
     - The second read, and every later read of the ID, waits in the read queue until every
       read of the ID at the first target has returned RLAST. Reads of other IDs pass it.
   * - Different AXI IDs, any targets
     - Order is free. Pieces of one burst may be interleaved with pieces of the other. A read
       held by the per-ID rule reaches its port after reads of other IDs accepted behind it two
       or more cycles before the RLAST that releases it (see Address decode).
   * - Different AXI IDs that share their low eight bits (ID width above 8)
     - The target rule treats them as one ID, so a read to a second target waits as above. R
       order between them is still free.
   * - Two reads of the same address from different IDs
     - Order is free. Each gets the data the device returned for its own request.
   * - Same AXI ID, writes to two targets (two ports, a port's memory window and its ECAM
       range, or a port and the local responder)
     - The second write waits at the head of AW until the host has accepted the B of every
       earlier write of the ID. Every write behind it waits too.
   * - A write to a port that has no posted buffer space for the burst
     - It waits at the head of AW, and every write behind it waits, until the port takes it or
       its containment starts. Reads are not held.
   * - A read and a write answered by the front end for a decode error in the same cycle
     - ``DECODE_ERRORS`` counts both, the second one or two cycles later.
   * - A request to a port whose containment is active
     - A read accepted on AR, or a write that reaches the head of AW, while the containment
       is active is answered by the front end, even when the read reaches the read queue after
       the release. A request accepted or offered to the port earlier goes to the port. Which of
       the two a request meets in the cycles around the rise or the fall of ``contained`` is
       free, and a test changes it only while no request for the port is on its way.
   * - A read and a write of the same address
     - With the write path, a read accepted after the write's B on the same port reaches the
       device after every TLP of the write. A read accepted before that B is free to see old or
       new data.
   * - Two write bursts to one port, any IDs
     - Their TLPs leave in AW order, and their B responses leave in AW order.
   * - A write burst whose strobes are all zero
     - It sends no TLP, takes no posted number and gets B OKAY in its turn.
   * - The posted buffer of a port has no room for a burst, or its B slots are in use
     - The AW waits until earlier TLPs of the port have left or earlier B responses have been
       taken. W beats of bursts already accepted are still taken.
   * - Two ports' windows or bus ranges overlap
     - The lowest-numbered port wins. An ECAM address wins over every memory window.
   * - The tag pool is empty, or ``TAG_LIMIT`` tags are outstanding
     - The piece waits and the pieces behind it on the port wait. Once the port takes no more
       reads, later reads for it wait in the front end's read queue while reads to other
       targets pass. AR stalls only when 32 reads wait in the queue.
   * - A piece finds no free tag while the port is flushing or contained
     - It borrows a quarantined tag (see Flush), is answered with error beats, and the tag
       goes back to quarantine with its own end. A completion received before
       ``link_disable_o`` rose is never checked against the borrowed tag.
   * - The reassembly buffer cannot hold the piece's cells
     - The piece waits until enough cells have drained, with the same backpressure.
   * - The port has no NP header credit, or its link is down
     - The MRd waits in the non-posted queue (16 entries) while its tag's timer runs, and issue
       stops when the queue is full. A piece that times out there is answered with an error,
       and its MRd is still sent once credits return. A head waits at most ``CREDIT_STALL``
       cycles before containment discards the queue, so an MRd waits at most 16 times that.
       At the reset values (2 ms against a 50 ms timeout) it is gone long before its tag
       leaves quarantine, and software that raises ``CREDIT_STALL`` must keep 16 times it below
       twice the timeout
   * - A configuration read or write while one is outstanding on the port
     - It waits for the first to be answered. Later pieces of the port wait behind a waiting
       read. A waiting write goes ahead of the head piece once the first is answered.
   * - A configuration request in its CRS delay meets a completion, a timeout or a flush
     - The completion is dropped as unexpected. A timeout or flush fails the request.
   * - A CRS re-issue and the next piece want the non-posted queue in one cycle
     - The re-issue goes first.
   * - A read complete but held at its inbound posted barrier, and a complete read of another
       ID
     - The other read is answered first whenever its own barrier has passed.
   * - A read or a completion queued behind a posted write of the port
     - It leaves after the write, with the RO and IDO exceptions of Outbound ordering
   * - Posted, non-posted and completion TLPs all ready on one port
     - Round-robin by TLP among the classes with credits
   * - Host and peer TLPs of one class on one port
     - Weighted round-robin by TLP. Order holds within each source, and order between the two
       sources is free
   * - A completion and the timeout of its tag in the same cycle
     - The timeout is applied first and the completion is dropped as unexpected.
   * - A completion and the timeout of its tag in different cycles
     - Whichever reaches the tag first decides. If the final completion came first the read
       returns its data and the timeout is ignored.
   * - A late completion for a quarantined tag
     - Dropped as unexpected.
   * - A completion, after the release, of a read flushed by containment while the link stayed
       up
     - Dropped as unexpected, because the flushed tag is quarantined. A read issued after the
       release never takes such a tag before its quarantine ends.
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
   * - A register write that changes a window, the ECAM base, MRRS, MPS or the requester ID
     - It applies to ARs accepted after the APB access completes. An AR accepted in the few
       cycles before may see either value, so a test changes such a setting only while no read
       or write is in flight to the ports concerned. The piece limit follows ``TAG_LIMIT`` and ``TEN_BIT_TAGS`` in the same way.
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
   * - A device write, then a device write to another interleave granule on one port
     - With ``WRITE_ORDER`` set the second AW waits for the first write's B. With it clear both
       AWs may be outstanding, and host memory must keep them in order.
   * - A device read waits for its posted barrier, a read slot or read buffer room
     - Later reads of the port wait behind it, and posted requests go on.
   * - A device read to a slow slave, then reads to a fast slave on one port
     - The later reads carry other ARIDs and are not held by the first. Their completions may
       leave before its completions.
   * - Containment meets a device read on AXI
     - A completion that has reserved its space is still sent (the completion queue drops it),
       the others are dropped, and the R beats are still taken.
   * - Two events of one port in one cycle
     - Each counter counts its own event. Two units reporting one kind count two, in the port
       counters and in ``ERR_COUNT``, and the log takes the unit that comes first in the order
       of the port error block.
   * - An error occurrence and a W1C or RC write of its status bit, ``ERR_FIRST.VALID`` or
       counter in one cycle
     - The write is applied first and the occurrence is kept.
   * - A trigger while the port is flushing or contained
     - No effect. ``CONTAIN_COUNT`` does not change.
   * - ``RELEASE`` written while the port is running
     - Ignored, and ``RELEASE`` reads 0.
   * - ``RELEASE`` written before the flush has finished, or while a DMA transaction of the
       port is outstanding
     - The release waits and takes effect once the port is idle (see Release).
   * - A piece takes a tag while the port is flushing or contained
     - The walk flushes it on its next visit, and the flush cannot end in the pass in which the
       piece took its tag.
   * - ``link_up_i`` falls while the port is flushing or contained
     - Not an error. It is the expected result of ``link_disable_o``.
   * - An INTx message and the containment or link down of its port in one cycle
     - The level stays zero.
   * - A pin's level changes while the record stream is held
     - Changes merge into the pin's next record, which carries the level when it is offered. A
       record already on offer does not change (see Messages and interrupts).
   * - ``STATE`` or a kind's severity changes while its ``IRQ_EVENT`` record waits
     - The record carries the value of the cycle before it is offered. A change of ``STATE``
       in that cycle is in the record and makes no second one, and a later change makes a new
       containment record.
   * - A counter write and an event of that counter in one cycle
     - The event is counted after the clear (access type RC).
