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

Every unit takes the build as one value parameter, ``Cfg`` of type ``tcl_pkg::tcl_cfg_t``, and
the request and response structs it handles as type parameters. A few sub-blocks also take a
size or an index of their own from the unit that holds them (for example ``Entries`` of
``tcl_p2p_reads`` and ``Base`` and ``Count`` of ``tcl_tag_free_list``), and the common blocks
take widths and depths instead of ``Cfg``. The structs are declared with the ``TCL_TYPEDEF_*``
macros of ``rtl/tcl_typedef.svh``, those that cross the top level in ``tcl_rc_top`` and those
that stay inside a port in the port wrapper, so their widths follow the build.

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
     - Decodes AR and AW against the port windows and the ECAM window, keeps the per-ID
       target rule, queues reads per target, routes W in AW order, answers undecoded requests
       and requests to contained ports locally, and merges R and B from the ports
   * - Outbound read engine (``tcl_ob_read``)
     - port
     - Cuts reads into pieces at the cut size (MRRS or the port's piece limit, whichever is
       smaller), builds MRd and CfgRd headers, issues a piece when tag, cells and queue slot
       are all there
   * - Outbound write engine (``tcl_ob_write``)
     - port
     - Reserves posted buffer rows for each AW, packs W beats into rows, cuts them into MWr
       TLPs at MPS and strobe holes, sends early B and takes the posted numbers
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
   * - Ordering queues (``tcl_ob_order``)
     - port
     - Posted numbering, the non-posted and completion queues of the host and peer sources with
       their posted barriers, completion reservations and the weighted merge of each class
   * - Transmit arbiter (``tcl_tx_arb``)
     - port
     - Picks round-robin among the classes whose head has credits, and raises the credit-stall
       pulse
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
   * - Inbound posted barrier (``tcl_reasm_barrier``, in the reassembly engine)
     - port
     - Holds a complete host read until the inbound posted number taken at its last completion
       without RO has retired, with the numbers taken from the receive parser and the retired
       ones from the inbound engine
   * - Message and interrupt unit (``tcl_msg_unit``)
     - 1
     - INTx levels and records, and the round-robin record stream of message and event records
   * - Error log (``tcl_err_log``)
     - port
     - Error reports of the port's units, status, mask, severity, counts, first header, event
       records and the containment registers
   * - Containment (``tcl_contain``)
     - port
     - Containment state machine, link-down detection and the flush walk over the tag states
   * - Peer-to-peer router (``tcl_p2p_router``)
     - 1
     - Decodes peer windows, buffers peer writes and completions whole, arbitrates each egress
       port by weight, keeps the peer read tables and answers failed peer reads

The front end is built from the address decoder (``tcl_ar_decode``, one copy for AR and one
for AW), the per-ID target table (``tcl_id_target``, one for reads and one for writes), the read
queue (``tcl_ar_queue``), the local responder (``tcl_local_responder``), the R merge
(``tcl_r_merge``) and the write path (``tcl_host_write``), which holds the AW head, the W
router, the local write answers and the B merge. The outbound read engine keeps its burst cutter in ``tcl_ob_read_cut``, and
the tracker has two free lists (``tcl_tag_free_list``, tags below 256 and tags from 256 up) and
the timer wheel (``tcl_timer_wheel``). The ordering queues keep the posted numbering and the
table of recent peer IDs in ``tcl_ob_seq``, every queue with a barrier is a ``tcl_order_queue``
(the host one wrapped as ``tcl_np_queue``), and the transmit arbiter ``tcl_tx_arb`` sits inside
them. The reassembly engine is split into the read-modify-write
stage (``tcl_reasm_rmw``), the payload realigner (``tcl_cpl_align``), the cell allocator
(``tcl_cell_alloc``), the cell buffer with its link table (``tcl_cell_buffer``), the inbound
posted barrier queue (``tcl_reasm_barrier``), the per-ID chains and ready FIFO
(``tcl_reasm_order``, with the FIFO in ``tcl_reasm_ready``) and the R sequencer (``tcl_r_sequencer``). The top
level (``tcl_rc_top``) holds the reset synchronizer, the front end, the registers, one
``tcl_port`` per root port and the peer router. The router consists of one window decode per source
(``tcl_p2p_decode``), a landing slice and a store-and-forward buffer per source and class
(``tcl_skid`` and ``tcl_p2p_ingress``),
one peer read table per requester port (``tcl_p2p_reads``) and its register block
(``tcl_p2p_regs``). The common blocks (FIFO, read and prefetch buffers, skid buffer,
single-port and 1R1W RAM wrappers, DW realigner, round-robin and weighted arbiters, reset
synchronizer, leading-zero and population counts) are described in the common blocks document.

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
     - ``reserve_valid``, ``reserve_cells``, ``reserve_grant``, ``reserve_take``
     - Cells the next piece needs, whether they fit now, and the cycle the piece takes them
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
     - ``rmw_write``, ``pick_write``, ``retire_write``, ``answer_write`` (``tag_write_t``)
     - State writes by the four owners inside the reassembly engine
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
     - ``cfg_retire``, ``crs_reissue`` (pulses)
     - The outstanding configuration request has been answered, or must be sent again after
       CRS
   * - Reassembly to tracker
     - ``crs_wait_valid``, ``crs_wait_tag`` (pulse)
     - A configuration request has met CRS and waits out its delay in RETRY
   * - Units to registers
     - ``events`` (``tcl_port_events_t``), ``status`` (``tcl_port_status_t``)
     - Event pulses to count and gauges to show
   * - Port to registers
     - ``stats`` (``tcl_port_stats_t``)
     - One registered pulse per TLP sent or received, with its class and payload bytes, and
       the write engine's AW and B handshakes
   * - Registers to units
     - ``ctrl`` (``tcl_port_ctrl_t``)
     - Windows, requester ID, bus range, MRRS, MPS, RCB, tag limit, timeout, error mode, CRS
       settings and the egress weights of the ordering queues

Interfaces of the write, ordering, inbound and containment paths
----------------------------------------------------------------

The write, ordering, inbound and containment units connect to the read path and to each other
through the bundles below. Payload structs come from the ``TCL_TYPEDEF_*`` macros, and every bundle is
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
       reaches the port only after the front end has checked it (one beat of at most four
       bytes, strobes inside the DW that the address names)
   * - Front end to write engine (per port)
     - ``wr_data`` (``wr_data_t``)
     - W beats of the port's bursts, in AW order
   * - Write engine to front end (per port)
     - ``wr_resp`` (``wr_resp_t``)
     - B, with ``ecam`` naming the port's ECAM target for the per-ID rule
   * - Containment to front end, DMA master, message unit and router
     - ``contained`` (level, per port)
     - The port is flushing or contained. New host requests to it are answered locally. The
       port still takes the reads and writes that the front end had queued for it or offered
       to it before, and answers them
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
       when a burst's last W beat is buffered, and ``seq_last`` marks the TLP that retires it.
       ``seq_last`` is set on every beat of that TLP
   * - Write engine to containment
     - ``write_idle`` (level)
     - Every reserved buffer row is back and every TLP read from the buffer has left, so no
       write of the port is still inside it
   * - Read engine to ordering queues
     - ``np`` (``np_hdr``, ``np_data``)
     - Non-posted header and, for a CfgWr, its data DW
   * - Completer to ordering queues
     - ``ib_cpl`` (``tlp_beat_t``), ``ib_cpl_reserve`` (valid, ``dws``, ``tlps``),
       ``ib_cpl_grant``
     - Completions for device requests. Each completion reserves its payload DWs and one TLP
       in the outbound completion buffer just before its first beat is sent, and the
       reservation is held valid until taken or until containment drops the completion.
       ``ib_cpl_grant`` is a flop of the ordering queues that says a completion of 128 DWs
       fits, and the reservation is taken in a cycle where it and the valid are both high. The
       buffer frees the space as the completion leaves. The host source's ``ib_cpl_unused``
       input is tied off, because nothing is reserved that is not sent
   * - Router to ordering queues (per egress port)
     - ``peer_posted``, ``peer_np``, ``peer_cpl`` (``tlp_beat_t``), ``peer_cpl_reserve``
       (valid, ``dws``, ``tlps``), ``peer_cpl_grant``, ``peer_cpl_unused`` (pulse with ``dws``
       and ``tlps``)
     - Peer traffic, weighted against the host's at the egress port. A peer non-posted request
       is one beat, and a peer write takes its posted number when its first beat is taken.
       ``peer_cpl_grant`` is a flop that rises in the cycle after the reservation it takes. A
       peer read is forwarded only once its worst case (its Length in DWs and one completion
       per 64-byte block it touches) is reserved in the buffer of its requester port, and that
       reservation also covers the router's own answer. An entry that ends returns what it did
       not use through ``peer_cpl_unused``. For example, a 128-byte read at offset 0x20 reserves
       32 DWs and 3 completions, and when it comes back in one CplD, 2 completions are returned
   * - Receive parser to router (per port)
     - ``decode_addr``, ``decode_hit``, ``decode_allowed``, ``decode_target``, ``posted``,
       ``posted_target``, ``posted_bad``, ``np``, ``np_target``, ``cpl``, ``cpl_bad``
       (``tlp_beat_t``)
     - Window decode one cycle after the address, then peer-bound writes and reads with their
       target port, and completions for requester IDs other than the port's own. A bad flag on
       a last beat marks a TLP whose Length the parser found broken
   * - Router to inbound engine (per port)
     - ``posted_retire`` (pulse)
     - A peer-bound write of the port left for its egress port or was dropped. The write holds
       an entry of the inbound posted queue without payload, which retires its inbound posted
       number at the pulse
   * - Router to port (per port)
     - ``unexpected_cpl`` (pulse with the header), ``timeout`` (pulse)
     - Counted in ``UNEXPECTED_CPL`` and ``TIMEOUT`` and logged as errors of those kinds
   * - Containment and timer wheel to router (per port)
     - ``contained`` (level), ``tick`` (pulse)
     - Drops and answers for a contained port, and the time base of its peer reads
   * - Registers to router
     - ``tcl_reg_req_t``, ``tcl_reg_resp_t``
     - The peer-to-peer block (``PEER_ENABLE``, ``PEER_WEIGHT``), answered from a register of
       the router in the cycle after the request
   * - Ordering queues to containment
     - ``credit_stall`` (pulse), ``queues_empty`` (level)
     - A queue head has waited for credits for the programmed limit, and every queue is empty
       with every posted number retired
   * - Containment to ordering queues
     - ``contained`` (level), ``credit_stall_cycles`` (``CREDIT_STALL``)
     - Drop every queued and offered TLP, and the stall limit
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
   * - Inbound engine and completer to DMA master
     - ``dma_aw``, ``dma_w``, ``dma_b`` (valid-only) from and to the engine, ``dma_ar``,
       ``dma_r`` from and to the completer
     - AXI requests of the port (address, length and read slot, the master adds the port
       number, size and burst) and their responses, routed back by the port number in the ID.
       ``dma_r`` carries the slot from the low RID bits
   * - Non-posted lane to completer
     - ``read`` (``tcl_ib_read_t``)
     - Every non-posted request that is answered, in arrival order, once its posted barrier
       has passed (a UR answer does not wait for it). An AXI read carries its address and
       ARLEN
   * - DMA master, completer and credit manager to containment
     - ``dma_busy`` (level, per port), the OR of the master's count, the completer's ``busy``
       and the credit manager's ``rx_owed``
     - The port has an AXI transaction outstanding, its completer holds a slot, a line, a
       request or a completion, or a TLP received before the last link down still holds its
       credits
   * - Inbound engine to message unit
     - ``msg_valid``, ``msg`` (``tcl_irq_record_t``), ``msg_ready``
     - MSI, INTx and error messages after their inbound posted barrier; the hand-over retires
       the message's inbound number. The port's ``msg_*`` ports carry it to the top level
   * - Containment to reassembly engine
     - ``flush`` (``tag_event_t``), ``contained``
     - A flush for one waiting tag, and the flag that makes every pick an error and every
       configuration write answer formed while it is set SLVERR
   * - Containment to message unit
     - ``event_valid``, ``event`` (``tcl_irq_record_t``), ``event_ready``
     - Block events where enabled. The error log holds the record's kind while it waits, but
       its ``STATE`` or severity bits follow the registers, and the message unit takes it only
       in the cycle it moves it to the output register, so ``event_ready`` follows
       ``irq_ready_i`` in that cycle
   * - Units to containment
     - ``tcl_err_report_t``, one report per unit and cycle
     - A bit per error kind and the header of the TLP at fault. The error log counts them, logs
       the first unmasked header and starts containment on a fatal one
   * - DMA master to containment
     - ``dma_write_error``, ``dma_read_error`` (pulses, per port)
     - SLVERR or DECERR on a B or an R of the port, two reports so that both count in one cycle
   * - Receive parser to containment
     - ``late_dropped`` (pulse)
     - A TLP dropped because the port is flushing or contained
   * - Registers to a unit's own register block
     - ``tcl_reg_req_t``, ``tcl_reg_resp_t``
     - An APB access inside the unit's address range, answered in the same cycle

The tag issue record (``tag_issue_t``) is what a tag keeps for its checks and for the R
sequencer. It holds the tag, AXI ID, kind, flush bit, write bit (a configuration write), Vendor
ID bit (a configuration read of register 0 with First BE bits 1:0 set), number of R beats (1 to
256), the offset of the first beat in its cell, the beat size, whether the piece carries RLAST,
the Byte Count and Lower Address expected first, TC, attributes and the cells reserved (0 for a
configuration write, else 1 to 65).

A configuration write reaches the read engine as ``cfg_wr`` and waits in a register of its own.
It issues ahead of the head piece once no configuration request is outstanding, takes a tag and
no cells, and sends its DW on ``np_data``. The read engine keeps the header and DW of the one
configuration request outstanding, so a CRS re-issue sends them again, ahead of every other
request. In the reassembly engine the write joins no ID chain and never enters the ready FIFO.
An SC, UR or CRS-exhausted answer waits at the barrier like a read's data, and every other
outcome goes on at once. In the cycle the write goes on from the barrier, the per-ID order hands
its tag to an answer register in the R sequencer, beside the FIFO, and the register offers
``cfg_wr_done`` in the next cycle. The write therefore takes no pop of the FIFO and no cycle of
the sequencer's stream stage, and a read that is ready beside it never waits for it.

The answer register keeps the write's done record (its AXI ID, outcome and quarantine bit),
which it takes from the read-modify-write stage when the record is written, because the record
RAM's only read port belongs to the pick. One register is enough, since a port has one
configuration request outstanding and the read engine issues the next one only after the
sequencer's ``cfg_retire`` for the last. The B response is fixed when the answer is offered, from
the outcome, ``CTRL.ERROR_ALL_ONES`` and ``contained`` of the cycle the write went on, so it holds
still while the write engine is not ready. The handshake frees the write's tag on a tracker
port of its own (``answer_write``), straight from COMPLETE or FAILED to FREE, or to QUARANTINED
after a timeout or an early check failure as for a read, and pulses ``cfg_retire``.

The tracker's free lists take two returns per cycle, one from the sequencer's retire and one
from the timer hand. A free from the answer takes the hand's slot, and the hand goes back and
visits its tag again, as it does when the expiry queue is full. The revisit costs the hand two
cycles once per configuration write, which the tick period's slack of one tag count of cycles
covers.
For example, a write on tag 7 passes its barrier in cycle 20 while one-beat reads of other IDs
commit in cycles 19 and 21. Both reads are popped in the cycle after their commit and reach R
within the budget, ``cfg_wr_done`` is offered in cycle 21, and if the hand is about to free
tag 30 when the write engine takes the answer in cycle 22, tag 7 goes back to the free list in
that cycle and tag 30 two cycles later (unit tests ``cfg_writes_back_to_back`` and
``answer_meets_hand_free``).

The retire comes late in the cycle, so the tracker registers its tag and pushes it one cycle
after the tag's state has turned FREE. Whether it pushes is read from the state that the
retire wrote, because a void, lent or quarantined tag does not go back to the list. Until the
push the tag still counts as outstanding, so ``TAG_LIMIT`` and ``TAGS_OUT`` release it one
cycle later than its state does. For example, at ``TAG_LIMIT`` 1, when a read's tag retires in cycle 40,
the next read can take a tag in cycle 42 (unit test ``limit_one_reuse``).

Host read path
==============

The front end registers an AR, compares its address with every window in two halves of 32 bits,
and picks the target in a second stage. The decoded read then enters the read queue, a pool of
32 entries in flops with one linked list per target (each port and the local responder). A
read joins its target's list only when the per-ID target rule allows it, so the per-ID count
covers queued reads as well as reads in a port, and each list is already in per-ID order. A
read that the rule holds, and every later read of its ID, is chained per ID in a held set
instead. Only the oldest held read of each ID is a candidate, and one candidate per cycle, in
rotation, is looked up in the per-ID table and moved to its target's list when it passes. Each
target has an output register that is loaded from its list, or straight from the decoder when
the list is empty. A port that takes no reads therefore holds only its own list, and an ID
waiting to drain holds only its own reads. The rule keeps AXI per-ID order without any reorder
buffer, because each port answers one ID in order.

AR ready comes from a reservation count. Every AR handshake reserves an entry, and an entry is
given back when its read is loaded into its target's output register, or at once when the read
goes there straight from the decoder. The count takes the returns a cycle late, which keeps it
an upper bound and keeps its adder off the pop path, and AR is accepted only while the count is
below 32. A decoded read therefore always finds a free entry and is never stalled, so it
reaches the queue three cycles after its AR whatever the held set does. That keeps a new read
ahead of a held read released after it, as section Address decode of the interface
specification asks.

For the same reason a held read that passes its check and the incoming read both go in one
cycle. They are always of different IDs, because a read whose ID has held reads is held
itself, so the per-ID table gets a second take port with its own incrementer. When both join
one list the incoming read is linked first. For example, a read accepted two cycles before an
RLAST reaches the queue in the cycle after that RLAST, which is the earliest cycle in which the
read it releases can move, and it still goes ahead on the list. An incoming read that joins the
held set while the only held read of its ID moves out becomes that ID's first held read, and
the held count stays as it was.

The write side keeps a single AW head, because W arrives in AW order and a write could pass
another only with that write's W buffered. The head is handed to its port once the per-ID rule
for writes allows it and the port takes it, and it leaves a route record in an 8-entry FIFO.
W beats leave a register slice and follow the records. An ECAM write stays at the head until
the route FIFO is empty and its W beat is in the slice, so its strobes can be checked before
the port is offered the write.

A single head means that one port without posted space holds the writes of every port. We
accept that because the credit-stall error bounds it. A device that stops returning posted
credits leaves its port's posted head waiting, the error contains the port after
``CREDIT_STALL`` cycles, and the contained port's queues drop its TLPs at one beat per cycle,
so the write engine's rows come back within one cycle per row and per TLP. The bound is given
in the interface specification, section Host writes.

The outbound read engine cuts the read into pieces, spending a registered stage on the cut
arithmetic because a stage at 533 MHz holds about one 32-bit add. A piece ends at the next
multiple of the cut size, which is MRRS or the port's piece limit, whichever is smaller. The
limit is the buffer divided by the usable tags rounded down to a power of two, between 512
and 4096 bytes. It is formed in a register from ``TAG_LIMIT`` and ``TEN_BIT_TAGS`` (a priority
encoder and a shift), and the cut size is that mask ANDed with the MRRS mask when the request
is taken, so it costs no logic on the issue path. The piece at the head issues in the one
cycle when a free tag, a cell grant and a non-posted queue slot are all present. In that cycle
the tracker pops the tag, admission adds the cells and the queue takes the header. Pieces of a
port issue strictly in order, so the oldest always holds its reservation, and admission always
grants a piece its cells whole.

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
goes.

A tag is complete for the chains only once its inbound posted barrier has passed. The commit
stage compares the tag's posted number (taken at the arrival of its last completion without
RO) with the visible number. A tag whose number is visible goes on to the chains in the same
cycle, so the latency budget below is unchanged. Otherwise the tag and its number wait in the
barrier queue, which releases its head once the number is visible, or at once while the port
is contained. A held tag therefore holds back only tags of its own ID and later held tags,
never a ready tag of another ID.

The queue has an output of its own toward the chains, beside the direct commits, and the
chains take a release and a direct commit in the same cycle. The head leaves in the first cycle
that it is at the queue's output with its number visible, and a direct commit never waits for
it. For example, while one-beat reads of other IDs commit in every cycle, a held read at the
output still leaves the queue in the cycle its posted writes become visible, and the read that
commits in that cycle goes on to the chains in that cycle as well. Where both head their
chains, the ready FIFO takes both in that cycle, as described below. Only held commits enter
the queue. Each tag is committed once per issue, so the queue holds a tag at most once and
never fills.

The queue is a ``tcl_fifo`` of one entry per tag, each holding the tag and its 16-bit stamp.
Where that is more than 4096 bits (256 tags and up, so the default and max builds) the entries
sit in a 1R1W RAM behind the FIFO's two-entry read buffer, and a commit held in cycle *t* is at
the output in cycle *t* + 3 at the earliest. With 128 tags or fewer (the min build) the entries
are flops and a held commit is at the output in cycle *t* + 1. A read whose posted writes become
visible before it reaches the output is therefore released when it gets there, not in the
cycle its barrier passes. Behind a released head the next entry is at the output in the next
cycle, so a run of held reads whose barrier has passed leaves one per cycle.

The stamp is 16 bits wide, as the posted numbering is, and sits with a valid bit in the tag's
entry of the progress table. The first completion after an issue takes a fresh entry with the
valid bit clear, so nothing of the tag's previous life remains. The receive parser writes the
posted number of the cycle in which a completion's first beat arrives into the completion's
FIFO entry, and the number travels with the beat through the engine's stages. Every completion
without RO sets the stamp to that number in its commit cycle and sets the valid bit, and a
completion with RO leaves both alone. A posted request that arrives while the completion waits
in the parser's FIFO or in the engine therefore never holds it. The commit holds while the visible
number minus the stamp, modulo 2^16, has its top bit set, so a stamp up to 32768 numbers
ahead of the visible number is waited for. A read whose completions all carry RO keeps the
valid bit clear and waits for nothing. For example, tag 12 takes a stamp from a completion
without RO and then times out, so its error answer leaves at once. Tag 12 is issued again and
its only completion carries RO. It goes on to the chains at its commit, whatever the visible
number, because the fresh entry dropped the old stamp (unit test
``reused_tag_relaxed_completion``).

The barrier check of the commit stage starts from registers. The tag's stamp for the next
commit is picked in the stage before, with the stamp of the completion just ahead forwarded
there, and the gaps from the visible number to the posted number and to the stamp are both
formed before the commit decision selects one. This keeps the list forwarding of the write
stage and the stamp subtraction off the path from the commit into the ready FIFO.

The head of a chain is picked when the sequencer pops it from the ready FIFO, and the next tag
of its ID is promoted in that same cycle, not when the head ends. A promoted tag that is
already done enters the ready FIFO in the pop cycle and can be popped in the next one, so tags
of one ID stream back to back, one-beat tags included. A commit and a promotion of one tag in
the same cycle are compared directly, so the tag enters the ready FIFO exactly once. A release
from the barrier queue that meets the promotion of its own tag, because the tag ahead of it in
its ID is popped in the release cycle, is compared in the same way. The done flag is not set
yet in that cycle, so the promotion pushes nothing and the release pushes the tag once, in its
own place (unit test ``release_meets_own_promotion``). The tail
of every ID sits in a RAM, which is read in the cycle a tag issues, and the new tag is linked
behind it in the next cycle. The old tail still leads a live chain only while its ID is open.
An ID opens when a tag is linked to it and closes when its tail is picked. Each tag keeps a
successor bit, so a pick tells from one flop whether it was the tail.

Each tag also keeps a head flag and a done flag. The issue of a tag clears its successor bit
and its done flag. The head flag is cleared when the tag is picked, and a tag is issued again
only after its pick, so the flag is already clear at the issue. A read sets its head flag at
its link if it heads its chain, and a promotion sets it for the successor. A configuration write
never sets it, so it is never pushed into the ready FIFO. The done flag is set when the tag goes on to the chains, at a
commit that passes the barrier or at the tag's release from the barrier queue, and a held
commit leaves it clear. It stays set until the next issue of the tag. A promotion therefore
never sees a done flag or a successor left over from the tag's previous life.

The link reads the open flag of its ID in the link cycle, not at the issue, and decides as
follows:

* If the ID is closed, the new tag becomes the head. This includes an ID whose tail was picked
  in the issue cycle.
* If the ID is open and its old tail is picked in the link cycle, the new tag also becomes the
  head. No successor is written into the RAM and the old tail's successor bit stays clear.
* Otherwise the new tag is written into the successor RAM behind the old tail, and the old
  tail's successor bit is set.

The direct compare with the picked tag counts only while the ID is open. When the ID is closed,
the old tail read from the tail RAM can be a stale tag that has since been issued on another ID,
and its pick there must not change the link. A pick of a read without a successor closes the ID
that read was issued on, as read from the ID RAM, and the link opens its own ID in the same
cycle. When both name one ID, the link wins and the ID stays open, because the new tag is then
the unpicked tail. A configuration write is marked solo at its issue, is never written to the
tail or ID RAM and is never picked, so it closes no ID. This matters because a write's AXI ID can
equal the ID of a live read chain.

For example, tag 3 is the only tag of ID 5 and is popped in cycle 10, and tag 9 was issued on
ID 5 in cycle 9. Tag 9 is linked in cycle 10, becomes the head of ID 5, no successor is
written for tag 3, and ID 5 stays open. If tag 9 were issued in cycle 10 instead, the pick of
tag 3 would close ID 5, tag 9 would find it closed at its link in cycle 11, and it would again
become the head. If tag 3 is later issued on ID 6, it starts there without a successor and
without its done flag, and its pick as the tail of ID 6 closes ID 6 and leaves ID 5 alone.

As a second example, read tag 4 on ID 5 is still waiting for its completion when a
configuration write on tag 7 with AWID 5 is answered. Tag 7 is answered while ID 5 is open, and
ID 5 stays open with tag 4 as its tail. Read tag 9, issued on ID 5 afterwards, is linked behind
tag 4 and waits for it even if its own completion comes first (unit test
``cfg_write_beside_read_chain``).

The ready FIFO holds one entry per tag. Its two oldest entries sit in a front register that
drives the output, and the rest wait in four RAM banks, written in turn so that the pushes of
one cycle go to different banks. While the banks are empty and the front has room, a pushed
tag goes straight into the front register and is at the output in the next cycle, as in a flop
FIFO. Otherwise it is written to the banks, behind every tag already there. The front is
refilled by one bank read per cycle, made whenever tags wait in the banks and the front of the
next cycle, counting this cycle's pop and the read that lands now, would hold fewer than two
tags. A read lands in the front in the cycle after it is made. While tags wait in the banks,
the front and the read in flight therefore always hold two tags, so the tag that the output
will hold in the next cycle is a front entry, the landing read or a push of this cycle, and it
is known within the cycle.

Up to three tags enter the FIFO in one cycle, in this order: a direct commit, the promotion at a
pop, and a release from the barrier queue. All three meet when a pop promotes a done successor
in the cycle that a held read heading its chain is released and another read heading its chain
commits. Each of them heads a different chain, so their order does not matter to per-ID order.
The direct commit goes first, so the commit of the release cycle keeps the latency budget
below when no read ahead of it holds R, and the released read takes R right after it. In a
stream of one-beat head reads that commit in every cycle, every later read of the stream is
then popped one cycle after its own budget, behind the released read's beat, until a cycle
with fewer pushes than pops lets the FIFO catch up, and each release adds one such cycle. The
latency rule of the interface specification allows this, because R is then carrying a read
that is ahead in the ready FIFO. The unit tests ``held_read_beside_direct_stream`` and
``release_meets_direct_commit`` check every first R beat against the budget or, where later,
against the cycle after the R beats of the reads ahead of it in the ready FIFO.

The successor and the ID of a tag are read from their RAMs in the cycle before the tag
reaches the output of the ready FIFO. The FIFO tells us which tag its output will hold in the
next cycle, and both RAMs are read at that address every cycle, so the successor of the output
tag is settled before the sequencer decides to pop it. A link to that tag made in the read
cycle is forwarded from a register beside the RAM. The pop itself comes late in the cycle,
because it depends on the cell allocator's yield, so the FIFO forms its next state once for a
cycle without a pop and once for a cycle with one (which includes the promoted tag), and the
pop only selects between the two. For example, with tags 3, 8 and 12 of one ID all done and 3
at the FIFO output, the successor RAM already shows 8 when 3 is popped. Tag 8 is pushed in that
cycle, the RAMs are read at 8, and 8 is popped in the next cycle with 12 already shown.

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
     - Checks, cell write, entry write-back, tag becomes complete and, at the head of its
       chain with its inbound posted barrier passed, is pushed into the ready FIFO
   * - 4
     - Sequencer pick
     - Tag at the ready FIFO output and popped, its done record read
   * - 5
     - Record out
     - Head cell and cell count out of the record RAM, the first row chosen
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
(``cpl_to_r_latency``) is therefore this table's 8 cycles. A tag pushed into an empty ready FIFO
is at its output in the next cycle, and from the pop in cycle 4 the first R beat is on R in the
fourth cycle after, which is what the sequencer's proof checks.

The FIFO gives one pop per cycle and holds reads only, because a configuration write is
answered beside it. For example, a write is released from its barrier in the cycle a one-beat
read of another ID commits, and a one-beat read of a third ID commits in the next cycle. Each
read is popped in the cycle after its commit, and the third read's first R beat comes 7 cycles
after its final beat at the engine's input, the engine's share of the 8 (unit test
``cfg_write_ahead_of_head_read``).

The budget has no cycle to spare, so a beat must never wait at the engine's input. Expiries,
flushes and CRS re-issues share that input slot with completions, one event at most every other
cycle, and never in the middle of a completion. An event takes only a cycle in which no
completion beat is offered, and the receive parser makes such cycles for it. The engine holds
up to two events of each source and tells the parser, one cycle after it accepts an event,
that one more gap is owed. The parser then lowers ``rx_ready_o`` for one cycle at the next TLP
boundary, never in two cycles in a row for events, and the engine input is empty one cycle
after that gap. For example, an expiry accepted in cycle 10 is reported in cycle 11, the parser
refuses the link's beat in cycle 12 if a TLP ends in cycle 11, and the expiry takes the slot in
cycle 13. The completion beats taken from the link in cycles 10 and 11 pass ahead of it, and
the beat refused in cycle 12 is taken in cycle 13, where its budget starts. An event that has
let eight completions start ahead of it takes the slot anyway, which bounds its wait even if
gaps go missing. A gap costs one receive cycle for every event, and the parser counts at most
four owed gaps, because the engine holds no more events than that.

A spilled row needs a second cell in another bank, beside the beat's own row. When the
allocator cannot promise one, the engine writes the row in the next cycle of its check stage,
and it needs its input empty in the cycle after the beat. The parser sees the beat two cycles
before that, so the allocator keeps a registered doubt flag, set while fewer than three banks
hold five free cells. Up to three takes of one cell per bank fall between the counts behind the
flag and the promise, so three banks with five free cells still hold two each when the
promise is read. While the flag is set, the parser lowers ``rx_ready_o`` for the cycle after
every final completion beat whose payload needs one more row than it has beats. With 1024
cells the flag is set only when the buffer is nearly full, for example with eight free cells
spread over the four banks.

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

Host write path
===============

The write engine of a port (``tcl_ob_write``) has three stages, each streaming one row per
cycle. The packer (``tcl_ob_write_pack``) follows the beat addresses of the burst at the head
of its AW queue, masks each beat's strobes to the bytes the beat carries and merges beats into
the row register. A row is written to the posted buffer in the cycle after its last beat,
together with an entry in the row FIFO that holds its strobes, its address and whether the next
row of the burst continues it. The last beat of a burst queues its B and pulses
``posted_take`` in the cycle its row is written, before any TLP of the burst can retire.

The segmenter (``tcl_ob_write_seg``) reads the row FIFO. Its first stage finds the runs of
enabled bytes in a row and tabulates, for an MWr starting at each byte, the byte where it ends
(or that it runs into the next row), and for each byte the next run start after it. The tables
come from doubling scans, six levels of muxes at 512 bits. Whether the last run of a row goes
on needs the first byte of the next row, so the stage waits for that row when the run
continues. Its second stage walks the row with two table look-ups per cycle and emits one MWr
per cycle, and a row with full strobes passes in one cycle. Its third stage forms the header.
It holds the newest TLP until the next TLP or the end of its burst arrives, because a burst
whose last rows have no strobes set only shows which TLP is its last at its end.

The reader (``tcl_ob_write_read``) reads each TLP's rows and shifts them down with
``tcl_realign``, so that the first DW is in lane 0. It clears the payload bytes outside each
MWr's byte enables, because a hole inside a DW can split that DW between two MWr.

Buffer rows are counted, not allocated. An AW reserves ``len+1`` rows, the packer returns the
rows its burst did not use, and the reader returns rows as the TLPs that last use them are
read. A FIXED burst of 256 full-width beats needs every row, so the buffer is sized in rows of
the bus width. With full strobes and bursts of two beats or more, a port moves one beat per
cycle at every MPS, and a TLP that does not start in lane 0 costs the reader one extra cycle
because the realigner absorbs its first row.

The AW ready of the write engine is decoded from flops only. The request reaches the port late,
through the front end's decode and target checks, and in the layout of the unit a path from an
input to an output gets less than half the clock period. A request that was refused in the
previous cycle is still offered unchanged, because a valid request must not change before its
handshake. So the intake keeps a copy of each request's kind and length, and in the next cycle
it checks that copy against the free rows and slots. A request seen for the first time cannot
be checked that way, so it is taken at once only when even the largest burst would fit, which
means an empty buffer (256 rows) with a B slot and a configuration slot free. Otherwise it is
taken in its second cycle at the earliest. For example, on a busy port a 4 KB burst at 512
bits is taken one cycle after its first offer, and its 64 W beats hide that cycle. Back-to-back
one-beat bursts, on the other hand, are taken at one every two cycles (see Known issues in the
verification document).

The answers to configuration writes pass through a two-entry FIFO before the B register, so
that their ready toward the reassembly engine comes from the FIFO's count and not from the
front end's B ready. This adds one cycle to the B of a configuration write. Two entries are
enough because a port has at most two configuration writes open.

Tag states
==========

The tag state is held in flops, with one write enable per owner, because each owner moves tags
only out of its own states. That gives the state the six writes and four reads per cycle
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
     - To COMPLETE on the final completion or a CRS shown to software, to FAILED on a failed
       check, UR, CA, CRS past its limit, expiry or flush, to RETRY on a CRS to be re-issued
   * - RETRY
     - Read-modify-write stage
     - To WAITING on its CRS retry event, when the request is sent again, to FAILED on expiry
       or flush
   * - COMPLETE
     - Sequencer pick, or the answer of a configuration write
     - To STREAMING when picked for R. A configuration write goes to FREE when its answer is
       taken
   * - FAILED
     - Sequencer pick, or the answer of a configuration write
     - To STREAMING when picked for R. A configuration write goes to FREE when its answer is
       taken, or to QUARANTINED after a timeout or an early check failure
   * - STREAMING
     - Sequencer end
     - To FREE after the last beat, or to QUARANTINED after a timeout, an early check failure
       or a containment flush. A tag whose request is void goes to FREE in every case, and a
       lent tag that is not void goes back to QUARANTINED in every case
   * - QUARANTINED
     - Timer hand, or issue of a loan
     - To FREE once its deadline plus one more timeout period has passed, or at the hand's next
       visit when its request is void. To WAITING when a piece borrows it while the port is
       contained

Beside the state, each tag has a void flag, set when no completion for its request can arrive.
The flag is set when a piece takes a free tag while the port is flushing or contained, because
the non-posted queue drops that request, and it is set on every tag once ``link_up_i`` is seen
low while the port is flushing or contained, because the data link layer starts afresh. An issue while the port is
running clears it. The hand reads the flag of the tag it moves through a multiplexer that runs
beside its other inputs, so the flag adds no new path between units. The sequencer's retire
reads no flag at all, because each tag's state write uses the tag's own flag.

While the port is contained a piece that finds both free lists empty borrows a quarantined
tag. The hand puts a quarantined tag that it passes, neither void nor due, into a one-entry
loan register, and the tracker offers the register only when the lists have no tag, so the
loan adds one 2-to-1 multiplexer to the free tag and one term to its valid. The issue marks the
tag lent, leaves its void flag and its deadline alone and does not count it again as
outstanding. The hand never expires a lent tag, and the retire or the configuration write
answer of a lent tag that is not void writes QUARANTINED whatever the engine asks, so the tag
keeps the end of its first quarantine. When the hand finds the tag in the loan register due,
it empties the register and visits the tag again, so an issue from the register never meets
the hand's release. The port lends only once the receive side is drained. It follows the
receive stream's open TLP and the parser's completion FIFO, and once the port is contained
with neither, no completion can follow, because every later first beat is dropped. Loans
start four cycles after that, when the engine's three stages have emptied too, so no
completion of the tag's old request is ever checked against the borrowed piece.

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
expiry, held until the reassembly engine takes it. The expiry queue holds two events. When the hand finds
an expired tag with the queue full, it goes back to that tag and visits it again until there is
room, so expiries leave in hand order and none waits for the next sweep. The one configuration
request of a port that waits out a CRS delay has its own due tick in the wheel, and its retry
event takes the queue ahead of the hand. A quarantined tag whose deadline plus the
timeout has passed is pushed back on the free list. Deadlines are compared modulo 2^16.

The prescaler counts the length of the tick in progress up and compares it every cycle with the
registered, clamped ``PRESCALER``, so a write shortens or stretches the tick in progress as given
under Field rules in the register map. The compare decides the next cycle's tick pulse and ends
at a flop, so the tick counter, the deadline written at issue and the router's tick input all
start from that flop and the 25-bit compare adds nothing to their paths.

Inbound path
============

The receive parser decodes every header on its sop beat, in the same cycle it accepts the beat,
and sorts the TLP. Completions for the port enter a three-entry FIFO toward the reassembly
engine. The FIFO's input side is the parser's output register of the completion-to-R budget, so
the budget stays at eight cycles. Posted payload beats are pushed into the inbound posted data FIFO as
they arrive, and a request's header follows once its last beat is in, so the engine sees only
whole requests. ``rx_ready_o`` is a flop set from the completion FIFO's count and the queues'
room levels, and it promises room for the next beat. It also falls for the gaps that the
reassembly engine needs for its events and spilled rows (see Completion-to-R budget), so the
FIFO never holds more than one beat.

Peer-bound TLPs leave the parser through three queues toward the router. Peer writes and peer
completions have four beats each. A peer read waits in a queue of 38 headers and keeps its
non-posted header credit until the router's source queue takes it, so the reads held there
never exceed the credits we advertise and the spare headers, and the queue never lowers ``rx_ready_o`` for a device
that keeps to its credits. The router's source queue of two reads, its table and the
reservation then hold back only reads that have already returned their credit.

The engine has two lanes, one per class, so a read waiting for its barrier, a read slot or
read buffer room never holds a write. The non-posted lane is its own module
(``tcl_ib_np_lane``), and the window comparison, the header field helpers and the burst length
of a request are shared through ``tcl_ib_pkg``. Each lane has a decode register that compares
the address with the DMA and MSI windows in two 32-bit halves, and an execute stage that
combines the halves and acts on one request.

Device writes
-------------

In the posted lane a write issues its AW and then streams its payload through a
``tcl_realign`` that moves the DWs to their address lanes, with strobes formed after the
realigner. Its first beat may enter the realigner in the cycle its AW is issued. A write that
waits in the decode register behind a write whose AW has gone sends its own AW at once, so the
DMA master has granted it by the time the payload follows, and W carries back-to-back writes
without an idle cycle. Only a write may go early, and only behind a write, because every number
below its own must then be a write waiting for B or already retired. Its number is two above
``issued``. A record waits in the execute stage until its posted barrier has passed. An error
message is reported to the error block as it enters the posted queue, so writes that cannot
send their AW hold its record but never its log entry or the containment it starts. When a UR
is reported in the same cycle, the report carries the UR's header, because the log takes the
lowest kind of a unit. Containment drops what has not reached AXI except an error message
record, because an ERR_FATAL starts containment a few cycles after it arrives, before its record
can leave even from an idle port. An error message that arrives while contained is queued with
its drop flag set.

Inbound posted numbers need no table. The engine counts the posted requests it has finished
(``issued``), and a FIFO holds the number of every write still waiting for B. Because a port's B
responses return in order, the visible number is one below the oldest number in that FIFO, or
``issued`` when it is empty. The FIFO has 512 entries in a ``tcl_ram_1r1w``, so 512 writes of a
port can wait for B. Writes of 128 bytes take two W cycles each, and 512 of them cover 1024
cycles, which leaves room beyond a B round trip of 533 cycles (1 us) and the pipeline at every
MPS. The DMA master's busy counters count up to 1023 transactions per port.

For the ordered-write mode the engine keeps the address of the first write sent while none was
waiting, the ``GRANULE`` code it was sent with and a mixed flag. A later AW compares its first
and last byte with that address under the granule mask. It joins the waiting writes only when
both lie in that granule, the code is unchanged and the flag is clear. Otherwise, with the mode
on, it waits for the FIFO to empty. With the mode off it goes anyway and sets the flag, so
turning the mode on later is safe. A write that spans two granules sets the flag when it is
sent. The flag clears when the FIFO is empty. The mask compare of 64 bits runs on the decode
register's address, and both AW paths (the early one from the decode stage and the one from
the execute stage) take the same join signal.

Device reads
------------

In the non-posted lane the decode register is also the execute stage. A request leaves it in
the cycle the completer takes its record, once its posted barrier has passed (a UR answer does
not wait), and the next one moves up behind it, so the lane hands over one request a cycle.
The lane's ready looks only at flops (the credit release register, which frees in the cycle its
credits are taken, and the completer's record FIFO).

The completer owns the read slots and the read buffer of 256 beats. Its record FIFO holds
requests in arrival order. An AXI read at the head waits for a free slot and for room for its
ARLEN + 1 beats, counted in a free-line counter. It then takes the slot, deducts the beats and
goes to AR through a register slice with its slot, so reads leave toward AR in arrival order.
The slot's state is loaded at the same time: the request fields, the current offset, the last
byte of the read and of the current MPS block, the beats left in the current completion and in
the read, and the response seen so far. A UR or zero-length request at the head goes to a small
FIFO of answers without data and takes neither a slot nor lines. Slots and lines come from
free FIFOs behind fill counters, so nothing is initialized after reset.

R beats enter a register and are then handled one a cycle. A beat takes a line from the free
line FIFO, is written into the read buffer RAM at that line, and the line is recorded in its
slot's list for the current completion at the beat's position. The slot's counters step down,
and when the beat is the last of its completion the completion is whole. Its descriptor (the
header fields, Byte Count, Lower Address, Length, lanes, beat count, response and the list of
its lines) is formed in the next stage and pushed into the whole-completion FIFO, and the slot
moves to its next MPS block. The beat with RLAST frees the slot. Because every slot has its own
ID, beats of other reads may come between two beats of one read, and each still lands in its
own read's lines. Because MPS is at least 128 bytes, every cut is on a bus beat, so one R beat
never feeds two completions. After a completion with SLVERR or DECERR the slot is marked failed,
its later beats take no line and give their line back to the counter at once, and its later
completions are not formed.

The whole-completion FIFO has 256 entries in a ``tcl_ram_1r1w``, one per line, since every
completion in it holds at least one line. Its head and the head of the answer FIFO take turns
for the reservation register, which requests the completion's payload DWs and one TLP from the
outbound completion buffer and holds the request until the grant. The grant comes from a flop
of the ordering queues and never depends on the request, so the register loads the next
completion in the cycle its request is taken and one completion can be reserved every cycle. A granted completion goes to
a two-entry FIFO in front of the emitter. The emitter reads the completion's lines from the RAM
one a cycle through a two-entry read buffer, frees each line as it is read, and moves the
payload down to lane 0 with a second ``tcl_realign`` that puts the header beside the first
beat. A completion without data (UR, CA, or a zero-length read's one DW) leaves directly once
the realigner is empty, so it never overtakes a completion inside it. A completion that failed
on AXI first has its lines read and dropped. While the port is contained, a request at the
head of the record FIFO is dropped (an AXI read without taking a slot), and a completion or
answer that has not been granted is not reserved, and its lines are read and dropped. The
completer's ``busy`` stays high until it holds no slot, line, request or completion, and the
release waits for it, so nothing from before the containment is sent after the release.

We keep the completions of one read in order because its beats arrive in order and each
completion enters the FIFO when whole. Completions of different reads leave in the order they
became whole, which PCIe allows, so a read waiting for a slow slave holds only its own slot and
lines. The read buffer sets how much read data can be on its way. A line is held from the read's
issue until the emitter reads it, so with 4 KB reads 256 lines cover a memory latency of about
150 cycles at full rate. A read waiting 2,000 cycles for a slow slave with a
4 KB request holds 64 lines and one slot, which leaves 192 lines for the reads behind it.

DMA master
----------

The DMA master arbitrates the ports' AW and AR requests with ``tcl_wrr_arb`` and keeps the
order of AW grants in an eight-entry FIFO that steers W. It sends a read with ARID
``{port, slot}`` and a write with AWID ``{port, 0}``. R and B pass register slices and are
routed by the port number in the top three ID bits, and R carries the slot from the low bits.
The master counts each port's bursts from grant to last response, which is the port's
``dma_busy``.

Record stream
-------------

The message unit picks among the ports' message records, their event records and the INTx pins
with one round-robin arbiter, and its output register drives ``irq_valid_o`` and
``irq_record_o``. Behind the output register sits one waiting entry, as in a skid buffer, so the
arbiter and the ports' ``msg_ready`` see a registered ready. An MSI or error message record is
copied into the waiting entry at its grant. An INTx or event grant that meets a held output
waits there only as a token (the requester's index), and its record is built when it moves to
the output register. An INTx token then takes the lowest pin that still differs from the level
sent last, and it is dropped, leaving the output empty for a cycle, when no pin does. An event
token takes the error log's record in that cycle, which is also the cycle the error log sees
``event_ready``. A record on offer is never rebuilt, so a change that arrives after it merges
into the next record.

Note that ``event_ready`` follows ``irq_ready_i`` through a few gates, so that input reaches the
error log's pending and arbiter flops in the same cycle. The path is short. The message unit's
layout on commit ``759eed9`` meets setup on every path through the unit, its worst one ending at
``event_ready``, and the whole path is not among the 400 worst endpoints of ``make synth`` of the
default build on commit ``e17ecb3`` (see the timing chapter). Neither unit has changed since.

Throughput
----------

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
   * - 256 of 64 bytes, 512-bit build
     - 512
     - 100% (256 beats in 256 cycles)
     - 92.4%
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
     - 92.4% of a 15.75 GB/s link

Device writes of 128 and of 512 bytes, sent back to back, keep the DMA master's W channel busy
in 100% of the cycles of the middle half of the stream (``write_throughput_128`` and
``write_throughput_512``).

With host memory of two slaves interleaved at 4 KiB behind an interconnect that keeps one ID at
one slave at a time, each 100 cycles from AR to first R beat, reads that alternate between the
slaves keep the completion stream busy in every cycle (``slot_reads_alternating_512``, 160
reads of 512 bytes, 1280 beats in 1280 cycles, and ``slot_reads_alternating_4096``, 24 reads
of 4 KB, 1536 beats in 1536 cycles), with R beats of different reads interleaved at almost
every beat. With one slave 2,000 cycles late, a 4 KB read to it does not hold the 512-byte
reads behind it on its own port or the other port (``slot_reads_two_slaves``, both ports'
fast reads done by cycle 512 and the slow read's first completion at cycle 2035).

With B returned 533 cycles after the last W beat, back-to-back device writes of MPS bytes keep
W busy in 100% of the cycles of the middle half of the stream at MPS 128, 256 and 512
(``write_depth_slow_b_128``, ``_256`` and ``_512``). With ``WRITE_ORDER`` set, 512-byte writes
inside one granule run at 100% (``ordered_write_throughput_one_granule``), and with 4 KiB
granules and a 60-cycle B round trip, where every eighth write moves to a new granule, W is
52.2% busy (``ordered_write_throughput_4k_granule``).

The link needs 31.5 of the 34.1 GB/s that one beat per cycle carries, which is the 92.4% in the
last column. A 256-bit build carries 17.1 GB/s, so it fits links up to about 15.75 GB/s (Gen5
x4 or Gen4 x8) and not the 31.5 GB/s link of the default build (DR-24). The completion header
travels beside the first beat and costs no cycle.

Outbound ordering
=================

Each class has a host source and a peer source. Host reads enter the host non-posted queue,
peer requests the peer non-posted queue, and completions one completion queue per source.
Posted writes have no queue of their own here, because the write engine's posted buffer and the
router already hold them. The two sources of a class are merged by a weighted round-robin
(``tcl_wrr_arb``, locked for the length of a TLP) into a two-entry skid register, and the skid
registers of the three classes feed the transmit arbiter. The arbiter therefore sees stable,
registered heads, and a head changes only when it is taken.

::

   host writes  --+                                 +--> posted skid --+
   peer writes  --+--> merge ------------------------                  |
   host reads   --> host NP queue   --+                                 +--> transmit  --> tx
   peer reads   --> peer NP queue   --+--> merge ----> NP skid --------+    arbiter
   ib cpl       --> ib cpl queue    --+                                 |   (round-robin,
   peer cpl     --> peer cpl queue  --+--> merge ----> cpl skid -------+    credits)

The router's three TLP outputs first pass an input slice each, a three-entry FIFO in flops
whose ready comes from its count, so that the router's decisions end at flops of the port. A
slice is ready while it holds at most one beat, and with the port contained while it holds at
most two, so a contained port takes a beat in every cycle as its slice drains. The input data
goes into a landing register that loads in every cycle with no enable, because it arrives late
in the cycle, and a pushed beat moves from there into its entry in the next cycle. The head is
read from the landing register while the beat is still there, so the slice adds one cycle to
every peer TLP and costs no throughput.

Posted numbers are counted per source rather than in one sequence. The host counts a number
at every ``posted_take`` pulse and a peer write when its first beat enters its input slice,
which the numbering sees one cycle later. A request that the write's retire pulse at the
source releases needs at least three cycles to reach a lookup of the egress port, so its
barrier still covers the write. Each source retires its
numbers in its own order when the TLP that ends the number enters the transmit register. With
one sequence, a host burst taken early but sent late would hold back the retirement of peer
writes behind it, and the retired point could not be tracked with a counter. An entry records
the taken count of both sources at enqueue, or the retired count for a source it need not wait
for, and its first beat leaves its queue only when both retired counts have reached the
recorded ones. Counts are 32 bits and compared modulo 2^32. An entry would have to wait for
2^31 posted TLPs of one source to be misread, and the credit-stall limit contains the port long
before that.

The table of recent peer IDs holds four IDs with the peer count after each one's last write,
and a flag once that count has retired. A victim is chosen round-robin, and the newest count
ever evicted is kept for IDs that miss. A victim whose count has retired never replaces an
evicted count that has not, because after 2^31 more posted TLPs its stale count would look
newer in the modulo compare. Host writes always carry the port's requester ID, so
an IDO entry of another ID never waits for them.

Each completion queue counts the DWs and completions reserved in it, and its grant to the
source is a flop, so no path runs from a source's request through the reservation add and
compare and back into the source. The inbound engine's completer reserves one completion of at
most 128 DWs at a time, and it must be able to reserve one every cycle. Its grant is therefore
set from the held bound alone, with room for two such completions, one for a take in the cycle
the bound was read and one for a take in the cycle of the grant. This leaves 18 of 128 lines
unused on a 512-bit build (34 of 256 on a 256-bit build) while the queue is that full, and the
queue then holds more than the link needs to stay busy. A peer read may need the whole buffer,
so the router's request is compared exactly and granted in the next cycle, and the queue
ignores the request in the grant cycle, which it still shows. The extra cycle falls once per
peer read.

The credit manager answers each class head one cycle after it is shown. In the cycle a class
consumes credits its head changes, so the answer for the next cycle tests the consumed need
plus one TLP of the largest payload, and with no head shown it tests one TLP of the largest
payload. This keeps one class sending back to back without a gap. The pick is round-robin from
the class after the last pick, and the picked TLP's beats pass the transmit register until its
eop, so TLPs never interleave.

On the receive side the credit manager keeps, for the posted and the non-posted class, the
free credits (the table less what every TLP taken and not yet released holds, whatever link it
came on), the debt, the advertisement fixed at link up, and the allocation and received count of
the overflow test. While ``link_up_i`` is low, ``fc_advert_o`` is the free count less a take of
the same cycle, because a take arrives a cycle after its sop beat and is not in the free count
yet. In the cycle the link comes up that value is loaded into the fixed advertisement and the
allocation, and from then on every release adds to the allocation and goes out on
``fc_release_o``. A take seen while the registered link state is low belongs to the old link,
so it is left out of the received count. A free count below the minimum advertises the minimum,
which the queues' spare room beyond the table covers. The port's ``link_disable_o`` is the
containment flag or a registered hold, which is set while the link is down and the free count
of some field is more than its spare room below its minimum. The debt is loaded with the held
credits at the fall and counts down with every release. While the link is down it equals the held credits, and
``rx_owed`` keeps containment from releasing the port until it is zero. The parser and the
inbound engine both release credits, and the port merges them so that at most one release
reaches the credit manager per cycle.

While ``contained`` is high the sources are taken and dropped at their inputs, each queue pops
one beat per cycle, the skids drain and the arbiter forgets an open TLP. Each source input
tracks whether it is in the middle of a TLP, so a source that was cut keeps being dropped until
its eop, even after containment ends. The merges see both requests high with the lock off while
contained, which releases a packet lock that a cut TLP left behind.

RAMs
====

Every array larger than 4096 bits sits behind a RAM wrapper (``tcl_ram_sp`` or
``tcl_ram_1r1w``) that tiles it from the ASAP7 macros of least area. A ``tcl_ram_1r1w`` table
goes to register file macros from 513 bits on, because one small macro costs less than the
flops, the write decode and the read mux of a table indexed by tag or ID. FIFOs in
``tcl_fifo`` keep flops up to 4096 bits unless their owner asks for RAM storage. The fakeram macros are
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
       macros side by side (a 256-bit build keeps both rows of a cell in one bank word)
   * - Cell links
     - 2 halves of 1024 entries of 10 bits
     - 1R1W each, holding for every cell the cell two places further down its list, in the
       half of the cell's place in its list (even or odd)
   * - Poison flags
     - 4 tables of 256 bits
     - 1R1W, one per bank, one bit per cell, written with the cell and read with every row of it
   * - Cell free FIFOs
     - 4 of 256 entries
     - One per bank, behind a fill counter, in a ``tcl_ram_1r1w`` above 512 bits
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
   * - ID chain tails
     - One tag per AXI ID (256 for 8-bit IDs, 4096 for 12-bit IDs)
     - 1R1W, read at issue and written in the same cycle (old data on the read)
   * - ID chain successors and owners
     - One next tag and one AXI ID per tag
     - Two 1R1W tables, written when a tag is linked or issued and read every cycle for the
       tag that reaches the output of the ready FIFO
   * - ID chain flags
     - Successor, head and done flag per tag, an open flag per AXI ID
     - Flops
   * - Ready FIFO
     - 256 tags
     - The two oldest in a front register of flops, the rest in four 1R1W banks of 64 entries
       written in turn (flops at this size)
   * - Barrier queue
     - 256 entries of tag and posted number
     - 1R1W behind ``tcl_fifo`` and its two-entry read buffer (flops in builds of up to 128
       tags)
   * - Front end read queue (once per block)
     - 32 decoded reads with their list links, and a held count and chain tail per 8-bit ID
     - Flops
   * - Outbound completion data
     - 8 KiB per completion source (inbound engine and peer router)
     - One FIFO per source in ``tcl_fifo`` with RAM storage, a line per beat holding the header
       sideband, the beat and the entry's barrier
   * - Peer buffers (once per block)
     - Two largest TLPs of writes and two of completions per source port (16 beats each at
       512 bits)
     - One ``tcl_fifo`` with RAM storage and ``Prefetch`` per source and class, whose prefetch
       buffer shifts sop, eop and the fields decided on and keeps the rest of each beat in three
       body registers used in turn, beside a FIFO of one verdict bit per TLP whose head is held
       in a flop. Beats reach it from the source pins through a ``tcl_skid`` slice
   * - Peer read tables (once per block)
     - 32 entries per requester port (``ReadEntries`` of the router), about 94 bits each
     - Flops, with one key compare per entry for every completing port and a registered
       lookup. A cycle reads the table once per completing port and once each for the hand
       and the answer, more than a 1R1W macro gives
   * - Outbound posted data
     - 256 rows of ``data_bits`` (16 KiB at 512 bits)
     - 1R1W, written by the packer and read by the TLP reader (16 ``fakeregfile_128x64`` at
       512 bits), with a 256-entry FIFO of row strobes and addresses beside it (4 more)
   * - Inbound posted data
     - 200 beats of 64 bytes (328 of 32 bytes on a 256-bit build)
     - FIFO in a ``tcl_ram_1r1w``. The 8 KiB of posted data credits need 128 full beats, and
       each of the 68 posted headers (64 advertised and 4 spare) can add one partial beat, plus
       the pushes in flight. A partial beat holds at least one data credit that the full beats
       also count, so 68 data credits fit beyond the table
   * - Inbound posted and non-posted headers
     - 72 and 40 entries
     - FIFOs in ``tcl_ram_1r1w``, the 64 and 32 advertised header credits, 4 spare headers
       each and the pushes in flight
   * - Peer read queue
     - 38 headers with their target port
     - FIFO in a ``tcl_ram_1r1w`` in the receive parser (six ``fakeregfile_32x46``), the 32
       advertised non-posted header credits, 4 spare headers and the two beats in flight
   * - Device read buffer
     - 256 beats (16 KiB at 512 bits)
     - ``tcl_ram_1r1w`` in the completer, written by R beats at their lines and read by the
       emitter, beside a free line FIFO of 256 entries and a list of 8 lines (16 at 256 bits)
       per read slot in flops
   * - Whole completions
     - 256 entries
     - FIFO in a ``tcl_ram_1r1w`` in the completer, each entry a completion's header fields and
       its list of lines
   * - Read slots
     - ``dma_slots`` entries
     - Flops in the completer, read and written by the R stage in one cycle, and a free slot
       FIFO
   * - Writes waiting for B
     - 512 posted numbers
     - FIFO in a ``tcl_ram_1r1w`` in the inbound engine

Each table has one writer, which is why the tag fields are split by who writes them. The done
record carries the head and second cell, the cell count and how the tag ended, so the sequencer
never reads the progress table. Because the link table skips one cell, the sequencer can start
the next link read before the previous one returns and still walk one cell per cycle. A cell write
always picks a bank that the R sequencer is not reading in that cycle, from that bank's free
FIFO, so a write and a read proceed together. The read yields for one cycle only when the bank
it wants holds the only free cells, which takes a nearly full buffer (see Known issues in the
verification document).

Every cell is written whole, in one cycle and into a new cell. On a 256-bit build a bank word
holds both 32-byte rows of a cell, and the first row of a cell waits in a register of the cell
buffer until its second row or the completion's last row arrives. For example, a 64-byte
completion at offset 0 writes nothing in its first beat and the whole cell in its second, while
one that starts at offset 32 writes its first beat alone as the second row of a new cell. The
row that a cell does not use is left undefined and is never read. We do not write the second
row on its own, because it would be tied to the bank of the first, and a read of that bank would
then have to yield even when it is the first read of a piece (DR-71). The free FIFOs start empty and a fill counter hands out
never-used cells after reset, so the buffer needs no initialization time. The tag free lists
work the same way.

Because the payload is rotated to its offset in the cell, the last beat of a completion can
fill one row more than it has beats. A 32-byte completion at offset 0x30 on a 512-bit build
fills the top 16 bytes of one cell and the bottom 16 bytes of the next, from a single receive
beat. Only a final completion can do this, because a non-final one ends on an RCB boundary. We
write the spilled row in the slot of its own beat, so the next completion is not held back
(DR-73). On a 512-bit build the spill goes into a second cell, which the allocator hands out
in the same cycle from another bank, away from the bank being read. On a 256-bit build it is
the second row of the cell that the beat starts, or the first row of a second cell when the
beat ends a cell. The second cell is linked in the same cycle as the first, so the link table
is kept in two halves, one for cells at even places in their list and one for odd places, and
the sequencer reads the half of the cell it frees.

The allocator promises a second cell one cycle ahead, while at least three banks hold two free
cells or more. It is formed from per-bank counts of the free cells that a take can reach, which
are flops, and stays off the path of the cycle's take. A cell freed into a free FIFO kept in
RAM reaches the FIFO's head two cycles after the free, so it joins that count two cycles late.
A bank gives at most one cell a cycle, and only the takes of the promise cycle lie between the
counts and the write, so at least two of those banks still have a cell away from the one being
read. For example, with eight cells free as 1, 2, 2 and 2 across the banks, the promise holds.
A nearly full buffer whose free cells sit in one or two banks withdraws it. The engine then
writes the spill in the empty slot behind the beat, which the receive parser has left free
(see Completion-to-R budget).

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
tags, so a tag that is being picked is answered once, with an error. A flushed tag is
quarantined like an expired one unless its void flag is set (see Tag states), because a data
link layer that keeps the link up can still deliver its completion after the release. A piece
that then finds no free tag borrows a quarantined one, which keeps its quarantine end (see Tag
states). Software releases the port once the flush has finished and no DMA transaction of
the port is outstanding.

The containment unit walks the tag state flops one tag per cycle, through the same read port
that the other owners use, and hands a flush for every waiting tag to the reassembly engine's
event slot. It keeps walking until the port is released, because a piece that was still queued
when containment started can take a tag behind the walk. Such a piece is also caught at issue.
The unit keeps the tag of the last issue in a register and hands it over as a flush in the
first cycle in which the walk visits no waiting tag, so the walk keeps its pace and a piece that
waited for a tag is failed within a few cycles. An issue while the register is full is left to
the walk. Every issue while the port is contained clears the clean mark of the last pass, so a
release never lands while an issued piece waits. The flush ends with the first pass that
finds every tag free or quarantined, sees no issue and finds the queues empty, so no count of
outstanding reads is needed. Error reports from the units are registered in the error log before
they are combined, and the per-kind counts are registered again ahead of the 32-bit counter
adders, so each stage holds one add. The walk's tag multiplexer reads 3 bits from up to 1024
flops, about ten levels of 2-to-1 multiplexers.

The peer router drops every write and completion of a contained source, or for a contained
port, whose first beat has not left, and a flag that rises stops such a first beat in that same
cycle. To keep the flags off the egress arbiters, a first beat requests its egress port whatever
the flags say. In a cycle where its source or its egress port is contained, its grant is masked,
nothing is offered, and its source drops the TLP whole. A running egress port loses that cycle,
at most once for each TLP that a contained source had buffered when containment started, because
later TLPs of the source are marked bad as they enter and never request.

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
     - About 2.28 us with whole reservations, so 64 KiB would keep the link about 91% busy
   * - Hold time of a 512-byte piece at 2 us
     - About 2.06 us, 65 KB in flight, which fits
   * - Piece limit (default build, all tags usable)
     - 512 bytes, whatever MRRS allows
   * - MRRS at reset
     - 512 bytes
   * - Tags in flight at 2 us, 512-byte pieces
     - About 127 of 256
   * - Link at MRRS 128 and 2 us, default build
     - 256 tags of 128 bytes hold 32.8 KB against about 64 KB needed, about 51%
   * - R target at 800 cycles latency
     - 85% of 64 B per cycle needs about 46 KB and 180 tags of 256 bytes
   * - Event cost on the receive stream
     - One cycle per timeout, flush or retry, inside the 7.6% margin of 34.1 over 31.5 GB/s

A read holds its cells from issue until each cell drains. With 2 us of device latency (1066
cycles) a piece keeps its cells for the issue time (about 16 cycles), the latency, the time its
data takes on the link and the time until its cells drain. Admission reserves a piece's cells
whole, and pieces issue in order, so when the buffer is full a new piece waits until the
oldest has drained completely. A 4 KB piece then holds its cells for 16 + 1066 + 69 + 64, about
1215 cycles or 2.28 us. The link would need 31.5 GB/s times 2.28 us, about 72 KB, in flight,
and 64 KiB (65.5 KB) covers about 91% of that. A 512-byte piece holds its cells for 16 + 1066 +
9 + 8, about 1099 cycles or 2.06 us, so it needs about 65 KB and fits.

We therefore cut pieces at a size of our own, the piece limit, below MRRS. PCIe lets a
requester issue reads smaller than MRRS, and smaller pieces cost nothing on the completion side,
because a completer splits a read at its MPS (at most 512 bytes here) and often at RCB anyway.
They cost tags and request headers. In the default build 128 pieces of 512 bytes fill the
buffer, well within 256 tags, and at the link rate about one transmit cycle in nine carries an
MRd, the same as with MRRS 512 before.

Two other fixes were set aside. Cutting a waiting piece to the cells that are free would make
the piece boundaries depend on when cells drain, so a verifier could not predict the MRds, and
in steady state cells free about one per cycle, so the cut pieces would shrink toward one cell
each and use up the tags. The cut would also put a subtract and a header update behind the
grant compare in the issue cycle. Granting a piece against cells that a streaming tag has yet to
free would close the gap too, but a host that holds R could then leave a completion without a
cell.

The limit follows the tags that the port may use, because with few tags 512-byte pieces could
not fill the buffer. With ``TAG_LIMIT`` at 32 in the default build they would hold only 16 KiB
in flight, a quarter of the link, so the limit becomes 64 KiB / 32 = 2048 bytes, the smallest
piece with which the tags can hold the whole buffer. The cut fills the link in the default build at every
MRRS from 512 up. Where the tags are few it fills as much as they allow. In a build of 64 KiB
and 32 tags at MRRS 4096, 2048-byte pieces hold their tags about 16 + 1066 + 35 + 32 = 1149
cycles, so 32 of them carry about 96% of the link, against 91% for 4 KB pieces and 50% for
1 KB pieces.

Small MRRS values are bound by tags rather than cells. At MRRS 128 the 256 tags of the default
build hold 32.8 KB, about half of what 2 us needs, and no cut of ours can help because a piece
may not exceed MRRS. At MRRS 256 the tags hold 65.5 KB, just the 64 KB needed.

For the R target, 800 cycles are 1.5 us. At 85% of 64 B per cycle, 54.4 bytes leave R every
cycle, and with the issue and return pipelines added about 850 cycles of data, 46 KB, must be
in flight. With 256-byte reads that is about 180 tags, within the 256 tags and 64 KiB of the
default build.

With one AXI ID the figure is set by how the run starts, not by the sequencer. The host sends
1600 reads of 256 bytes, and the first 256 take every tag and cell within 256 cycles. Their
completions return in random tag order, so after the first read's R beats R waits until the
reads at the head of the ID's chain are complete, while the receive stream runs full. From then
on R is busy in every cycle, because a popped tag promotes its successor in the same cycle and
the sequencer streams tags of one ID back to back. We sampled R, the receive stream,
issue, tags and cells in every cycle of the ``r_busy_one_id_one_port`` traffic (a test of
``make target-r-busy``). The first R
beat came at cycle 951 and the last at 8242, and all 892 idle R cycles fell between cycles 951
and 1966 (the test logs its idle cycles and gaps). Across seeds 1 to 5 the figure was 86.9% to 87.8%. With the promotion at the pop it
is still 87.8% on seed 1, over the same 7292 cycles, because 4-beat tags streamed back to back
with the promotion one cycle later too. The cycles are lost to the order in which the device
returns the first 256 reads, and once R has caught up it cannot run ahead of the receive
stream, which carries one beat per cycle as R does.

Pieces of one beat of one ID (64-byte reads, FIXED bursts) leave the ready FIFO one per cycle
too. They cannot keep R 85% busy at 800 cycles of latency, though, because each
64-byte read holds a tag for the whole round trip. 85% would need about 720 tags in flight, and
the 256 tags of the default build carry about a third of R
(``r_busy_one_id_one_port_64_bytes`` measures 32.3% in ``make target-r-busy``). In that test R streams the pieces of each
round trip of the tags back to back and then waits, 24 times, about 557 cycles for the next.

Peer reads are not sized for the link. A peer read keeps its table entry and its reservation
in the requester port's 8 KiB peer completion buffer for the whole round trip, and the
reservation counts one line per possible 64-byte completion as well as the payload. At 2 us the
buffer therefore holds at most 4 KiB of read data in flight, about 6% of the link. The 32 table
entries match it for reads of 128 bytes, so the buffer and not the table limits every read of
128 bytes or more. Filling the link would take about 128 KiB of buffer per port, which is not
built (interface specification, section Peer throughput, with the figures per read size).
After generic synthesis (``make synth-size`` on commit ``511a5ce``) the router with its four
tables of 32 entries is 225,243 cells and 34,740 flops, about 18% of the block's 1,286,000
generic cells with four ports. A completion compares its key with the 32 entries of its
requester port and registers the entry it found, and the checks and the egress arbitration take
the next cycle (DR-39), so a completion waits one cycle at the head of its source buffer.

At 533 MHz a stage holds about one 32-bit add, so window decode, credit tests, byte count
arithmetic and the realigners each get a registered stage. The cell list walk sustains one cell
per cycle without a RAM read feeding its own address in the same cycle. The per-ID chain walk
does feed its own address. The successor read for the ready FIFO's output goes through the
256-way mux of the done flags into the FIFO's next state, and that state's output tag is the
next read address of the successor and ID RAMs. The path is the one that already ended in the
front register, plus the RAM's address setup. If it misses timing, a second link table that
skips one tag, as the cell links do, would let the walk read one tag ahead.
