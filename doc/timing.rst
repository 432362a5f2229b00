Timing
======

Tincal-RC runs on one clock, ``clk_i``, at 533 MHz (1876 ps) on ASAP7, with the
platform's fakeram and fakeregfile macros behind the RAM wrappers. We time it
with the stock OpenROAD flow scripts, at the slow corner (WC: SS, 0.63 V,
100 C) for setup and the fast corner (BC) for hold. This page records what the
flow gives before placement, so that a path short of the period can be fixed
in the RTL while the RTL is still open. All slacks are in picoseconds.

Flow setup
----------

The flow synthesizes ``tcl_rc_syn`` from ``syn/tcl_rc_syn.sv``, which turns
integer build sizes into the configuration struct and instantiates
``tcl_rc_top``. The sources come from ``rtl/tcl_rc.f`` without
``rtl/asap7/``, because the macros are black boxes in synthesis and are
described by the platform's LEF and Liberty files.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - File
     - Content
   * - ``syn/orfs/config.mk``
     - Flow configuration. Build sizes are set with ``TCL_PORTS``,
       ``TCL_DATA_BITS``, ``TCL_TAGS``, ``TCL_BUFFER_KIB`` and
       ``TCL_AXI_ID_BITS``, and each build gets its own flow variant
       (``p4_d512_t256_b64_i8`` for the default build).
   * - ``syn/orfs/canonicalize.tcl``
     - Shares one port module among the ports and marks the units kept whole in synthesis
   * - ``syn/orfs/constraint.sdc``
     - Clock and port delays
   * - ``syn/orfs/pre_floorplan.tcl``
     - Turns off recovery and removal checks for the floorplan step
   * - ``syn/orfs/report_timing.tcl``
     - Cell and macro counts, WNS and TNS, the 400 worst endpoints and the
       20 worst paths at WC
   * - ``syn/orfs/report_paths.tcl``
     - The worst path of each named group below
   * - ``syn/orfs/size.tcl``
     - Cells, flops and macros per instance after generic synthesis (``make synth-size``)
   * - ``syn/orfs/orfs.mk``
     - The ``synth``, ``synth-size`` and ``gate`` targets

The configuration uses the slang frontend, ``SYNTH_ARGS = -noabc`` and an
empty ``ADDER_MAP_FILE``. The flow still maps gates with ABC after the
generic synthesis. Both corners are loaded (``CORNERS = WC BC``), each with
the macros' Liberty files added to its cell libraries. The flow's slang
frontend treats every cell named in ``ADDITIONAL_LIBS`` as a black box, so
the macro names in ``tcl_sram_macro`` and ``tcl_regfile_macro`` bind to the
Liberty views.

Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``). When the flow flattened the design,
ABC mapped every port at once and ran for hours without a result. slang elaborates each
instance into a module of its own, so the four ports arrive as four identical modules.
``canonicalize.tcl`` runs in the flow's first Yosys step and points every port instance at
the module of port 0, once it has found the dumps of each port's modules equal to those of
port 0 with generated names left out. It then sets ``keep_hierarchy`` on the units named in
``TCL_KEEP_UNITS``: the port, the reassembly engine, the receive parser, the write and read
engines, the inbound engine and completer, the ordering queues, the tag tracker, the host front
end, the registers, the peer router, the DMA master and the message unit. The flow also keeps
modules above ``SYNTH_MINIMUM_KEEP_SIZE`` (set to 5,000 NAND2 equivalents), but in the runs
below no further module reached it, and every other module was flattened into the unit around
it. ABC then maps each kept module on its own, and one port only once.
The ABC pass of this Yosys maps one module after another, so ``NUM_CORES`` does not shorten it.

Every input except ``clk_i`` has an input delay of at most 562.8 ps (30% of
the period) and at least 0, counted from the clock at one of the design's own flops (see
Placement and routing for the reason), and every output has the same output delays,
counted from the clock edge.
``rst_ni`` is timed as a data input. It feeds only ``tcl_reset_sync``, whose
output resets the rest of the design.

Recovery and removal checks are off before placement. The synchronized reset
drives every flop with a reset (2,271 in the small build) through one
unbuffered net until placement, and its recovery slack of -11,991 ps there
says nothing about the RTL. The floorplan's timing repair would otherwise
chase it. The checks are on again from placement on, where the reset tree is
buffered.

Running it
----------

``make synth`` synthesizes one build with the flow and prints its cell count, macro count,
worst slack and TNS at WC, the slack of the named paths below and the run times of the two
Yosys steps (see the build chapter). It runs outside CI and works in ``build/orfs``. With no
arguments it synthesizes the default build, and a smaller build is picked on the command line,
for example ``make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8
TCL_AXI_ID_BITS=4`` for the min build (flow variant ``p1_d256_t32_b8_i4``).

The SDC names the clock period through a Tcl variable, which the flow's period extraction for
ABC does not read, so ABC mapped the runs below without a delay target (no ``-D`` in
``1_2_yosys.log``). The slacks are those of OpenSTA on the mapped netlist and are not affected,
but ABC may do better once it gets the period.

Results
-------

The runs below started from commit ``cea995d`` of ``main`` on a shared machine (8 cores, load
average about 30 from other jobs), with ``ORFS_CORES=4`` for the default build and
``ORFS_CORES=2`` for the min build.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Result
     - Default build (``make synth``)
     - Min build (``make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4``)
   * - Standard cells
     - not finished
     - 286,847
   * - Flops
     - not finished
     - 50,429
   * - Macros
     - not finished
     - 118
   * - Worst setup slack at WC
     - not finished
     - +61.2 ps
   * - WNS and TNS at WC
     - not finished
     - 0 and 0
   * - Yosys run time (canonicalize and synthesis)
     - first run stopped in ABC after 1 h 46 min
     - 17 s and 25 min 48 s, of which 16 min 33 s in ABC
   * - Peak memory of Yosys
     - 1.8 GB (first run, until it was stopped)
     - 0.7 GB

The default build has no figure yet. The first run shared the four ports, mapped the
reassembly engine in about 5 minutes and the DMA master in about 2, and then stayed in ABC on
the host front end (``tcl_host_frontend``, 105,000 generic cells, most of them the per-ID tables
of ``tcl_ar_queue`` and ``tcl_id_target``) with about a third of a core. It was stopped 1 hour
46 minutes after it started, 1 hour 30 minutes of it on that module. After 75 minutes we started
a second run that also keeps the host front end's parts (``tcl_ar_queue``, ``tcl_id_target``,
``tcl_host_write``, ``tcl_r_merge``, ``tcl_ar_decode``) and the larger parts of the router, the
reassembly engine, the write engine and the ordering queues, 42 kept modules in all. It spent
about 25 minutes in ABC on ``tcl_ar_queue`` and had mapped 10 of its 43 modules after 1 hour
18 minutes, when the figures on this page were taken. Its result is not recorded here. ABC's
speed script runs five rounds of ``&syn2``, ``&if -g`` and ``&synch2`` on each module, and the
wide read multiplexers of the per-ID tables are where it spends its time, but we have not
measured which step. The area script (``ABC_AREA = 1``) was not tried.

The worst path of the min build starts at the port's containment state (``tcl_contain``
``state_o``), which fans out through an inverter to 37 loads, enters the inbound engine, runs
through the completion handshake of the ordering queues and back into the inbound engine's
non-posted FIFO (``u_np_lane.u_np_fifo``, the read-bank flop of its RAM), 30 cells deep in all.
It meets 1876 ps with 61.2 ps to spare and no wire delay, so it is the first path to watch
after placement. Registering the containment state where each unit samples it would take
most of it away.

RAM macros
----------

Every RAM wrapper of the default build becomes the macros below. The list comes from the
generic synthesis netlist of ``make synth-size`` (``build/size/<variant>_macros.txt``), which
elaborates the same RAM wrappers as the flow. The flow's netlist of the min build has 118
macros from the same wrappers at its smaller sizes (16 ``fakeram7_128x64`` for the cells). The
counts are per port, except for the peer router, which exists once. They agree with the RAM
table of the architecture chapter, except that the reassembly engine's ready FIFO, listed
there in flops, now keeps all but its two oldest entries in two RAM banks.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - RAM wrapper instance
     - Macro
     - Count
   * - ``u_cpl_reasm.u_buffer.gen_bank[0..3].u_bank`` (cells)
     - ``fakeram7_256x256``
     - 2 each, 8
   * - ``u_cpl_reasm.u_buffer.u_link`` (cell links)
     - ``fakeregfile_128x64``
     - 2
   * - ``u_cpl_reasm.u_buffer.u_poison``
     - ``fakeregfile_32x46``
     - 1
   * - ``u_cpl_reasm.u_alloc.gen_bank[0..3].u_free`` (cell free FIFOs)
     - ``fakeregfile_32x46``
     - 2 each, 8
   * - ``u_cpl_reasm.u_rmw.u_dyn`` (tag progress)
     - ``fakeregfile_128x64``
     - 4
   * - ``u_cpl_reasm.u_sequencer.u_records`` (done records)
     - ``fakeregfile_128x64``
     - 4
   * - ``u_cpl_reasm.u_order.u_tails``, ``u_next`` and ``u_ids`` (ID chains)
     - ``fakeregfile_32x46``
     - 2 each, 6
   * - ``u_cpl_reasm.u_order.u_ready.gen_bank[0..1].u_bank`` (ready FIFO)
     - ``fakeregfile_32x46``
     - 1 each, 2
   * - ``u_cpl_reasm.u_barrier.u_held`` (barrier queue)
     - ``fakeregfile_128x64``
     - 1
   * - ``u_tag_tracker.u_issue_table``
     - ``fakeregfile_128x64``
     - 4
   * - ``u_tag_tracker.u_short_list.gen_bank[0..1].u_bank`` (tag free list)
     - ``fakeregfile_32x46``
     - 1 each, 2
   * - ``u_tag_tracker.u_timer_wheel.u_deadline_table``
     - ``fakeregfile_64x64``
     - 1
   * - ``u_ob_write.u_data`` (posted data rows)
     - ``fakeregfile_128x64``
     - 16
   * - ``u_ob_write.u_rows`` (row strobes and addresses)
     - ``fakeregfile_128x64``
     - 4
   * - ``u_ob_order.gen_cpl[0..1].u_queue.u_fifo`` (completion data)
     - ``fakeregfile_128x64``
     - 12 each, 24
   * - ``u_ib_engine.u_posted_data_fifo``
     - ``fakeregfile_128x64``
     - 16
   * - ``u_ib_engine.u_posted_fifo`` (posted headers)
     - ``fakeregfile_32x46``
     - 9
   * - ``u_ib_engine.u_np_lane.u_np_fifo`` (non-posted headers)
     - ``fakeregfile_32x46``
     - 8
   * - ``u_ib_completer.u_beat_fifo`` (device read data)
     - ``fakeregfile_32x46``
     - 12
   * - One port
     - 
     - 132
   * - ``u_p2p_router.gen_source[0..3].u_posted`` and ``u_cpl`` (peer buffers)
     - ``fakeregfile_32x46``
     - 15 each, 120

The four ports and the router give 648 macros. A peer buffer of 16 beats of about 650 bits
takes 15 macros of 32 words, half of each unused, because the register file macros are at
most 64 bits wide.

Size of the build
-----------------

``make synth-size`` counts the cells, flops and macros of every instance after Yosys's generic
synthesis (gates before ABC, so the counts are larger than the mapped ones). The table gives
the default build at commit ``cea995d`` of ``main``, one port and the units shared by all
ports. The rows from the ordering queues to the credit manager are parts of the port. The block
has four ports, so it holds about 999,000 generic cells, 259,000 flops and 648 macros.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Instance
     - Cells
     - Flops
     - Macros
   * - Root port (``tcl_port``), one of four
     - 180,480
     - 53,864
     - 132
   * - Ordering queues (``tcl_ob_order``)
     - 37,459
     - 14,458
     - 24
   * - Receive parser (``tcl_rx_parser``)
     - 19,360
     - 10,808
     - 0
   * - Write engine (``tcl_ob_write``)
     - 26,271
     - 7,947
     - 20
   * - Reassembly engine (``tcl_cpl_reasm``)
     - 32,629
     - 6,035
     - 36
   * - Inbound completer (``tcl_ib_completer``)
     - 14,630
     - 5,348
     - 12
   * - Inbound engine (``tcl_ib_engine``)
     - 17,234
     - 4,006
     - 33
   * - Error log (``tcl_err_log``)
     - 10,623
     - 2,283
     - 0
   * - Read engine (``tcl_ob_read``)
     - 3,010
     - 1,106
     - 0
   * - Tag tracker (``tcl_tag_tracker``)
     - 13,588
     - 1,010
     - 7
   * - Credit manager, admission, containment and the port's own logic
     - 5,676
     - 863
     - 0
   * - Peer router (``tcl_p2p_router``)
     - 126,915
     - 19,940
     - 120
   * - Host front end (``tcl_host_frontend``)
     - 104,792
     - 15,438
     - 0
   * - Registers (``tcl_regs``)
     - 36,558
     - 5,203
     - 0
   * - DMA master (``tcl_dma_master``)
     - 7,022
     - 2,655
     - 0
   * - Message unit (``tcl_msg_unit``)
     - 1,806
     - 273
     - 0
   * - One port and the shared units
     - 457,575
     - 97,375
     - 252

A 512-bit beat with its header is about 650 bits, and most of the flops are such beats held in
pipeline stores. In one port, the ordering queues keep three ``tcl_skid`` buffers (1,300
flops each), the read buffers of the two completion FIFOs (1,427 each), and two non-posted
FIFOs in flops just under the 4,096-bit RAM limit (3,613 and 2,855). The receive parser keeps
three 4-beat peer FIFOs (2,607 flops each) and a 3-beat completion FIFO (1,821). The write
engine's TLP reader holds a 4-beat row FIFO (2,611) and a realigner (1,299), and the inbound
completer another realigner (1,297) and its 32-entry read FIFO (2,032). Of the shared units,
the peer router keeps a two-beat read buffer in front of each of its eight RAM beat FIFOs
(1,303 flops each) and a two-entry non-posted FIFO per source (1,302 each). A peer beat is
thus held in the receive parser, in the router's RAM and in its read buffer. The host front
end's per-ID tables (``tcl_id_target`` twice and the held counts and chain tails of
``tcl_ar_queue``) are 9,852 and 3,523 flops with wide read multiplexers, 62,636 and 22,322
cells. They need up to four reads a cycle, which a 1R1W macro cannot give.

No store in the synthesis scripts or in the common blocks could move into a RAM wrapper
without a change in behaviour. A ``tcl_fifo`` in RAM takes two cycles more from push to head,
its two-entry read buffer stays in flops, and several of the FIFOs above sit inside a credit
loop sized to their depth (the row FIFO of the write engine's reader is one), so lowering the
flop limit of ``tcl_fifo`` would cost throughput there. ``tcl_skid`` and ``tcl_read_buffer``
need both of their entries for one transfer a cycle. The counts after this work are therefore
those in the table. The stores above that could move are listed with their owners as known
issues in the verification chapter.

Paths followed by name
----------------------

The RTL behind the first rows of the table in the next section has changed since it was
timed. ``syn/orfs/report_paths.tcl`` (run by ``make synth``) reports the worst path of each
group below on the current RTL, as ``tcl_path`` lines in ``tcl_paths_synth.log``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Path
     - Group
     - Min build
     - Default build
   * - APB decode into the counter clears (from ``apb_*`` to ``tcl_regs`` ``counter_q``)
     - ``apb_to_counters``
     - +377.3
     - not run
   * - Any path into the counters
     - ``counter_clears``
     - +73.1
     - not run
   * - Reassembly ready-FIFO pick (from ``tcl_reasm_order``)
     - ``ready_fifo_pick``
     - +1010.5
     - not run
   * - ``s_axi_rready`` into the per-ID counts of ``tcl_id_target``
     - ``rready_to_id_counts``
     - +895.4
     - not run
   * - Any path into the per-ID counts
     - ``id_count_tables``
     - +807.1
     - not run
   * - ``rx_ready_o``
     - ``rx_ready``
     - +1069.7
     - not run
   * - Barrier compare at a queue head (from the ordering queues' FIFO heads)
     - ``queue_head_barrier``
     - +597.9
     - not run
   * - Peer decode (from the receive parser through the peer router)
     - ``peer_decode``
     - +915.4
     - not run

Each group gives the worst path among all paths that match it, so the path named in the first
column has at least that slack. In the min build the worst path from the queue heads ends in
the completion reservation count of the ordering queues, and the worst path from the receive
parser through the router runs from its peer FIFO into the router's beat FIFO, not through the
window decode. ``rx_ready_o`` now comes straight from a flop (1069.7 ps is the output delay budget left after
the clock-to-output of that flop). The APB address still reaches the counters, through the
port's register decode and back into ``tcl_regs``, but with 377.3 ps to spare in the min build.
The worst paths into the counters and into the per-ID counts start at the containment state of
a port, like the worst path of the build.

Paths found on the earlier RTL
------------------------------

The table groups the 20,000 worst endpoints of the default-size port by start
and end module, in order of slack, on the RTL before the tables indexed by tag and ID moved
into RAMs. They were taken from the synthesized netlist of a one-port flat run at 512 bits,
which has the same slacks as the floorplan. The first two groups hold the 20 worst paths
of the build. The others are the worst paths between flops, which do not
depend on the assumed port delays. Each row gives the RTL cause and the change
we ask for. None of them fails today, but the first three have less than
400 ps left before any wire, and the lookups in them run over flop arrays of
several thousand bits that will spread across the block.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 36 26

   * - From and to
     - Slack
     - Endpoints
     - RTL cause
     - Fix
   * - ``rx_hdr_i`` to ``rx_ready_o``
     - +269.9
     - 1
     - ``tcl_rx_parser`` decodes ``rx_ready_o`` from the header of the beat on
       offer (``forward`` uses ``is_cpl``, ``header_bad`` and the 16-bit
       requester ID compare), so a data input reaches a ready output without a
       flop. The small build has 210.7 ps here.
     - Drive ``rx_ready_o`` from flops only, with a ``tcl_skid`` on the
       receive stream or a ready that does not look at the header. Since done
       (a ready flop set from the completion FIFO's count). Its slack on the
       current RTL is under Paths followed by name.
   * - ``apb_paddr`` to ``tcl_regs`` ``counter_q``
     - +302.2
     - 815
     - The APB address is decoded in the access cycle into the clear of every
       event counter, and each counter's next value is a saturating 32-bit
       increment behind that clear. Four ports give this decode four times
       the fanout.
     - Register the decoded write and clear one cycle later, with
       ``pready`` low for that cycle.
   * - ``tcl_reasm_order`` ``pick_tag_q`` to ``fifo_q``
     - +396.9
     - 4,625
     - In one cycle the picked tag looks up ``tag_id_q``, then
       ``tail_valid_q`` and ``tail_tag_q`` for ``pick_is_tail``, and
       ``next_q``, then ``tag_state_i`` for ``promote_done``. Each is a
       256-way mux, and ``push_promote`` then selects the ready-FIFO write
       address (``write_ptr_q`` plus ``push_commit``) over 256 entries.
     - Keep a per-tag successor bit, written with ``next_q``, so
       ``pick_is_tail`` needs one lookup. Register ``promote_tag`` and its
       state for one more stage, and extend the direct compare with a commit
       to that extra cycle. The RTL now has the successor bit, keeps the
       tails in a RAM and reads ``promote_done`` from a per-tag flop. The
       successor now comes from a RAM read at the pop, and the ready FIFO
       writes two RAM banks behind a front register instead of a 256-entry
       flop array. Its slack on the current RTL is under Paths followed by
       name (``ready_fifo_pick``).
   * - ``rx_dw_count_i`` to ``tcl_rx_parser`` ``shape_bad_q``
     - +460.8
     - 607
     - The payload count is added and compared with the header length in the
       cycle the beat arrives at the port.
     - The same input register as the first row.
   * - ``s_axi_rready`` to ``tcl_id_target`` ``count_q``
     - +515.8
     - 2,377
     - An accepted RLAST selects one of 256 counts, decrements it and writes
       it back in the handshake cycle.
     - Register ``rlast_done`` and ``s_axi_rid`` and decrement a cycle later.
       A count that is one too high for a cycle only holds a read back.
   * - ``tcl_ar_decode`` ``dec_ar_o`` to ``tcl_id_target`` ``count_q``
     - +525.7
     - 183
     - The take side of the same table reads count and target for
       ``allow_o``, increments and writes back in one cycle.
     - Register the take as well, and compare a pending take with the next
       lookup of the same ID so that ``allow_o`` stays exact.
   * - ``tcl_ob_read`` piece skid to ``sums_q.page``
     - +593.7
     - 20
     - A 52-bit page add (``piece_q.page`` plus the start's page bits) on its
       own stage.
     - None needed. Keep nothing else in this stage.
   * - ``tcl_reasm_rmw`` ``s2_tag_q`` to ``tcl_cell_buffer`` ``poison_q``,
       ``tcl_cell_alloc``, ``ctx_q`` and the tag state
     - +600.1
     - 2,275
     - S2 reads ``tag_state_i[s2_tag_q]`` (256-way) for ``waiting``, runs the
       check chain to ``accept``, ``row_go`` and ``take_cell``, and the same
       cycle decodes the new cell into 1,024 poison flops, the free FIFO
       pointers and the tag state.
     - Read the tag state in S1 and carry ``waiting`` into S2, with the same
       forwarding of a commit that ``s1_xhyp`` uses for the list. The poison
       flags have since moved into a RAM, which takes the 1,024-way decode off
       this path.
   * - ``tcl_timer_wheel`` ``act_tag_q`` to the short free list of
       ``tcl_tag_tracker``
     - +764.3
     - 2,065
     - ``tag_state_i[act_tag_q]`` (256-way) decides ``free_valid_o``, which
       pushes the tag into the free list's flop array in the same cycle.
     - None needed yet. It is the first to watch if 1,024 tags are built.

The netlist names some flops after the output they drive (``s2_tag_q`` shows
as ``commit_tag_o``, the timer's ``act_tag_q`` as ``free_tag_o`` and
``sums_q.page`` as ``address``).

Hold on the synthesized netlist shows two paths from ports with a minimum input delay of
0, ``link_up_i`` into ``tcl_fc_manager`` (-18.9 ps) and ``tx_ready_i`` into
``tcl_tx_arb`` (-7.5 ps). The flow's hold repair buffers such paths, and they
need no RTL change.

What was not run
----------------

Placement, clock tree synthesis, routing and the flow's repair steps were not run on the
builds above, so there is no wire delay, no clock skew and no hold repair in these figures,
and hold was not reported for the min build. The four-port default build did not finish
synthesis, so it has no cell count, no slack and no figure for the named paths, and its RAM
list comes from the generic synthesis of ``make synth-size``. Builds with more than 256 tags
were not synthesized. Nothing in the RTL was refused by the flow. slang read every file and
Yosys reported no problem in its check of the min build.

Placement and routing
---------------------

A port at the default sizes synthesizes to about 240,000 cells, far past the 40,000 that the
flow places and routes in an hour or so, so ``make pnr`` lays the block out unit by unit. Each
unit is a flow variant of the same ``syn/orfs/config.mk`` and ``syn/orfs/constraint.sdc``,
picked with ``TCL_UNIT``. A unit is laid out at the default sizes when it synthesizes to
fewer than about 40,000 cells, and otherwise at the smallest sizes of the specification's
range (one port, 256-bit data, 32 tags, 8 KiB and 4-bit IDs).

.. list-table::
   :header-rows: 1
   :widths: 18 34 24 24

   * - Unit (``UNIT=``)
     - Modules
     - Cells after synthesis at the default sizes, macros in parentheses
     - Laid out at
   * - ``msg_unit``
     - ``tcl_msg_unit``
     - 2,504
     - default
   * - ``err_log``
     - ``tcl_err_log`` with ``tcl_contain``
     - 12,394
     - default
   * - ``dma_master``
     - ``tcl_dma_master``
     - 15,965
     - default
   * - ``ob_read``
     - ``tcl_ob_read`` with ``tcl_tag_tracker``
     - 16,289 (7)
     - default
   * - ``ib_engine``
     - ``tcl_ib_engine``
     - 25,064 (33)
     - default
   * - ``regs``
     - ``tcl_regs``
     - 38,156
     - default
   * - ``cpl_reasm``
     - ``tcl_cpl_reasm``
     - 44,271 (36)
     - smallest
   * - ``ob_write``
     - ``tcl_ob_write``
     - 45,333 (20)
     - smallest
   * - ``rx_parser``
     - ``tcl_rx_parser``
     - 54,623
     - smallest
   * - ``ob_order``
     - ``tcl_ob_order``, which contains ``tcl_tx_arb``
     - 77,588 (24)
     - smallest
   * - ``host_frontend``
     - ``tcl_host_frontend``
     - not measured
     - smallest
   * - ``p2p_router``
     - ``tcl_p2p_router``
     - not measured
     - smallest

The cell counts come from the flow's synthesis report (``synth_stat.txt``) of each unit at the
default sizes. The host front end's synthesis at the default sizes was stopped in ABC after
35 minutes and the router's was not started, so both are set to the smallest sizes without a
count. Each carries the 512-bit paths of all four ports, more than the ordering queues carry
for one. The credit manager, admission control, the inbound completer and the reset
synchronizer are small and belong to no unit, so they are not laid out.

Layout tops
~~~~~~~~~~~

Each unit has a top ``syn/units/tcl_<unit>_syn.sv`` with the five integer sizes of
``syn/tcl_rc_syn.sv``. It builds the configuration struct with ``tcl_cfg_make``, takes the
struct types of that build from the class ``tcl_unit_types`` in ``syn/units/tcl_unit_pkg.sv``
(the same ``tcl_typedef.svh`` macros that ``tcl_rc_top`` and ``tcl_port`` use) and connects
the unit with ``.*``, so every port of the unit is a pin of the layout. The read engine is
joined to its tag tracker by the free tag and the issue, and the error log to containment by
the trigger, the release request and the containment state, entered and release-pending
signals, as in ``tcl_port``. The other signals of both stay at the pins.

The tops are read by slang in the flow and pass ``slang -Werror``. Verilator 5.052 does not
accept a type parameter taken from a class (it reports dotted expressions in parameters), so
the tops are not part of ``make lint``.

Flow settings
~~~~~~~~~~~~~

The variants keep the settings of the whole block (``CORNERS = WC BC``, the macros' LEF and
Liberty files, a macro halo of 2 um and a placement density of 0.55) except for the core
utilization. A unit
has many pins for its size (the error log has 2,320 for its 12,394 cells), so its core
utilization is 30% rather than 40% to give the pins more edge. The DMA master has 4,803 pins
for about 16,000 cells, and at 30% the pin placer found room for only 3,656 of them at its
spacing of two tracks on M4 and M5. Its core utilization is therefore 15%
(``TCL_UTILIZATION_tcl_dma_master`` in ``syn/orfs/config.mk``), which gives an edge of about
500 um against the 461 um it asked for.

Timing repair aims 10 ps past zero (``SETUP_SLACK_MARGIN`` and ``HOLD_SLACK_MARGIN``). The
repair after global routing times the layout on estimated parasitics, while the final report
uses parasitics extracted by OpenRCX from the routed layout. With no margin the message unit
came out of the repair with no hold violation on the estimate and then missed hold by 2.0 ps at
WC and 1.3 ps at BC on the extraction. The margins are flow settings and change no constraint.
The clock stays at 1876 ps.

The margin costs hold buffers. The resizer stops with an error once its buffers reach 20% of
the instances, and the error log's hold repair in clock tree synthesis reached that limit at
3,457 buffers, with the worst hold slack at +5.4 ps against its target of +10 ps. The flow has no setting for the
limit, so ``syn/orfs/repair_budget.tcl``, sourced before clock tree synthesis and global
routing (``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL``), wraps ``repair_timing`` and passes
``-max_buffer_percent 40``. The error log then finished clock tree synthesis with 3,867 hold
buffers.

Input delays count from the clock at one flop of the unit (``set_input_delay
-reference_pin``), not from the ideal clock edge. After clock tree synthesis even the message
unit's tree (281 sinks, two or three buffers deep) reaches its flops 120 to 134 ps after the
edge at WC and 65 to 75 ps at BC, and a larger unit's tree is deeper. Counted
from the ideal edge, every input bit that reaches a flop through a short path fails hold by
about that much. The first runs showed it. With a minimum input delay of 0 from the edge, the
message unit stopped in clock tree synthesis when hold repair reached the resizer's buffer
limit after 729 buffers. With 100 ps, the message unit passed, but the error log stopped the
same way after 3,516 buffers, with 1,450 endpoints failing hold by up to 115 ps and 54 ps
still left on ``report_i`` into ``report_q``. In the whole block an input is driven by a flop
of a neighbouring unit on the same balanced tree, so it changes one insertion delay and a
clock-to-Q after the edge. Counting from one of our own flops takes that insertion delay off
in hold (within the skew between the two flops) and adds it in setup, where the ideal edge had
given it away. Outputs still count from the ideal edge, which is pessimistic for setup by the
insertion delay and makes no difference to hold. There are no timing exceptions.

Reading the results
~~~~~~~~~~~~~~~~~~~

After the final report, ``syn/orfs/pnr_signoff.tcl`` (the flow's ``POST_FINAL_REPORT_TCL``)
writes ``6_tcl_signoff.rpt`` beside the flow's reports. It holds the cell count (without
fillers and tap cells), the macro count, the number of signal nets with two or more pins and
no wire, and the WNS, TNS, worst setup slack and worst hold slack at each corner.
``syn/orfs/pnr_report.py`` reads that file, the last violation count in the detailed
router's log ``5_2_route.log`` and the elapsed time in every step log, and prints one table.
It fails on a missing file, a missing line or a line it cannot parse, and on a unit with an
unrouted net, a router DRC violation, or a negative setup or hold slack at either corner.
``make pnr`` then fails too, as it does when a unit's flow stops.

``make pnr`` runs every unit, smallest first, and then the table. ``make pnr UNIT=msg_unit``
runs one unit, and ``PNR_CORES`` (4 by default) sets the flow's threads. The flow works in
``build/orfs`` and needs ``FLOW_HOME``.

Results
~~~~~~~

The figures below were measured with the settings in the repository, each unit with
``make pnr UNIT=<unit> PNR_CORES=2``, two units at a time on a shared machine (8 cores and
24 GB, load average 15 to 25 from other jobs). ``syn/orfs/pnr_report.py`` read the reports of
the two units that reached the end and printed:

.. code-block:: text

   variant                           cells  macros  unrouted  DRC  WC WNS  WC TNS  WC setup  WC hold  BC WNS  BC TNS  BC setup  BC hold    time  result
   tcl_msg_unit_p4_d512_t256_b64_i8   3374       0         0    0     0.0     0.0      49.1     42.0     0.0     0.0     423.2     18.3  14 min    pass
   tcl_err_log_p4_d512_t256_b64_i8   20141       0         0    0     0.0     0.0      25.1      7.3     0.0     0.0     374.6      7.5  78 min    pass

Slacks are in picoseconds. The time is the sum of the step logs' elapsed times with two
threads, and the cell count leaves out fillers and tap cells.

The message unit was laid out twice with the margins. The first run (28 minutes) passed clock
tree synthesis and global routing before the buffer limit was raised, with one hold buffer in
each. The second started from clean results with every setting in the repository and gave the
same figures in 14 minutes. Hold now has 42.0 ps to spare at WC and 18.3 ps at BC, where the
run without margins had missed by 2.0 and 1.3 ps.

The error log took three calls of ``make pnr UNIT=err_log``, each taking up where the one
before had stopped. The first stopped in clock tree synthesis at the resizer's buffer limit,
as described under Flow settings. In the second, hold repair started from 1,350 failing
endpoints (worst -46.5 ps at WC, every one of them a bit of ``report_i`` going straight into
``report_q``) and added 3,867 buffers, which makes up most of the difference between its
20,141 cells and the 12,394 of synthesis. Global routing left setup at +7.7 ps on the estimate
(on ``reg_resp_o``) and added two hold buffers. Its detailed router was then stopped by the
kernel when the machine ran out of memory, at 6.5 GB after 42 minutes. The third call routed
the unit in 51 minutes with a peak of 6.4 GB, from 4,828 violations after the first iteration
to none after the fifth. The 78 minutes of the table count the steps of the finished layout.

The detailed router of these units takes 6 to 9 GB, so on this machine only one unit at a
time can route. The DMA master stopped twice before routing finished:

* Its first run stopped at pin placement. Its 4,803 pins did not fit a 30% die, which is why
  it now has its own utilization (see Flow settings).
* Its second run placed the pins at 15%, repaired hold after clock tree synthesis with 627
  buffers, found no setup violation after global routing and added 27 hold buffers there.
  The kernel stopped its detailed router for lack of memory at 9.0 GB, in its first
  iteration and 23 minutes after the step started.

What was not run
~~~~~~~~~~~~~~~~

A third run of the DMA master, ``make pnr UNIT=dma_master PNR_CORES=2``, had restarted the
detailed router from its global routing when these figures were taken. The read engine with
its tag tracker (``ob_read``) has been taken through global routing by the flow's own
``grt`` target with the same configuration and sizes. It waits for
``make pnr UNIT=ob_read PNR_CORES=2`` to route it after the DMA master. After its clock tree
synthesis, 88 of its outputs (``issue_o``) missed setup by up to 21.8 ps at WC on placement
parasitics. The path starts at the tag tracker's outstanding count, compares it with the
limit (``outstanding_q < limit_q`` in ``free_valid_o`` of ``tcl_tag_tracker``) through a
chain of majority cells, and runs through the read engine's issue decision to the pins, behind
a clock tree 314 ps deep. Computing the compare a cycle early from the next value of the count,
into a flop, would take it off this path. The repair after global routing
found no setup violation on it. The final report will tell whether the path needs a register.

The inbound engine, the registers and the six units at the smallest sizes (``cpl_reasm``,
``ob_write``, ``rx_parser``, ``ob_order``, ``host_frontend`` and ``p2p_router``) were not run.
Routing the larger ones will need more memory than this machine had free.
