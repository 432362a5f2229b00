==========================
Tincal-RC architecture
==========================

Tincal-RC sits between the host fabric and up to eight PCIe root ports, all on one clock. The
host-side AXI ports, the peer-to-peer switch, the message and interrupt unit and the registers
are shared. Every root port has its own copy of the request, completion, credit, ordering and
error logic, so a failing port can be fenced off while the others keep running.

The heart of each port is the completion reassembly engine. Instead of a fixed buffer behind
every tag, a port keeps one pool of 64-byte cells with a free list and a linked list per tag.
A read is issued only when its cells are reserved, every completion is checked against its
tag, and whole tags are streamed to R in per-ID order. The rest of the design serves that path
or mirrors it for the other traffic classes.

::

                   +------------------------- per root port ---------------------------+
   host AR  -->  front end  -->  outbound read  -->  NP queue  -->  transmit  -->  tx TLP
   (AXI4 slave)  decode,         cut pieces,         posted         arbiter
                 per-ID rule     tag, cells          barrier           ^
                     ^               |                                 | credits
                     |               v                                 |
   host R   <--  R merge   <--  reassembly  <--  receive parser  <--  credit   <--  rx TLP
                 (round-robin    engine             (header on       manager
                  by tag)        cells, checks,      sop)
                                 R sequencer
                   +--------------------------------------------------------------------+

Every module takes one value parameter, ``Cfg`` of type ``tcl_pkg::tcl_cfg_t``, and the
request and response structs it handles as type parameters. The per-port structs are declared
once in the port wrapper with the ``TCL_TYPEDEF_*`` macros of ``rtl/tcl_typedef.svh``, so their
widths follow the build.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Unit (module)
     - Copies
     - Job
   * - Host front end (``tcl_host_frontend``)
     - 1
     - Decodes AR against the port windows and the ECAM window, keeps the per-ID target rule,
       answers undecoded reads locally and merges R from the ports
   * - Outbound read engine (``tcl_ob_read``)
     - port
     - Cuts reads into pieces at MRRS and 4 KB, builds MRd and CfgRd headers, issues a piece
       when tag, cells and queue slot are all there
   * - Tag and timeout tracker (``tcl_tag_tracker``)
     - port
     - Tag free lists, the issue table, tag state flops and the timer wheel
   * - Admission control (``tcl_admission``)
     - port
     - Counts reserved cells and grants a piece when its cells fit
   * - Completion reassembly engine (``tcl_cpl_reasm``)
     - port
     - Cell buffer, free lists, tag lists, completion checks, per-ID chains and the R
       sequencer
   * - Flow-control credit manager (``tcl_fc_manager``)
     - port
     - Transmit credit limits and tests, receive advertisement, release and overflow
   * - Non-posted queue (``tcl_np_queue``)
     - port
     - Holds request headers until their posted barrier has passed
   * - Transmit arbiter (``tcl_tx_arb``)
     - port
     - Picks posted, non-posted or completion TLPs that have credits
   * - Receive parser (``tcl_rx_parser``)
     - port
     - Decodes headers on sop, checks the request rules and sorts completions, posted and
       non-posted requests into their own paths
   * - Registers and statistics (``tcl_regs``)
     - 1
     - APB4 register file, per-port controls, counters and gauges
   * - Inbound request engine (``tcl_ib_engine``, ``tcl_ib_np_lane``, ``tcl_ib_completer``)
     - port
     - Posted and non-posted queues, device writes and reads through the DMA master, the
       inbound posted numbering, message records and the completions for device reads
   * - DMA master (``tcl_dma_master``)
     - 1
     - Weighted round-robin of the ports onto one AXI4 master, W in AW order, R and B routed
       back by port
   * - Ordering queues
     - port
     - Posted and completion queues and the inbound posted barrier (not yet built)
   * - Message and interrupt unit
     - 1
     - MSI, INTx and error messages to interrupt records (not yet built)
   * - Error detection and containment
     - port
     - Error logging and the containment state machine (not yet built)
   * - Peer-to-peer router
     - 1
     - Forwards requests and completions between ports (not yet built)

The front end is built from the AR decoder (``tcl_ar_decode``), the per-ID target table
(``tcl_id_target``), the local responder (``tcl_local_responder``) and the R merge
(``tcl_r_merge``). The outbound read engine keeps its burst cutter in ``tcl_ob_read_cut``, and
the tracker has two free lists (``tcl_tag_free_list``, tags below 256 and tags from 256 up) and
the timer wheel (``tcl_timer_wheel``). The reassembly engine is split into the read-modify-write
stage (``tcl_reasm_rmw``), the payload realigner (``tcl_cpl_align``), the cell allocator
(``tcl_cell_alloc``), the cell buffer with its link table (``tcl_cell_buffer``), the per-ID
chains and ready FIFO (``tcl_reasm_order``) and the R sequencer (``tcl_r_sequencer``). The top
level (``tcl_rc_top``) holds the reset synchronizer, the front end, the registers and one
``tcl_port`` per root port. The common blocks (FIFO, skid buffer, single-port and
1R1W RAM wrappers, DW realigner, round-robin and weighted arbiters, reset synchronizer) are
described in the common blocks document.

What passes between units
=========================

Every interface below is a valid/ready or valid-only bundle on the port's clock. The port
wrapper (``tcl_port``) wires them.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - From, to
     - Signals
     - Content
   * - Front end to outbound read
     - ``rd_req`` (``rd_req_t``)
     - ID, address, len, size, burst, flush bit and the decoded kind (memory, Type 0 or Type 1)
   * - Tracker to outbound read
     - ``free_valid``, ``free_tag``
     - Head of the free list, with the tag limit and the 10-bit rule applied
   * - Outbound read and admission
     - ``reserve_valid``, ``reserve_cells``, ``reserve_grant``
     - Cells the next piece needs, and whether they fit now
   * - Outbound read to NP queue
     - ``np_valid``, ``np_hdr``, ``np_ready``
     - The request header
   * - Outbound read to tracker, reassembly and admission
     - ``issue_valid``, ``issue`` (``tag_issue_t``)
     - The one cycle a piece takes its tag, cells and queue slot
   * - Parser to reassembly
     - ``cpl`` (``cpl_beat_t``)
     - Decoded completion header on sop and the payload beats
   * - Reassembly and tracker
     - ``entry_read_tag``, ``entry_read``, ``tag_state``
     - Issue table read one cycle after the address, and the state flops
   * - Reassembly to tracker
     - ``rmw_write``, ``pick_write``, ``retire_write`` (``tag_write_t``)
     - State writes by the three owners inside the reassembly engine
   * - Tracker to reassembly
     - ``expire_valid``, ``expire``, ``expire_ready``
     - A timeout for one tag
   * - Containment to reassembly
     - ``flush_valid``, ``flush``, ``contained``
     - A flush for one tag, and the flag that makes every pick an error
   * - Reassembly to admission
     - ``release_cells``
     - Cells freed this cycle, drained or never arrived
   * - Reassembly to front end
     - ``rd_valid``, ``rd_beat`` (``rd_beat_t``), ``rd_urgent``
     - R beats with ``tag_end`` on the last beat of each tag, and the flushing flag
   * - Reassembly to outbound read
     - ``cfg_retire``
     - The outstanding configuration read has been answered
   * - Units to registers
     - ``events`` (``tcl_port_events_t``), ``status`` (``tcl_port_status_t``)
     - Event pulses to count and gauges to show
   * - Registers to units
     - ``ctrl`` (``tcl_port_ctrl_t``)
     - Windows, requester ID, bus range, MRRS, MPS, RCB, tag limit, timeout, error mode and CRS
       settings

Interfaces of the write, ordering, inbound and containment paths
----------------------------------------------------------------

The units that complete the first release connect to the read path and to each other through
the bundles below. Payload structs come from the ``TCL_TYPEDEF_*`` macros, and every bundle is
valid/ready unless it is marked as a pulse or a level. A unit may add a signal to a bundle it
owns, and the table is updated with it.

.. list-table::
   :header-rows: 1
   :widths: 28 26 46

   * - From, to
     - Signals
     - Content
   * - Front end to write engine (per port)
     - ``wr_req`` (``wr_req_t``)
     - Decoded AW: ID, address, len, size, burst and kind (memory, Type 0 or Type 1). The port
       takes it only with posted buffer space for the whole burst reserved. An ECAM write
       reaches the port only after the front end has checked it (one beat, strobes in one DW)
   * - Front end to write engine (per port)
     - ``wr_data`` (``wr_data_t``)
     - W beats of the port's bursts, in AW order
   * - Write engine to front end (per port)
     - ``wr_resp`` (``wr_resp_t``)
     - B, with ``ecam`` naming the port's ECAM target for the per-ID rule
   * - Containment to front end, DMA master, message unit and router
     - ``contained`` (level, per port)
     - The port is flushing or contained. New host requests to it are answered locally
   * - Write engine to read engine
     - ``cfg_wr`` (``cfg_wr_t``)
     - A configuration write: it takes a tag and follows the configuration request rules of
       reads, and its CfgWr carries the DW in ``np_data``
   * - Reassembly engine to write engine
     - ``cfg_wr_done`` (``cfg_wr_done_t``)
     - The answered configuration write and its B response
   * - Write engine to ordering queues
     - ``posted`` (``posted_beat_t``), ``posted_take`` (pulse)
     - MWr TLPs in posted-number order; ``posted_take`` takes the next outbound posted number
       when a burst's last W beat is buffered, and ``seq_last`` marks the TLP that retires it
   * - Read engine to ordering queues
     - ``np`` (``np_hdr``, ``np_data``)
     - Non-posted header and, for a CfgWr, its data DW
   * - Inbound engine to ordering queues
     - ``ib_cpl`` (``tlp_beat_t``), ``ib_cpl_reserve`` (valid, ``dws``, ``tlps``),
       ``ib_cpl_grant``, ``ib_cpl_unused`` (pulse with ``dws`` and ``tlps``)
     - Completions for device requests. A device read is sent to AXI only once its whole
       completion size (payload DWs and completion count) is reserved in the outbound
       completion buffer, and the reservation is held valid until granted. ``ib_cpl_unused``
       returns the part of a reservation that an AXI error or containment leaves unsent, and
       the buffer frees the rest as completions leave
   * - Router to ordering queues (per egress port)
     - ``peer_posted``, ``peer_np``, ``peer_cpl`` (``tlp_beat_t``)
     - Peer traffic, weighted against the host's at the egress port
   * - Ordering queues to containment
     - ``credit_stall`` (pulse), ``queues_empty`` (level)
     - A queue head has waited for credits longer than the programmed limit, and every queue
       is empty
   * - Receive parser to inbound engine
     - ``posted_data`` (a payload beat), ``posted`` (``tcl_ib_posted_t``), ``np``
       (``tcl_ib_np_t``), ``posted_room``, ``np_room`` (levels)
     - Posted payload beats as they arrive, and the header of each queued request once its last
       beat is in, with its kind, a drop flag for a Length broken after sop, and for a
       non-posted request the inbound posted number at its arrival. The room levels allow the
       pushes already on their way. These are valid-only pushes
   * - Receive parser and inbound engine to reassembly engine
     - ``inbound_posted_seq``, ``inbound_visible_seq``
     - The inbound posted number taken last (from the parser) and the one retired last (from
       the engine), for the completion barrier
   * - Inbound engine to DMA master
     - ``dma_aw``, ``dma_w``, ``dma_b`` (valid-only), ``dma_ar``, ``dma_r``
     - AXI requests of the port (address and length, the master adds ID, size and burst) and
       their responses, routed back by the port number in the ID
   * - DMA master to containment
     - ``dma_busy`` (level, per port)
     - The port has an AXI transaction outstanding
   * - Inbound engine to message unit
     - ``msg_valid``, ``msg`` (``tcl_irq_record_t``), ``msg_ready``
     - MSI, INTx and error messages after their inbound posted barrier; the hand-over retires
       the message's inbound number. The port's ``msg_*`` ports carry it to the top level
   * - Containment to reassembly engine
     - ``flush`` (``tag_event_t``), ``contained``
     - A flush for one waiting tag, and the flag that makes every pick an error
   * - Containment to message unit
     - ``event`` (``tcl_irq_record_t``)
     - Block events where enabled
   * - Units to containment
     - Error pulses, one signal per kind and source, with the header of the TLP at fault
     - The containment unit counts them, logs the first unmasked header and starts containment
       on a fatal one
   * - Registers to a unit's own register block
     - ``tcl_reg_req_t``, ``tcl_reg_resp_t``
     - An APB access inside the unit's address range, answered in the same cycle

The tag issue record (``tag_issue_t``) is what a tag keeps for its checks and for the R
sequencer. It holds the tag, AXI ID, kind, flush bit, number of R beats (1 to 256), the offset
of the first beat in its cell, the beat size, whether the piece carries RLAST, the Byte Count
and Lower Address expected first, TC, attributes and the cells reserved (1 to 65).

Host read path
==============

The front end registers an AR, compares its address with every window in two halves of 32 bits,
picks the target in a second stage, and then applies the per-ID target rule. A read whose ID has
reads outstanding at another target waits there, and AR waits with it. The rule keeps AXI
per-ID order without any reorder buffer, because each port answers one ID in order.

The outbound read engine cuts the read into pieces, spending a registered stage on the cut
arithmetic because a stage at 533 MHz holds about one 32-bit add. The piece at the head issues
in the one cycle when a free tag, a cell grant and a non-posted queue slot are all present. In
that cycle the tracker pops the tag, admission adds the cells and the queue takes the header.
Pieces of a port issue strictly in order, so the oldest always holds its reservation.

The receive parser hands completions for this root port to the reassembly engine. The engine
reads the tag entry, checks the completion and writes the entry back, one completion per cycle.
The last write is forwarded to a following completion of the same tag. The payload is rotated
so that every byte lands at its address offset in a 64-byte cell. Since RCB is at least 64
bytes, every non-final completion ends on a cell boundary, so no two completions share a cell
and a partial cell can be written whole.

A cell is taken from a free list when the first beat for it arrives and is appended to the
tag's list. Completions of one tag arrive in address order, so the list is in address order.
When the final completion commits, the tag becomes complete. Each port keeps a chain of its
tags per AXI ID in issue order. A complete tag at the head of its chain enters the ready FIFO,
and the R sequencer streams its cells as R beats, freeing each cell and its reservation as it
goes. The next tag of the ID is promoted in the cycle after the head is picked, not when the
head ends, so tags of one ID stream back to back. A commit and a promotion of one tag in the
same cycle are compared directly, so the tag enters the ready FIFO exactly once. An issue to an ID in the cycle in which
the ID's picked tail is promoted past is compared directly in the same way, and the new tag
becomes the head of the chain.

Failed tags go through the same sequencer, which emits the right number of beats with an error
response and frees whatever cells the tag collected. The R merge takes whole tags from the ports
round-robin with no idle cycle between tags, and a flushing port has strict priority.

Completion-to-R budget
----------------------

Data is stored and forwarded per tag, so errors are exact. The target is at most 8 cycles from
the final completion beat to the first R beat when the ID is at its head.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Cycle
     - Stage
     - Work
   * - 1
     - Input register
     - Completion beat in the parser's output register, tag read address chosen
   * - 2
     - Tag read
     - Tag entry and state read
   * - 3
     - Check and commit
     - Checks, cell write, entry write-back, tag becomes complete
   * - 4
     - Ready FIFO
     - Complete head tag pushed
   * - 5
     - Sequencer pick
     - Tag popped, its done record (head cell and cell count) read
   * - 6
     - RAM read
     - Cell row address presented to its bank
   * - 7
     - RAM output
     - Row out of the macro
   * - 8
     - R register
     - Beat on R

The parser's output register is the input register of this budget, and the R merge adds no
register, so the sequencer's output register drives R. The count measured at the block's ports
(``cpl_to_r_latency``) is therefore this table's 8 cycles.

Completion checks
-----------------

The checks, their order and the outcome of each are given in the interface specification,
section Completion checks. They run in the read-modify-write stage in three steps. The first is
the parser's output register, which holds the beat while the tag read address is chosen, the
second reads the tag's issue record and progress entry, and the third compares the header with
both and commits. Because the completion just ahead may change the
same tag in the cycle its entry is read, the second step forms the comparisons for both
outcomes and the third picks one, so back-to-back completions of one tag need no stall.

The parser can find a completion's Length broken only at its last beat, and it flags that beat.
The flag travels with the beat, and the third step fails the tag there instead of completing it,
so no stage is added. The first step counts the beats that the Length allows, and later beats
write no cell, because they would take cells outside the tag's reservation. The cells the
completion did fill stay on the tag's list and are freed when the failed tag is answered.

The first completion of a tag takes its entry from the issue record while the tag's
first-completion flag is set, and its write-back clears the flag. An expiry or a flush that
meets a tag whose flag is still set takes an empty cell list as its base instead of the stored
entry, and it leaves the flag set until the tag is issued again. Either way a promotion never
hands the sequencer the head cell and count of the tag's previous life.

Tag states
==========

The tag state is held in flops, with one write enable per owner, because each owner moves tags
only out of its own states. That gives the state the three writes and four reads per cycle
that a RAM could not.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - State
     - Left by
     - Transitions
   * - FREE
     - Issue
     - To WAITING when a piece takes the tag
   * - WAITING
     - Read-modify-write stage
     - To COMPLETE on the final completion, to FAILED on a failed check, UR, CA, CRS, expiry or
       flush
   * - COMPLETE
     - Sequencer pick
     - To STREAMING when picked for R
   * - FAILED
     - Sequencer pick
     - To STREAMING when picked for R
   * - STREAMING
     - Sequencer end
     - To FREE after the last beat, or to QUARANTINED after a timeout or an early check failure
   * - QUARANTINED
     - Timer hand
     - To FREE once its deadline plus one more timeout period has passed

An assertion checks that no two owners write one tag in a cycle and that each owner leaves only
its own states. Timeouts, containment flushes and CRS retries enter the read-modify-write stage
as events. An event takes the slot ahead of the next received packet and holds the receive
stream for one cycle, which the margin of 34.1 against 31.5 GB/s absorbs. Every change to a tag
is then ordered with its completions, and an expiry never waits behind traffic.

Timer wheel
-----------

The wheel is a 16-bit tick counter, a deadline table written at issue and a hand that visits
one tag per cycle. The tick period is never shorter than twice the build's tag count in
cycles, so the hand passes every tag at least once per tick even when events lose it slots, and a
timeout fires within one tick of its programmed value. A waiting tag past its deadline raises an
expiry, held until the reassembly engine takes it. A quarantined tag whose deadline plus the
timeout has passed is pushed back on the free list. Deadlines are compared modulo 2^16.

Inbound path
============

The receive parser decodes every header on its sop beat, in the same cycle it accepts the beat,
and sorts the TLP. Completions for the port enter a three-entry FIFO toward the reassembly
engine, whose input side replaces the former output register, so the completion-to-R budget
keeps its eight cycles. Posted payload beats are pushed into the inbound posted data FIFO as
they arrive, and a request's header follows once its last beat is in, so the engine sees only
whole requests. ``rx_ready_o`` is a flop set from the completion FIFO's count and the queues'
room levels, and it promises room for the next beat.

The engine has two lanes, one per class, so a read waiting for its barrier or its reservation
never holds a write. The non-posted lane is its own module (``tcl_ib_np_lane``), and the window
comparison and header field helpers are shared through ``tcl_ib_pkg``. Each lane has a decode register that compares the address with the DMA and
MSI windows in two 32-bit halves, and an execute stage that combines the halves and acts on one
request. A write issues its AW and then streams its payload through a ``tcl_realign`` that moves
the DWs to their address lanes, with strobes formed after the realigner. A record waits in the
execute stage until its posted barrier has passed.

Inbound posted numbers need no table. The engine counts the posted requests it has finished
(``issued``), and a FIFO holds the number of every write still waiting for B. Because a port's B
responses return in order, the visible number is one below the oldest number in that FIFO, or
``issued`` when it is empty.

Every read of a port carries one AXI ID, so R returns in request order and each completion can
be built from a contiguous run of R beats. The completer plans one completion per cycle (start,
Byte Count, Lower Address, Length and the R beats it covers), keeping the last byte of the read
and of the current MPS block in flops so that each plan is one compare and one subtract, counts R beats into the plans,
and hands a completion to the emitter once its last beat is in. The emitter moves the payload
down to lane 0 with a second ``tcl_realign`` and puts the header beside the first beat. A
completion that met an AXI error is sent as a header without data, and the rest of its read is
skipped. Because MPS is at least 128 bytes, every cut is on a bus beat, so one R beat never
feeds two completions.

The DMA master arbitrates the ports' AW and AR requests with ``tcl_wrr_arb`` and keeps the
order of AW grants in an eight-entry FIFO that steers W. R and B pass register slices and are
routed by the port number in the top three ID bits. The master counts each port's bursts from
grant to last response, which is the port's ``dma_busy``.

Measured with ``make test TESTS=dv/unit/inbound/test_inbound.py`` (host memory answering at full
rate, completions taken every cycle), back-to-back device reads keep the completion stream busy
in every cycle from its first beat to its last:

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Reads
     - MPS
     - Completion stream busy
     - Needed for the link
   * - 128 of 512 bytes, 512-bit build
     - 512
     - 100% (1024 beats in 1024 cycles)
     - 92.4%
   * - 24 of 4 KB, 512-bit build
     - 512
     - 100% (1536 beats in 1536 cycles)
     - 92.4%
   * - 24 of 4 KB, 512-bit build
     - 128
     - 100% (1536 beats in 1536 cycles)
     - 92.4%
   * - 24 of 4 KB, 256-bit build
     - 512
     - 100% (3072 beats in 3072 cycles)
     - 92.4%

The link needs 31.5 of the 34.1 GB/s that one beat per cycle carries, which is the 92.4% in the
last column. The completion header travels beside the first beat and costs no cycle. The
non-posted lane starts a read at most every second cycle, so reads of a single beat fill at most
half of the completion stream. That rate was not measured.

RAMs
====

Every array larger than 4096 bits sits behind a RAM wrapper (``tcl_ram_sp`` or
``tcl_ram_1r1w``) that tiles it from the ASAP7 macros of least area. The fakeram macros are
single-port, and the fakeregfile macros are 1R1W with a bit write mask. In simulation the
macros are our own behavioural models (``tcl_asap7_sram_model`` and
``tcl_asap7_regfile_model``).

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Array, per port
     - Default size
     - Organization
   * - Reassembly cells
     - 1024 cells of 64 bytes
     - Four banks of single-port RAM, 256 cells each, each bank two ``fakeram7_256x256``
       macros side by side (a 256-bit build keeps two rows per cell)
   * - Cell links
     - 1024 entries of 10 bits
     - 1R1W, holding for every cell the cell two places further down its list
   * - Poison flags
     - 1024 bits
     - Flops, one per cell, written with the cell
   * - Cell free FIFOs
     - 4 of 256 entries
     - One per bank, behind a fill counter
   * - Tag issue table
     - 256 entries of ``tag_issue_t``
     - 1R1W in the tracker, written at issue
   * - Tag progress table
     - 256 entries
     - 1R1W in the read-modify-write stage, holding the remaining count, the expected Lower
       Address and the cell list (head, second, tail and count)
   * - Deadline table
     - 256 entries of 16 bits
     - 1R1W in the timer wheel, written at issue and read by the hand
   * - Done records
     - 256 entries
     - 1R1W in the sequencer, written once when a tag is done and read at its pick
   * - Tag free lists
     - 256 entries (and 768 for tags from 256 up)
     - FIFO of two interleaved 1R1W banks, so the retire and the hand can both push in one
       cycle, behind a fill counter
   * - ID chains and ready FIFO
     - One tail per AXI ID, one next tag and head flag per tag, 256 ready entries
     - Flops
   * - Outbound posted and outbound completion data
     - 8 KiB each
     - Single-port banks (not yet built)
   * - Inbound posted data
     - 200 beats of 64 bytes (328 of 32 bytes on a 256-bit build)
     - FIFO in a ``tcl_ram_1r1w``. The 8 KiB of posted data credits need 128 full beats, and
       each of the 64 posted headers can add one partial beat, plus the pushes in flight
   * - Inbound posted and non-posted headers
     - 72 and 40 entries
     - FIFOs in ``tcl_ram_1r1w``, the 64 and 32 advertised header credits plus the pushes in
       flight
   * - Device read data
     - Four completions of the largest MPS (32 beats of 64 bytes)
     - FIFO in a ``tcl_ram_1r1w`` in the completer, where R beats wait until their completion
       is whole

Each table has one writer, which is why the tag fields are split by who writes them. The done
record carries the head and second cell, the cell count and how the tag ended, so the sequencer
never reads the progress table. Because the link table skips one cell, the sequencer can start
the next link read before the previous one returns and still walk one cell per cycle. A cell write
always picks a bank that the R sequencer is not reading in that cycle, from that bank's free
FIFO, so a write and a read proceed together. The read yields for one cycle only when the bank
it wants holds the only free cells. The free FIFOs start empty and a fill counter hands out
never-used cells after reset, so the buffer needs no initialization time. The tag free lists
work the same way.

Reset and containment
=====================

The block has one clock and one reset, synchronized inside behind the reset synchronizer.
Control state is reset and nothing relies on initial values. RAM contents are not reset,
because the fill counters never hand out an entry before it has been written. Every ready output
is low in reset.

A port has no reset of its own. Containment takes a failing port out of service without
touching the others. It is not a reset, and the tag tables, the sequencer, the DMA slots and the
posted numbering keep running. The port raises link disable, stops sending requests, drops
received TLPs and injects a flush into every waiting tag. A flag that makes every pick an error
is set before any discarded posted number retires, so a complete read waiting at its barrier
cannot return OKAY after the write before it was lost. Injected flushes change only waiting
tags, so a tag that is being picked is answered once, with an error. Flushed tags skip
quarantine. Software releases the port once the flush has finished and no DMA transaction of
the port is outstanding. Containment is not yet built, and the reassembly engine already has
its flush input and flag.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - Clock
     - 533 MHz (1876 ps)
   * - Data path bandwidth
     - 64 B per cycle, 34.1 GB/s per direction
   * - Link bandwidth (Gen5 x8 or Gen4 x16)
     - 31.5 GB/s
   * - Bytes in flight at 2 us device latency
     - 2 us at 31.5 GB/s, 63 KB
   * - Reassembly buffer (default)
     - 64 KiB, 65.5 KB
   * - Hold time of a 4 KB piece at 2 us
     - About 2.22 us, so 64 KiB keeps the link about 94% busy
   * - Bytes in flight with 512-byte pieces at 2 us
     - About 64 KB, which fits
   * - MRRS at reset
     - 512 bytes
   * - R target at 800 cycles latency
     - 85% of 64 B per cycle needs about 46 KB and 180 tags of 256 bytes
   * - Event cost on the receive stream
     - One cycle per timeout, flush or retry, inside the 7.6% margin of 34.1 over 31.5 GB/s

A read holds its cells from issue until each cell drains. With 2 us of device latency a 4 KB
piece keeps its cells for the issue time, the latency, the 0.13 us its data takes on the link and
on average half of the 0.12 us the sequencer takes to drain it, about 2.22 us. The link would
then need 31.5 GB/s times 2.22 us, about 70 KB, in flight, and 64 KiB (65.5 KB) covers 94% of
that. A 512-byte piece holds its cells for about 2.03 us, so it needs about 64 KB and fits with
roughly 50 ns to spare. MRRS therefore resets to 512 bytes, and larger values remain available
where the latency is shorter.

For the R target, 800 cycles are 1.5 us. At 85% of 64 B per cycle, 54.4 bytes leave R every
cycle, and with the issue and return pipelines added about 850 cycles of data, 46 KB, must be
in flight. With 256-byte reads that is about 180 tags, within the 256 tags and 64 KiB of the
default build.

At 533 MHz a stage holds about one 32-bit add, so window decode, credit tests, byte count
arithmetic and the realigners each get a registered stage. The cell list walk sustains one cell
per cycle without a RAM read feeding its own address in the same cycle.
