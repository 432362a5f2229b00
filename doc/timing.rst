Timing
======

Tincal-RC runs on one clock, ``clk_i``, at 533 MHz (1876 ps) on ASAP7, with the
platform's fakeram and fakeregfile macros behind the RAM wrappers. We time it
with the stock OpenROAD flow scripts, at the slow corner (WC: SS, 0.63 V,
100 C) for setup and the fast corner (BC) for hold. The whole block is
synthesized and timed before placement, so that a path short of the period can
be fixed in the RTL while the RTL is still open, and it is placed and routed
unit by unit (see Placement and routing). All slacks are in picoseconds.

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
   * - ``syn/orfs/budgets.tcl``
     - Port budgets of the unit layouts from the whole-block netlist (``make budgets``, see
       Port budgets)
   * - ``syn/orfs/budgets/``
     - The generated budget files, one for each unit at the sizes it is laid out at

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
end, the registers, the peer router, the DMA master, the message unit, the error log and
containment. The flow also keeps modules above ``SYNTH_MINIMUM_KEEP_SIZE`` (set to 5,000 NAND2
equivalents), but in the runs below no further module reached it, and every other module was
flattened into the unit around it. ABC then maps each kept module on its own, and one port
only once.
The ABC pass of this Yosys maps one module after another, so ``NUM_CORES`` does not shorten it.

Every input except ``clk_i`` has an input delay of at most 562.8 ps (30% of
the period) and at least 0, counted from the clock at one of the design's own flops (see
Placement and routing for the reason), and every output has the same output delays,
counted from the clock edge. These are the block's own port delays. A unit layout takes
its port delays from its budget file instead (see Port budgets).
``rst_ni`` is timed as a data input. It feeds only ``tcl_reset_sync``, whose
output resets the rest of the design.

Recovery and removal checks are off before placement. The synchronized reset
drives every flop with a reset through one unbuffered net until placement, so
its recovery slack there says nothing about the RTL, and the floorplan's timing
repair would otherwise chase it. The checks are on again from placement on,
where the reset tree is buffered.

Running it
----------

``make synth`` synthesizes one build with the flow and prints its cell, flop and macro counts,
worst slack and TNS at WC, the slack of the named paths below and the run times of the two
Yosys steps (see the build chapter). It runs outside CI and works in ``build/orfs``. With no
arguments it synthesizes the default build, and a smaller build is picked on the command line,
for example ``make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8
TCL_AXI_ID_BITS=4`` for the min build (flow variant ``p1_d256_t32_b8_i4``).

The flow reads the period from ``set clk_period`` in the SDC and passes it to ABC as ``-D
1876``, which ``1_2_yosys.log`` shows on its ``abc`` command line. ``make synth`` maps with the
flow's area script (``ABC_AREA=1``, set by ``SYNTH_ABC_AREA`` in ``syn/orfs/orfs.mk``), because
with the speed script ABC spent 55 minutes on the host front end of the default build alone.
With the area script ABC maps every kept module of the default build in 14 min 29 s (see
Results). The slacks below are those of OpenSTA on the mapped netlist, before placement and its
timing repair.

Results
-------

Both builds below were synthesized with ``make synth`` and the area script, on a machine shared
with simulations and layouts, on commit ``4898663``, the current RTL, the min build as the first
step of ``make gate``. Later commits change only simulation assertions, which synthesis does
not read. The path groups described after the
table come from the earlier run on ``e17ecb3`` and have not been sorted again.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Result
     - Default build, ``4898663`` (``make synth``)
     - Min build, ``4898663`` (``make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32
       TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4``)
   * - Standard cells
     - 2,145,755
     - 379,479
   * - Flops
     - 360,820
     - 71,045
   * - Macros
     - 712
     - 154
   * - WNS and TNS at WC
     - 0 and 0
     - 0 and 0
   * - Worst setup slack at WC
     - +99.1 ps, in the error log of every port from ``mask_q`` into ``first_kind_q``
     - +147.6 ps, in the error log from ``mask_q`` into ``first_kind_q``
   * - Endpoints below 188 ps (10% of the period)
     - 12
     - 2
   * - Yosys run time, canonicalize and synthesis
     - 36 s and 25 min 10 s
     - 5 s and 9 min 40 s
   * - Peak memory of Yosys
     - 5.4 GB
     - 1.0 GB
   * - Flow threads (``NUM_CORES``)
     - 2
     - 2

The error log and containment are kept whole in synthesis, as units of their own (see Port
budgets), and the default build's worst path lies in the error log, as the min build's does.
Its 12 endpoints below 188 ps are that path in each port and the write engine's path from its
descriptor FIFO's read pointer into its free row count (+182.9 and +184.1 ps in each port). The
default build on ``c47ee46``, before the register stages at unit pins and DR-90 and DR-91, had
2,083,025 cells, 343,484 flops and a worst slack of +121.1 ps from the host front end's write
decode into the registers' decode error count. On ``e17ecb3`` the
default build's figures were 2,009,001 cells, 334,089 flops, 684 macros and a worst setup slack
of +237.0 ps, and the min build's on ``e4be544`` 361,200 cells, 67,126 flops, 147 macros and
+339.9 ps.

On ``e17ecb3`` no path of the default build missed 1876 ps at WC before placement. The worst path (+237.0 ps,
the same in every port) runs in the write engine from the read pointer of its descriptor FIFO
(``u_ob_write/u_descs.read_ptr_q[0]``) into its free row count (``free_rows_q``). The 400 worst
endpoints that ``report_timing.tcl`` lists fall into the groups below, and every other endpoint
of the build has at least 303.8 ps to spare. The flow step that writes the synthesized database
and its timing peaked at 7.2 GB.

.. list-table::
   :header-rows: 1
   :widths: 12 12 38 38

   * - Worst slack
     - Of the 400 worst endpoints
     - From
     - To
   * - +237.0
     - 20
     - the write engine's descriptor FIFO read pointer (``u_ob_write/u_descs``), every port
     - the write engine's free row count (``free_rows_q``)
   * - +280.5
     - 120
     - the peer router's registered lookup of a completion source (``gen_source[1].look_remaining_q``)
     - the report register of port 0's error log (``u_err_log.report_q``)
   * - +287.5
     - 259
     - the APB address (``apb_paddr``)
     - the register block's statistics, counters and control registers (``statistic_q``,
       ``counter_q`` and ``ctrl_o``)
   * - +298.1
     - 1
     - the same registered lookup
     - the state of an entry in a peer read table (``gen_reads[3].u_reads.state_q``)

On ``e4be544`` the min build's worst path (+339.9 ps) ran in the inbound completer from its
grant register (``granted_in``) into its FIFO of whole completions (``u_whole_fifo``). Seven of
its 400 worst endpoints are in that FIFO, the other 393 are paths from the APB address into the
register block (+403.1 ps and up), and every other endpoint has at least 421.3 ps to spare.
Yosys's warnings in both runs concern library cells only. It ignores the black-box clock gates
and RAM macros and skips the cells of more than six inputs.

RAM macros
----------

Every RAM wrapper of the default build becomes the macros below. The list was taken with
``make synth-size`` on commit ``511a5ce`` of ``main``, from its generic synthesis netlist
(``build/size/<variant>_macros.txt``), which elaborates the same RAM wrappers as the flow. The
counts are per port, except for the peer router, which exists once. They agree with the RAM
table of the architecture chapter. The ready FIFO's four banks are flops at 256 tags (DR-60), so
they take no macro.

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
   * - ``u_ib_engine.u_write_fifo`` (writes waiting for B)
     - ``fakeregfile_128x64``
     - 1
   * - ``u_ib_completer.u_buffer`` (device read buffer)
     - ``fakeregfile_128x64``
     - 16
   * - ``u_ib_completer.u_whole_fifo`` (whole completions)
     - ``fakeregfile_128x64``
     - 6
   * - One port
     - 
     - 141
   * - ``u_p2p_router.gen_source[0..3].u_posted.u_beats`` and ``u_cpl.u_beats`` (peer buffers)
     - ``fakeregfile_32x46``
     - 15 each, 120

The four ports and the router give 684 macros, which is the count of ``make synth`` on
``e17ecb3``. The flow's netlists of ``c47ee46`` and ``4898663`` have 712 (see Results), which have not been
listed by instance. A peer buffer of 16 beats of about 650 bits takes 15 macros of 32 words,
half of each unused, because the register file macros are at most 64 bits wide. The flow's
netlist of the min build on ``e4be544`` has 147
macros (32 ``fakeram7_128x64`` for the cells, 73 ``fakeregfile_128x64`` and 42
``fakeregfile_32x46``). Since DR-71 a bank word of a 256-bit build holds both rows of a cell,
so a bank of 32 words of 512 bits takes eight ``fakeram7_128x64`` macros, each a quarter used,
where its 64 words of 256 bits took four before.

Size of the build
-----------------

``make synth-size`` counts the cells, flops and macros of every instance after Yosys's generic
synthesis, before ABC maps the gates. The table gives the default build at commit ``511a5ce``
of ``main``, one port and the units shared by all ports. The rows from the ordering queues to
the credit manager are parts of the port. The block has four ports, so it holds about 1,286,000
generic cells, 340,000 flops and 684 macros. The flow's netlist of the same RTL (``make synth``
on ``e17ecb3``) has 2,009,001 cells and 334,089 flops after mapping, so the generic cell count
does not predict the mapped one. We have not traced the difference of 6,386 flops to
instances.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Instance
     - Cells
     - Flops
     - Macros
   * - Root port (``tcl_port``), one of four
     - 224,824
     - 70,502
     - 141
   * - Ordering queues (``tcl_ob_order``)
     - 47,309
     - 20,316
     - 24
   * - Inbound completer (``tcl_ib_completer``)
     - 39,438
     - 13,742
     - 22
   * - Receive parser (``tcl_rx_parser``)
     - 19,361
     - 10,808
     - 0
   * - Reassembly engine (``tcl_cpl_reasm``)
     - 38,950
     - 8,426
     - 34
   * - Write engine (``tcl_ob_write``)
     - 26,347
     - 7,981
     - 20
   * - Inbound engine (``tcl_ib_engine``)
     - 17,283
     - 3,813
     - 34
   * - Error log (``tcl_err_log``)
     - 10,667
     - 2,297
     - 0
   * - Read engine (``tcl_ob_read``)
     - 3,318
     - 1,139
     - 0
   * - Tag tracker (``tcl_tag_tracker``)
     - 16,461
     - 1,116
     - 7
   * - Credit manager, admission, containment and the port's own logic
     - 5,690
     - 864
     - 0
   * - Peer router (``tcl_p2p_router``)
     - 225,243
     - 34,740
     - 120
   * - Host front end (``tcl_host_frontend``)
     - 115,287
     - 15,445
     - 0
   * - Registers (``tcl_regs``)
     - 36,662
     - 5,307
     - 0
   * - DMA master (``tcl_dma_master``)
     - 7,200
     - 2,699
     - 0
   * - Message unit (``tcl_msg_unit``)
     - 2,190
     - 274
     - 0
   * - Reset synchronizer (``tcl_reset_sync``)
     - 2
     - 2
     - 0
   * - One port and the shared units
     - 611,408
     - 128,969
     - 261

A 512-bit beat with its header is about 650 bits, and most of the flops are such beats held in
pipeline stores. In one port, the ordering queues keep three ``tcl_skid`` buffers (1,296 to
1,300 flops each), the read buffers of the two completion FIFOs (1,427 each), and two
non-posted FIFOs in flops just under the 4,096-bit RAM limit (3,613 and 2,855). The receive
parser keeps three 4-beat peer FIFOs (2,607 flops each) and a 3-beat completion FIFO (1,821).
The write engine's TLP reader holds a 4-beat row FIFO (2,611) and a realigner (1,299). The
inbound completer holds another realigner (1,297), its free line FIFO (2,073), the read buffer
behind its device read buffer (1,309) and the held write and bypass of that RAM's wrapper
(1,035), and its own logic keeps 6,223 flops, the read slots and their line lists among them.
The inbound engine holds a realigner for write data (1,067) and the read buffer of its posted
data FIFO (1,027). Of the shared units, the peer router keeps a prefetch buffer of three words
and three body registers behind each of its eight RAM beat FIFOs (1,987 flops for completions
and 1,954 for posted writes) and a two-entry non-posted FIFO per source (1,302 each). A peer
beat is thus held in the receive parser, in the router's RAM and in its prefetch buffer. The
router's landing slices (two beats per source and class) came after that synthesis. The
host front end's per-ID tables have wide read multiplexers. The read queue (``tcl_ar_queue``
with its ``tcl_id_target``) is 9,862 flops and 73,157 cells, and the write side
(``tcl_host_write`` with its own) 3,523 flops and 22,322 cells. They need up to five reads a
cycle, which a 1R1W macro cannot give.

No store in the synthesis scripts or in the common blocks could move into a RAM wrapper
without a change in behaviour. A ``tcl_fifo`` in RAM takes two cycles more from push to head,
its two-entry read buffer stays in flops, and several of the FIFOs above sit inside a credit
loop sized to their depth (the row FIFO of the write engine's reader is one), so lowering the
flop limit of ``tcl_fifo`` would cost throughput there. ``tcl_skid`` and ``tcl_read_buffer``
need both of their entries for one transfer a cycle. The counts therefore stay as in the
table, and the known issues of the verification chapter list these stores (Flop stores of whole
beats).

Paths followed by name
----------------------

``syn/orfs/report_paths.tcl`` (run by ``make synth``) reports the worst path of each group
below, as ``tcl_path`` lines in ``tcl_paths_synth.log``. Each group gives the worst path among
all paths that match it, so the path named in the first column has at least that slack.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Path
     - Group
     - Min build, ``e4be544`` (``make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32
       TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4``)
     - Default build, ``e17ecb3`` (``make synth``)
   * - APB decode into the counter clears (from ``apb_*`` to ``tcl_regs`` ``counter_q``)
     - ``apb_to_counters``
     - +403.1
     - +292.8
   * - Any path into the counters
     - ``counter_clears``
     - +403.1
     - +292.8
   * - Reassembly ready-FIFO pick (from ``tcl_reasm_order``)
     - ``ready_fifo_pick``
     - +621.2
     - +338.2
   * - ``s_axi_rready`` into the per-ID counts of ``tcl_id_target``
     - ``rready_to_id_counts``
     - +865.6
     - +655.1
   * - Any path into the per-ID counts
     - ``id_count_tables``
     - +865.6
     - +461.6
   * - ``rx_ready_o``
     - ``rx_ready``
     - +1037.9
     - +1133.9
   * - Barrier compare at a queue head (from the ordering queues' FIFO heads)
     - ``queue_head_barrier``
     - +672.6
     - +463.6
   * - Peer decode (from the receive parser through the peer router)
     - ``peer_decode``
     - +789.8
     - +437.6

Every named group has at least 292.8 ps to spare in the default build and 403.1 ps in the min
build. In both builds the APB address still reaches the counters, through the register decode,
and that is the worst path into the counters. The worst path that starts in the per-ID order
runs from the ready FIFO's output tag (``u_order.u_ready``) into one of its flop banks. In the min build
the worst path into the per-ID counts starts at ``s_axi_rready``, while in the default build it
starts at the output count of a port's reassembly sequencer. ``rx_ready_o`` comes straight from
a flop, so its slack is what the output delay leaves after the flop's clock-to-output. The
worst path from the queue heads runs from the read buffer of completion queue 0's FIFO into
completion queue 1, and the worst path from the receive parser through the router runs from a
peer FIFO's read pointer into the front entries of the router's beat buffer, not through the
window decode.

The per-ID chains pick at the pop and read the successor and ID RAMs at the tag that the ready
FIFO will show next, so the FIFO's next output is also a RAM read address, and a commit that
meets its promotion reaches that address through the FIFO's next state. In the min build the two
RAMs are flops. In the default build they are register-file macros with 50 ps of address setup,
and the head and done lookups become 256-way. No endpoint in the chains or the ready FIFO is
among the 400 worst of the default build, so every path into them keeps at least 303.8 ps, and
the paths that start there keep at least 338.2 ps (``ready_fifo_pick``).

Paths fixed in the RTL
----------------------

The first ``make synth`` of the default build that finished (commit ``da829cd``) missed the
period by 1098.9 ps, with 17,930 endpoints below zero. The changes in this section took those
paths off one group at a time. When each change was made, we checked it on the changed unit
alone, with the flow's synthesis of that unit (``TCL_UNIT=<module>``) and OpenSTA between named
points, or for the owed counts with a gate count of the read table. Those checks are not
repeated here, because the RTL has moved on since. The current figure of each group comes from
``make synth`` of the default build on ``e17ecb3``. A group with no endpoint among the 400
worst of that run keeps at least 303.8 ps at WC before placement.

Router outputs into the port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The router used to compare each completion's requester bus with every port's bus range, look it
up in the requester's read table, check it and arbitrate it in one cycle, and its ``peer_cpl``
output reached the ordering queues at 2047 ps. The ordering queues then looked up the posted
numbering on it, and the same late pulse went on into the register block's event sum and the
error log (-895.1 ps into the ordering queues). We changed four things:

* The router registers its lookup and makes the checks and the egress arbitration in the next
  cycle (DR-39).
* The ordering queues take ``peer_cpl``, ``peer_np`` and ``peer_posted`` into input slices, each
  a three-entry FIFO in flops whose ready comes from its count, so that every path from the
  router ends at a flop of the port after a few gates. The peer take into ``tcl_ob_seq`` is
  registered and reaches the numbering one cycle later (see the architecture chapter for why no
  barrier changes).
* The register block registers the event pulses before it counts them (DR-55). An event shows in
  its counter one cycle later, as the register chapter states.
* The containment flag has a flop of its own (DR-56) instead of a decode of the state.

On ``e17ecb3`` the only group from the router among the 400 worst endpoints starts at the
registered lookup and ends in port 0's error log (+280.5 ps). No path from the router into the
ordering queues or the counters is among them.

Router posted drop
~~~~~~~~~~~~~~~~~~

The drop decision must see the containment flag of the same cycle, because the specification
drops every TLP of a contained source whose first beat has not left, and a registered flag
would let one leave in the first cycle of containment. The router therefore keeps the flag
direct but moves it off the long path (DR-57). Before the change the flag decided the drop of a
buffered write, the egress request and grant, and the pop, and the pop drove the enables of the
beat buffer's 1,300 read flops through one unbuffered inverter (-683.3 ps into the router's
posted sources). Now a first beat at the head of a source buffer requests its egress port from
flops alone (valid, sop, target, verdict and the pair enable), and the flags of the source and
the target only mask the winner's valid and accept and add to the source's drop. Each peer
buffer passes only sop, eop and the fields that the router decides on (the target of a write,
the header of a completion) through its read buffer, and the wide rest of every beat lands in
body registers used in turn, whose enables come from flops. The completion sources got the same
change, because their drop had the same form.

Across units the flag now starts at the flop in ``tcl_contain``, passes a few gates in the
router (a 4-to-1 select by the head's target and the winner's index, then the accept and the
pop) and ends at the pointers of the source buffer, the arbiters' credits, the router's
``posted_retire`` into the inbound engine's retire counter and ``peer_posted_valid`` into the
ordering queues' slice count. The path through the ordering queues, from the flag to the
slice's ready and back into the router's accept, adds the slice's count compare before the same
few gates. No path from the containment flag is among the 400 worst endpoints on ``e17ecb3``.

Router worst paths
~~~~~~~~~~~~~~~~~~

With the containment flag off the long path, the router's worst paths had one shape. The head
of one source's buffer decided, through its egress request and arbitration, the pop of its own
buffer or of another source's, and the pop started the next RAM read in the same cycle. In the
whole build this group ran about 45 gates from the head beat of one completion source into
another source's count of words left in the RAM (-490.3 ps on commit ``759eed9``). Three changes
take the pop and the slow head fields off these paths. The router does the same at its ports,
in the same cycles.

* Each peer buffer is a ``tcl_fifo`` with ``Prefetch``, so its beats leave the RAM through a
  ``tcl_prefetch_buffer`` (see the common blocks document). It holds three words and starts a
  read whenever fewer than three are held or on their way, so the read enable, the RAM's read
  pointer and the count of words in the RAM come from flops. The pop moves only the held front
  fields, the occupancy count and the body select. The wide body of each beat lands in the
  buffer's three body registers used in turn, with enables from flops.
* The verdict FIFO feeds a register that holds the head's verdict. The FIFO passes a verdict
  into the empty register in the cycle it is written, so the verdict is known in the first
  cycle in which its first beat can reach the head, as before.
* A completion's payload bytes (its Length in bytes less the low bits of its Lower Address)
  are worked out as the beat enters its buffer and stored with the header. The RAM word grows
  by 13 bits and still fits the 15 register file macros of each buffer. The checks at the head
  start from the stored value instead of a subtract.

On ``e17ecb3`` the router's one endpoint among the 400 worst runs from the registered lookup into
the state of a peer read table entry (+298.1 ps), and the peer decode group keeps 437.6 ps.

Read table owed counts
~~~~~~~~~~~~~~~~~~~~~~

Each peer read table keeps owed counts of DWs and completions to give back on
``peer_cpl_unused``. In every cycle they lose what is sent and gain what an ended entry, an
answer, the hand and a held grant give back, in one adder of four operands. Before the change
the worst path ran from an entry's state through the answer's priority encoder over the failed
entries, the compare of the answer's entry with the hand's (``hand_busy``) and the hand's
decision into that adder (-36.5 ps in the router's unit run).

The answer's and the hand's shares are now registered before the adder, as an ended entry's
share already was (DR-63). A held grant that the head can no longer use is registered in the
same way, because the head goes away when the requester port's containment pin rises. The entry
states, the hand's select, the answer's pick, the arbiter and the containment pin end at those
registers, and every operand of the adder comes from a flop. The space of an answered or
quarantined entry and of a held grant given back reaches the owed counts one cycle later. Only
failed reads, a contained requester port and a head read that changed give back on these
paths, so no rate or order that the interface specification states depends on that cycle. A
forwarded completion's share is as before. No path into the owed counts is among the 400 worst endpoints on
``e17ecb3``.

Commit into the ready FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every port's reassembly engine had a logic path from the read-modify-write stage's
``extra_pending_q`` into the ready FIFO's ``write_slot_q`` (-165.2 ps on commit ``759eed9``). It
ran in one cycle, in this order:

#. ``extra_pending_q`` selects the slot's tag, which is compared with the forwarding context
   (``ctx_hit``).
#. The hit selects the stamp of the tag, which is subtracted from the visible number for the
   barrier check (``commit_hold_o``).
#. The hold decides between a direct commit and a push into the barrier queue, which sets the
   per-ID order's commit, its head lookup and the pushes of the ready FIFO.
#. The pushes that go to the banks (the spill count) advance ``write_slot_q`` through an adder
   and select the bank write row and data.

The barrier check may only act in a cycle with a completion in S2, and such a cycle never has
an extra row pending, so the tag of S2 is the only one it can need. The stamp is therefore
picked in S1 with the stamp of the completion just ahead forwarded there, and S2 starts from a
register. Both gaps (visible number minus posted number, and visible number minus stored stamp)
are formed from registers and inputs, and the commit only selects one. The ready FIFO forms the
write slot plus one and plus two in advance, so the late spill count only selects.

The release from the barrier queue later got an input of its own at the per-ID order (DR-60),
so the ready FIFO takes a third push. Its valid comes from the queue's output register, the
visible number and the head flag of the released tag, and it is the last of the three pushes,
so the commit's hold still decides only its own push and the places of the pushes behind it.
The FIFO has four banks, so that three tags spilled in one cycle go to three banks. At the
default size a bank holds 64 tags of 8 bits, which the RAM wrapper keeps in flops (512 bits,
its limit for a table), so the banks' endpoints are flops and not the write-mask pins of a
register-file macro.

No stage was added, and ``make target-latency`` measures 8 cycles from the final completion
beat to the first R beat on commit ``4900490``, the current RTL. No path from the
read-modify-write stage is among the 400 worst endpoints on ``e17ecb3``.

Write mask of the barrier queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The barrier queue of each reassembly engine is a ``tcl_fifo`` of 256 entries of 24 bits (tag
and stamp) in a ``tcl_ram_1r1w``. The wrapper keeps two entries in each row of one
``fakeregfile_128x64`` and writes one of them through the macro's bit mask. The mask of each
half of the row used to be decoded from bit 0 of the write address, which is the FIFO's write
pointer. That flop drove the 24 mask pins of one half, and through one inverter the 24 of the
other, beside its own next state. Both nets had 26 loads of about 121 fF each, driven by x1
cells before placement, and this was the only group that failed in the default build on commit
``f05f029`` (-536.5 ps).

A register file that packs several words into a row now holds every write for one cycle, as the
old-data register files already did, and decodes the word's lane into a one-hot register as it
holds the write (DR-64). Each lane's mask pins are driven by that lane's flop through one
inverter, because the flops of the library have only an inverted output. The write pointer drives
only its own next state and the held address. A read of the held address takes the held word,
so every read returns what it returned before, in the same cycle, and the FIFO behaves as it did.
The word behind the bypass is copied every cycle instead of on a hit, so the compare of the read
address with the held address ends at a single flag flop. For the barrier queue the change adds
60 flops (the held flag, address, word and two lanes, the bypass flag and its word). An option
to keep one word per row was not taken. It would have put the queue in two
``fakeregfile_128x64`` instead of one, in every port, and left the other packed RAMs as they
were.

Every other packed register file got the same change. With four or more words in a row, each
lane's mask comes from a decode gate that drives at most 16 pins, and the address bits reach
only those gates, so only the two-word rows of the barrier queue put an address bit straight on
the mask pins. On ``e17ecb3`` none of the 400 worst endpoints starts in the barrier queue or ends
at a macro's write mask.

Retire into the tag free lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The R sequencer's retire of a tag (``retire_write_i``) reaches the read engine's unit late, with
505 ps of the period left at its pin (an input delay of 1315.3 ps in the budgets of
``c47ee46``). It used to look up the tag's void and lent flags, decide whether the tag was
freed and pack that push with the answer's or the hand's into the short list's write slot, its
bank write and its count, and into the outstanding count. That path missed by 96.2 ps in the
read engine's layout on ``472f23a``.

The tracker now registers the retire's valid and tag and pushes the tag onto its free list one
cycle later. Whether the retire freed the tag is read from the tag's state flop, which only the
retire wrote in that cycle, so the push needs no lookup of the flags. From the pin, the retire
now reaches only the tag state flops, through the tag decode and the state select, and the
return register. The tag still turns FREE in the cycle after the retire, as the reassembly
engine and containment expect, but it counts as outstanding for one more cycle, until it is on
the list. A read that waits for the tag limit therefore takes its tag one cycle later, and a
retired tag that finds the short list empty reaches its head three cycles after it turns FREE
instead of two.

We checked the change with the synth step of ``make pnr UNIT=ob_read`` and OpenSTA before
placement, with ideal clocks and no wires, at WC with the budgets in the repository. On the
layout's own synthesis of ``472f23a`` the worst path from ``retire_write_i`` ended in the short
list's count at -38.9 ps. With the return register it ends in a tag state flop at +146.9 ps,
and the worst path from the register, into the outstanding count, keeps 997.9 ps.

The read engine's other late pins were checked with OpenSTA on the routed netlist and
parasitics of the same layout, at WC. The pick (``pick_write_i``, 469 ps left) and the
read-modify-write stage (``rmw_write_i``, 489 ps) also end at the tag state flops through the
decode and the state select, the pick with -56.8 ps and the read-modify-write stage with
+3.8 ps, and the retire's own path into the state flops had -6.2 ps. These paths hold only the
decode of the tag and the select of the owners in front of the flop, with no adder or pointer
behind them, so they are not registered. The pick path still misses, and a state write one
cycle later would change what the reassembly engine and containment read, so it wants a larger
share of the period at that pin instead. The answer of a configuration write
(``answer_write_i``) shares the free lists' second slot with the hand but arrives early enough
(+138.3 ps), as do ``expire_ready_i`` (+434.5 ps), ``crs_wait_valid_i`` (+81.1 ps) and
``crs_wait_tag_i`` (+143.2 ps), which land in registers of the timer wheel. In the same layout
the tag state outputs (``tag_state_o``) missed by up to 28.5 ps. Their budget leaves the unit
the floor of 200 ps, and the state flop, an asynchronous-reset flop with an inverted output,
takes about 110 ps to its output before the inverter and the output buffer.

Structures to watch
-------------------

Before the tables indexed by tag and ID moved into RAMs, a one-port flat synthesis at 512 bits
showed where the long lookups were. Every path in it met the period, but several lookups ran
over flop arrays of several thousand bits that will spread across the block once placed. The
table lists them with what changed since and their current margin. A figure is the slack of a
group in Paths followed by name, in the default build. Without one, no endpoint of the structure
is among the 400 worst endpoints of the default build (at least 303.8 ps) or of the min build (at
least 406.3 ps).

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Structure
     - What changed
     - Current margin
   * - ``rx_ready_o`` of ``tcl_rx_parser``
     - It was decoded from the header of the beat on offer, so a data input reached a ready
       output. It now comes from a flop set from the completion FIFO's count.
     - +1133.9 (``rx_ready``)
   * - APB address into the clear of every event counter in ``tcl_regs``, each counter behind
       it a saturating 32-bit increment, four times the fan-out with four ports
     - The decode still clears in the access cycle. If it fails, the decoded write can be
       registered and the clear made a cycle later, with ``pready`` low for that cycle.
     - +292.8 (``apb_to_counters``)
   * - The pick of ``tcl_reasm_order``, which looked up the ID, the tail, the successor and the
       tag state of the picked tag over 256 entries each, then the ready FIFO's write address
     - Each tag keeps a successor bit, the tails and successors are in RAMs read one cycle ahead,
       ``promote_done`` comes from a per-tag flop, and the ready FIFO writes banks behind a front
       register.
     - +338.2 (``ready_fifo_pick``)
   * - The payload count of ``tcl_rx_parser``, added and compared with the header length in the
       cycle the beat arrives
     - It still runs in the arrival cycle.
     - not among the worst
   * - An accepted RLAST into the 256 per-ID counts of ``tcl_id_target`` (select, decrement and
       write back in the handshake cycle)
     - It still decrements in the handshake cycle. If it fails, the decrement can move a cycle
       later, because a count one too high for a cycle only holds a read back.
     - +655.1 (``rready_to_id_counts``)
   * - The take side of the same table (count and target read for ``allow_o``, increment and
       write back in one cycle)
     - It still increments in the take cycle. A registered take would need a compare with the
       next lookup of the same ID to keep ``allow_o`` exact.
     - +461.6 (``id_count_tables``)
   * - A 52-bit page add of ``tcl_ob_read`` on its own stage
     - It keeps a stage of its own with nothing else in it.
     - not among the worst
   * - S2 of ``tcl_reasm_rmw``, which read the tag state (256-way), ran the checks to the cell
       take and decoded the new cell into the poison flags, the free FIFO pointers and the tag
       state in one cycle
     - The poison flags moved into a RAM, which took the 1,024-way decode off the path. S2
       still reads the tag state.
     - not among the worst
   * - The timer wheel's tag state lookup (256-way) into the push of the tag free list
     - It still pushes in the lookup cycle, and it is the first to watch if 1,024 tags are
       built.
     - not among the worst

The netlist names some flops after the output they drive (the read-modify-write stage's
``s2_tag_q`` shows as ``commit_tag_o``, the timer's ``act_tag_q`` as ``free_tag_o`` and
``sums_q.page`` of the read engine as ``address``).

Gate-level check
----------------

``make gate`` takes the min build's netlist from ``make synth`` and runs the top-level
``smoke`` test on it in Icarus Verilog, with every flop and RAM starting at X (the build chapter
describes the bench). Beside the test's own checks, it samples every valid and ready,
``link_disable_o``, ``apb_pready``, ``irq_valid_o`` and every field of ``fc_release_o`` at the
first clock edge after reset ends, and again once that edge has settled, and fails on any bit
that is not 0 or 1. The simulation has no delays, because Icarus does not support the edge paths
in the specify blocks of the flip-flop models, so it checks function and start from X, not
timing.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Result
     - Min build, ``4898663`` (``make gate``)
   * - Netlist
     - The min build of the synthesis results above (379,479 cells, 154 macros)
   * - ``smoke``
     - Passed, 1,417 ns of simulated time
   * - Control outputs after reset
     - All 0 or 1 at the first clock edge and after it settled
   * - Run time on the shared machine
     - 16 minutes 51 seconds with the synthesis: 9 minutes 40 seconds of Yosys, then the
       Icarus compile and 166 s of simulation

What was not run
----------------

Placement, clock tree synthesis, routing and the flow's repair steps were not run on the
builds above, so there is no wire delay, no clock skew and no hold repair in these figures,
and hold was not reported for either build. The RAM list above comes from the generic
synthesis of ``make synth-size``, and its 684 macros match the flow's netlist of the default
build on ``e17ecb3``, against 712 in the flow's netlist of ``7698aec``, whose RAM list has not been taken
again. The netlist of the default build was not simulated. Builds with more than
256 tags were not synthesized. Nothing in the RTL was refused by the flow, and slang read every
file in both runs. ``make budgets`` has run on both netlists of ``4898663``, and the port
budgets have not been checked against a placed whole
block, which has never been built.

Placement and routing
---------------------

A port at the default sizes synthesizes to about 240,000 cells, far past the 40,000 that the
flow places and routes in an hour or so, so ``make pnr`` lays the block out unit by unit. Each
unit is a flow variant of the same ``syn/orfs/config.mk`` and ``syn/orfs/constraint.sdc``,
picked with ``TCL_UNIT``, with port delays from a budget file of its own (see Port budgets). A unit is laid out at the default sizes when it synthesizes to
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
     - 250,174 (120), commit ``759eed9``
     - smallest

The cell counts come from the flow's synthesis report (``synth_stat.txt``) of each unit at the
default sizes. The host front end's synthesis at the default sizes was stopped in ABC after
35 minutes, so it is set to the smallest sizes without a count. The router's count comes from
the cell count of ``report_timing.tcl`` after its unit synthesis (see Router posted drop). Both
carry the 512-bit paths of all four ports, more than the ordering queues carry for one.

The credit manager, admission control, the inbound completer, the port's own logic and the
reset synchronizer belong to no unit and are not laid out. All but the inbound completer are
small, but the completer is one of the larger parts of a port (39,438 cells, 13,742 flops and 22
macros in Size of the build), so it is the largest logic that no unit layout covers.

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

The tops are read by slang in the flow, and ``make lint`` checks each of them with ``slang
-Werror`` (``lint-units``). Verilator 5.052 does not accept a type parameter taken from a class
(it reports dotted expressions in parameters), so the tops have no Verilator lint. A unit port
that a top lacks would stop its layout at the flow's first step, and ``lint-units`` finds it
first.

Port budgets
~~~~~~~~~~~~

A unit layout sees only its own logic, so the delay on each of its ports has to stand for the
logic on the other side of the boundary. With one delay on every port, say 562.8 ps (30% of the
period), a register-to-output path in one unit and the input-to-register path it feeds in the
next would get 70% of the period each, and a path through a unit without a flop 40%. A path
across two units could then use about 140% of the period, with no wire between them, and still
pass both layouts. The ports are therefore budgeted from the whole-block synthesis, so that the
two sides of every boundary and the wire between them add up to the period.

``syn/orfs/budgets.tcl`` reads the flow's netlist of the whole block (``1_2_yosys.v``) with
OpenSTA's own Verilog reader, because the flow's database is flat and has lost the pins of the
units. The reader keeps every module that synthesis kept whole, so each port of a laid-out unit
instance is a hierarchical pin. The script times the netlist with the block's constraint at
WC. Before it does, every edge of a net that runs from one unit to another, or between a unit
and logic that belongs to no unit, gets the wire allowance w as its delay. For every unit pin p
it then takes:

* a, the worst arrival at the driver of p, counted from the launching flops and through the
  wire allowance of every boundary crossed before p,
* d, the worst delay from the loads of p on the receiving side to a capturing flop, setup
  included, with the allowance of every boundary crossed after p.

The worst path through p takes T = a + w + d, its own wire included, and we stretch it to the
period P with s = P / T. The driving unit's share is a·s, the receiving unit's d·s and the
wire's w·s, so the three come to the period exactly, and the slack of the path is split in
proportion to the logic on each side.

Each share is then raised to a floor F of 200 ps where it falls short, by taking the
difference from the other side's share, as long as that stays at or above F. The floor stands
for the logic that a unit adds at every pin and that the whole-block synthesis does not count,
because it has no port buffer and no wire inside a unit. For the driving side we timed a
``DFFHQNx1`` feeding a ``BUFx4`` that drives 100 um of the platform's average wire and the
output load below at WC, which takes 64.9 ps from the clock to ``QN``, 110.6 ps in the buffer
and about 21 ps in the wire (0.38 RC of 3.2 kOhm and 17.3 fF). For the receiving side the
input ``BUFx2`` behind the driving cell below takes 81.3 ps into 100 um of wire, the wire
21 ps and a register-file macro's setup 50 ps. The larger of the two, 196.5 ps, is rounded up
to 200 ps, and the 48 ps that the receiving side keeps over its own sum covers sinks clocked
earlier than the reference (see below). For example, the inbound engine's ``posted_i`` runs
from the receive parser straight into the posted FIFO's macros. Nearly all of its logic in
the block is on the parser's side, so the plain split leaves the inbound engine less than its
input buffer, wire and the macro's setup take. With the floor it gets 200 ps, an input delay
of 1676.0 ps.

The receiving unit gets P − d·s as the input delay of p and the driving unit P − a·s as its
output delay, both with the floor applied. A unit with a path from an input to an output gets
the period less both delays. Along a path through several units the arrival at a later pin
contains the logic and the wires before it, and the delay after an earlier pin the logic and
wires after it, so the shares of all units on the path and all its wires again add up to the
period at each boundary. The budget of a pin comes from its worst path and not from the path
on hand, which only makes the split safer. Note that the floor holds at each pin, not for the
logic between an input and an output of a unit with no flop in between, which gets what the
two pin budgets leave.

The minimum delays stand for the other side's fastest logic in the block. The script times
the block at BC for hold as well (the BC libraries as the minimum libraries of one bc_wc
analysis), with no delay on the wires between units. The minimum input delay of p is the
earliest arrival at its driver. The minimum output delay is the least, over the loads of p on
the receiving side, of their hold slack less their earliest arrival, which is the time that
logic after p takes to a capturing flop less that flop's hold time. A pin that runs straight
into a macro therefore gets about −50 ps, the macro's hold time. Both count from the same
reference as the maximum delays. The other side's hold buffers are not counted, which makes
the check safer.

Some pins have no path to scale:

* A unit pin driven straight from a port of the block, or whose only loads outside the unit are
  ports of the block, keeps the block's own 562.8 ps and a minimum of 0. With other loads as
  well it takes the larger maximum and the smaller minimum of the two budgets.
* A pin on no timed path of the whole block (a constant, or a bit that nothing reads there)
  carries no path across the boundary, so it takes the allowance alone, 100 ps, at either side,
  and the two sides need not add up. A larger default would invent paths, because a unit's own
  synthesis can keep logic behind such a pin that the block's synthesis has removed (see the
  message unit's results). Its minimum is 0.
* ``rst_ni`` meets only recovery and removal checks, which are not timed before placement, so
  it takes half of the period and the allowance, 988 ps, at either side, and a minimum of 0.
* A port that synthesis removed from every instance, because the block leaves it unconnected,
  takes 100 ps and a minimum of 0 for all of its bits (the ordering queues' ``posted_seq_o``
  and ``posted_sent_seq_o``).
* A unit inside the port takes, for every pin, the largest maximum and the smallest minimum
  over the instances of the build, so one budget holds for every port. The read engine with
  its tag tracker, and the error log with containment, are one unit each, so the pins that join
  them are no boundary.
* A pin whose T is larger than the period lies on a path that already misses in the whole
  block with the allowance counted, and a pin whose two shares come to less than twice the
  floor lies on a path that cannot give both sides their floor. Such a pin keeps its stretched
  budget, so that both layouts miss by their shares, and ``make budgets`` lists it as failing,
  with ``period`` or ``floors`` as the reason.

Every input of a unit is driven by the platform's ``BUFx2_ASAP7_75t_R`` with an 80 ps edge at
its input, and every output drives 26.5 fF: 150 um of the platform's average signal wire
(0.173 fF/um in ``setRC.tcl``) and one ``BUFx2`` input (0.51 fF). The allowance w is 100 ps.
A 150 um route has about 4.8 kOhm and 26 fF, which is about 48 ps of wire delay (0.38 RC)
before the slower edge at its far end, which the driving cell does not show in the receiving
unit. A route much longer than that needs repeaters, whose delay the allowance does not cover.

Both port delays of a unit count from the clock at one of its own sinks (``-reference_pin``,
see Flow settings). The budgets are measured on one ideal clock, so both ends of a share must
see the same clock edge. Before the clock tree exists any sink will do. From clock tree
synthesis on, ``constraint.sdc`` takes the sink with the median insertion delay at WC, flops and
macros alike, so that a sink clocked later than most (a macro far from the root, say) sees an
input change as late as it would behind a flop of a neighbouring unit on the same balanced
tree. ``syn/orfs/repair_budget.tcl`` reads the constraint again before every timing repair,
which picks the sink anew, and the flow writes the delays into the SDC of each later step.
The layout log names the sink and the spread of the tree (``tcl_port_reference``).

A unit that passes with its budgets bounds its own logic, wires and clock tree against its
share of every path at WC, and its hold against the other side's fastest logic at BC. It does
not bound:

* the wires between units, other than by the allowance of 100 ps at each boundary, because the
  layouts are never joined.
* the skew between the clock trees of different units, because each unit's tree is built alone
  and both of its port delays count from the median of that tree, as if every unit's tree had
  the same insertion delay.
* the logic that belongs to no unit (the inbound completer, the credit manager, admission
  control, the port's own logic and the reset synchronizer), which only the whole-block
  synthesis times, without wires or a clock tree.

``make budgets`` runs the script outside CI on the netlists of ``make synth`` of both builds and
writes ``syn/orfs/budgets/<unit>_<variant>.sdc`` for every unit at the sizes it is laid out at.
The first line of each file names the script, the build and the commit of the synthesis, which
is the checked-out commit unless ``BUDGET_COMMIT`` names another, and the second line gives the
period, allowance, floor and defaults. Each port then has its maximum delay (WC) and its
minimum delay (BC). ``BUDGET_FLOOR`` sets the floor. ``BUDGET_SIZES=min`` or ``default`` runs one build,
``BUDGET_RESULTS_min`` and ``BUDGET_RESULTS_default`` name another synthesis and
``BUDGET_COMMIT`` its commit. The script prints one line per unit with its counts and worst
pin, and fails when a unit's modules are not in the netlist. In a unit layout ``config.mk``
names the unit's file in ``TCL_BUDGET_FILE``, and ``constraint.sdc`` stops when the file is
missing, when a port of the layout has no budget or when a budget names no port.

Budgets in the repository
~~~~~~~~~~~~~~~~~~~~~~~~~

The budgets in the repository come from the flow's syntheses of commit ``4898663``, the current
RTL, with the area script: those of the units laid out at the default sizes from the default
build, and those of the units laid out at the smallest sizes from the min build (``make budgets
BUDGET_COMMIT=4898663``, with ``BUDGET_RESULTS_default`` and ``BUDGET_RESULTS_min`` naming those
syntheses). The unit layouts in Results ran with the earlier budgets of ``c47ee46`` (default
sizes) and ``31f163e`` (min sizes), which did not yet see the register stages at the pins of
the inbound engine, the host front end, the peer router and the error log, nor the register
block taking the port blocks' answers to its APB port in the access phase. ``make budgets``
took about a minute for the min build and three and a half minutes for the default
build. The table gives the pin with the largest T of each unit, the number of the unit's pins
whose own share sits at the floor (an input or output delay of 1676.0 ps), and the counts of
pins by kind.

.. list-table::
   :header-rows: 1
   :widths: 13 9 22 9 9 9 9 20

   * - Unit
     - Budgets from
     - Pin with the largest T
     - a
     - d
     - T
     - Pins at the floor
     - Pins derived, at a block port, on no timed path
   * - ``msg_unit``
     - default
     - ``msg_valid_i[1]``
     - 610.3
     - 1100.9
     - 1811.1
     - 0
     - 504, 125, 469
   * - ``ib_engine``
     - default
     - ``msg_ready_i`` (port 3)
     - 1256.9
     - 453.1
     - 1810.0
     - 680
     - 2,127, 0, 29 (and eight buses removed)
   * - ``err_log``
     - default
     - ``contained_o`` (port 3)
     - 239.9
     - 1460.3
     - 1800.2
     - 256
     - 1,526, 2, 801
   * - ``regs``
     - default
     - ``ctrl_o[99]``
     - 157.9
     - 1333.4
     - 1591.3
     - 100
     - 2,358, 92, 311
   * - ``ob_read``
     - default
     - ``pick_write_i[11]`` (port 0)
     - 1242.6
     - 444.5
     - 1787.1
     - 785
     - 1,340, 0, 427
   * - ``ob_order``
     - min
     - ``np_ready_o``
     - 606.4
     - 944.5
     - 1650.9
     - 1,501
     - 2,269, 375, 90 (and two buses removed)
   * - ``cpl_reasm``
     - min
     - ``issue_valid_i``
     - 1108.8
     - 364.9
     - 1573.7
     - 33
     - 888, 0, 488
   * - ``ob_write``
     - min
     - ``posted_ready_i``
     - 830.1
     - 423.6
     - 1353.6
     - 0
     - 875, 0, 407
   * - ``p2p_router``
     - min
     - ``peer_cpl_reserve_dws_o[9]``
     - 127.7
     - 1084.1
     - 1311.8
     - 12
     - 2,319, 0, 745
   * - ``rx_parser``
     - min
     - ``rx_take_valid_o``
     - 98.5
     - 1173.6
     - 1372.0
     - 14
     - 1,881, 392, 835
   * - ``host_frontend``
     - min
     - ``rd_req_ready_i``
     - 725.7
     - 539.7
     - 1365.4
     - 0
     - 1,001, 731, 188
   * - ``dma_master``
     - default
     - ``w_ready_o[0]``
     - 508.8
     - 552.3
     - 1161.1
     - 0
     - 3,465, 1,273, 64

No pin of either build lies on a path longer than the period with the allowance counted, and
none leaves too little for both floors, so none is listed as failing. The floor matters most
where a unit's pins meet flops or macros with no logic on the unit's side: 1,501 pins of the
ordering queues, 785 of the read engine (the tag tracker's state and issue table), 680 of the
inbound engine (its landing registers), 256 of the error log (``report_i`` straight into
``report_q``, and ``credit_stall_cycles_o`` straight from its flops) and 100 of the registers. The minimum delays run from −50.0 ps (a pin
that feeds a macro straight, whose hold time is 50 ps) to 218.0 ps.

The tightest boundaries are the message unit's ``msg_valid_i[1]`` (T = 1811.1 ps) and the
inbound engine's ``msg_ready_i`` (T = 1810.0 ps), with about 65 ps to spare with the allowance
counted. The registers' ``decode_error_i``, the tightest in the budgets of ``c47ee46`` with 21.1
ps to spare, is no longer among them.

The ordering queues' ``ib_cpl_grant_o`` leaves a flop, with an arrival of 142.8 ps in the min
build, and its worst path (T = 907.6 ps) runs from that flop into the inbound completer. The
reservation input ``ib_cpl_reserve_valid_i`` ends at the ordering queues' flops with T =
1075.2 ps, an input delay of 771.9 ps and a minimum of 68.7 ps.

The error log and containment form one unit. Containment's link-down report drives one bit of
the error log's report input (``report_i[1155]`` in the default build) inside that unit, and
its layout top leaves the join at its pins, so that pin takes the wire allowance alone
(``tcl_budget_internal`` in the log of ``make budgets``).

Flow settings
~~~~~~~~~~~~~

The variants keep the settings of the whole block (``CORNERS = WC BC``, the macros' LEF and
Liberty files, a macro halo of 2 um and a placement density of 0.55) except for the core
utilization and the ordering queues' macro halo (see Read engine and units not laid out). A
unit has many pins for its size (the error log has 2,320 for its 12,394 cells), so its core
utilization is 30% rather than 40% to give the pins more edge. The DMA master has 4,803 pins
for about 16,000 cells, and at 30% the pin placer found room for only 3,656 of them at its
spacing of two tracks on M4 and M5. Its core utilization is therefore 15%
(``TCL_UTILIZATION_tcl_dma_master`` in ``syn/orfs/config.mk``), which gives an edge of about
500 um against the 461 um it asked for. The inbound engine's hold repair in clock tree
synthesis added 6,497 buffers at 30%, and detailed placement then found no site within its
reach for 118 of them, which gather at the input pins. At 20%
(``TCL_UTILIZATION_tcl_ib_engine``) it added 9,183 and placed them all.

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

A unit's port delays count from the clock at one of its own sinks (``-reference_pin``), not
from the ideal clock edge. After clock tree synthesis even the message unit's tree (281 sinks,
two or three buffers deep) reaches its flops 120 to 134 ps after the edge at WC and 65 to
75 ps at BC, and a larger unit's tree is deeper. Counted from the ideal edge, every input bit
that reaches a flop through a short path fails hold by about that much, and every output loses
the insertion delay in setup. In the whole block an input is driven by a flop of a
neighbouring unit on the same balanced tree, so it changes one insertion delay and a
clock-to-Q after the edge, and an output is captured by such a flop. Counting both from a sink
of our own tree takes the insertion delay off in hold and adds it in setup at the inputs, and
the reverse at the outputs, as in the block. The sink is the one at the median insertion delay
(see Port budgets), because against the first flop that the tool lists, macros and other
flops were clocked up to 140 ps later at BC and failed hold on inputs that reach them without
logic. The whole block keeps its outputs on the ideal edge. There are no timing exceptions.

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

Every row below comes from ``make pnr UNIT=<unit>`` with the thread count given, on the shared
machine, and every figure but the peak memory from ``syn/orfs/pnr_report.py``. The first table
holds the units laid out on their current RTL. Those on ``472f23a`` and later ran with the
budgets that ``make budgets`` took from the default build of ``c47ee46`` and the min build of
``31f163e``, and those on ``7698aec`` with budgets that it took from the syntheses of ``7698aec``
before the floor, the minimum delays and the median reference. The RTL of the message unit, the
DMA master and the write engine has not changed since ``7698aec``.

.. list-table::
   :header-rows: 1
   :widths: 13 12 7 7 5 13 9 12 7 8 7

   * - Unit (``make pnr UNIT=``)
     - RTL and budgets
     - Cells
     - Unrouted nets
     - DRC
     - WNS and TNS at WC and BC
     - Worst setup at WC
     - Worst hold at WC and BC
     - Time
     - Peak memory
     - Result
   * - ``msg_unit``
     - ``7698aec``, budgets of ``7698aec``
     - 3,032
     - 0
     - 0
     - 0 and 0 at both
     - +50.9
     - +28.4 and +11.2
     - 10 min
     - 1.9 GB
     - pass
   * - ``dma_master``
     - ``7698aec``, budgets of ``7698aec``
     - 19,623
     - 0
     - 0
     - 0 and 0 at both
     - +73.6
     - +28.3 and +9.9
     - 43 min
     - 10.6 GB
     - pass
   * - ``err_log`` (``PNR_CORES=4``)
     - ``f6aeaf6``, budgets of ``c47ee46``
     - 17,638
     - 0
     - 0
     - 0 and 0 at both
     - +9.8
     - +14.5 and +4.6
     - 27 min
     - 6.5 GB
     - pass
   * - ``host_frontend`` (``PNR_CORES=4``)
     - ``f6aeaf6``, budgets of ``31f163e``
     - 33,008
     - 0
     - 0
     - 0 and 0 at both
     - +39.3
     - +30.0 and +15.5
     - 61 min
     - 12.4 GB
     - pass
   * - ``rx_parser`` (``PNR_CORES=2``)
     - ``b0bae93``, budgets of ``31f163e``
     - 29,516 (6 macros)
     - 0
     - 0
     - 0 and 0 at both
     - +19.3
     - +35.9 and +0.8
     - 82 min
     - 11.3 GB
     - pass
   * - ``p2p_router`` (``PNR_CORES=2``, router 4)
     - ``fd4195d``, budgets of ``31f163e``
     - 46,164 (18 macros)
     - 0
     - 0
     - 0 and 0 at both
     - +12.6
     - +16.1 and +10.8
     - 81 min
     - 17.8 GB
     - pass

The message unit's worst setup path at WC runs from ``msg_valid_i[3]`` through the arbiter to
``event_ready_o[2]``, with no flop on the way, and arrives at 1454.2 ps against a required time
of 1505.1 ps. At BC the worst setup slack is +141.5 ps.

The error log passes now that it registers its register answer (``reg_resp_o``). On the RTL of
``c47ee46`` it failed by 18.1 ps at WC on the path from ``reg_req_i[37]`` to ``reg_resp_o[13]``
through the unit with no flop, which the floor of Port budgets does not reach (see the earlier
runs below). Its clock tree reaches the sinks 185 to 218 ps after the edge.

The host front end passes now that each port's B lands in a slice of its own before the B
merge, so ``wr_resp_ready_o`` leaves a flop. Its worst setup path at WC ends in the read
queue's entries (``u_ar_queue.entry_q``) from ``rd_req_ready_i``, and its clock tree reaches the
sinks 294 to 333 ps after the edge. The detailed router went from 8,579 violations after its
first iteration to none, at a peak of 12.4 GB.

The receive parser passes on the RTL of its peer read queue's spare room (DR-89) and the receive
gaps (DR-90). Its worst setup path at WC leaves the unit from the class register of the taken
TLP (``class_q``) at ``rx_take_class_o``, and its worst hold slack is +0.8 ps at BC. Its
detailed router peaked at 11.3 GB, and with two threads beside three other layouts it took 54
of the 82 minutes.

The other units have no final report on their current RTL. Their best figures are the flow's
own after its repair on estimated parasitics after global routing, the point each reached
before its detailed router was stopped. Every row but the reassembly engine's is of the unit's
current RTL. The machine's 24 GB hold one detailed router of these
units at a time, and each of them needs from 10 GB to more than 19 GB.

.. list-table::
   :header-rows: 1
   :widths: 13 7 13 25 11 10 21

   * - Unit (``make pnr UNIT=``)
     - Sizes
     - RTL and budgets
     - Where it stopped
     - Worst setup at WC
     - Worst hold
     - Limiting path
   * - ``ib_engine``
     - default
     - ``bdeb115``, budgets of ``c47ee46``
     - detailed router stopped at 14.2 GB, 70% through its first iteration, to free the machine
     - -108.0 (447 endpoints, TNS -34737.5)
     - one endpoint, -4.0
     - ``msg_ready_i`` through the load of the posted execute stage into the error record
       (``error_hdr_q``)
   * - ``ob_read``
     - default
     - ``4900490``, budgets of ``c47ee46``
     - detailed router stopped for memory in its first iteration
     - -47.4 (577 endpoints, TNS -6200.1)
     - met
     - from the tag state flops to ``tag_state_o``, which the budget gives the floor of 200 ps
   * - ``ob_order``
     - min
     - ``b0bae93``, budgets of ``31f163e``
     - detailed router stopped for memory at its start
     - -205.4 (4,354 endpoints, TNS -364040.4)
     - met
     - ``ib_cpl_i`` through the reservation's sums into ``reserved_dws_q``
   * - ``regs``
     - default
     - ``b0bae93``, budgets of ``c47ee46``
     - detailed router stopped at its start, to free the machine
     - -801.7 (34 endpoints, TNS -26080.6)
     - met
     - ``port_reg_resp_i`` through the APB answer to ``apb_resp_o``, with no flop on the way
   * - ``ob_write``
     - min
     - ``8306cb6``, budgets of ``7698aec``
     - detailed router stopped by the kernel for lack of memory at 11.1 GB, 40% through its
       first iteration, beside two other routers
     - met (+10.3)
     - met
     - none failing
   * - ``cpl_reasm``
     - min
     - ``8306cb6``, budgets of ``7698aec``
     - detailed router stopped at 19.4 GB in its third iteration, with 1,569 violations left
       after the second, to free the machine
     - -41.3
     - met (+0.3)
     - to ``rd_valid_o``

The inbound engine registers ``peer_retire_i`` before the count ``peer_retired_q``, which now
takes one of two sums formed from flops, and its posted header and payload pushes (``posted_i``
and ``posted_data_i`` with their valids) land in registers with no enable in front of their
FIFOs. A push in a landing register counts toward ``posted_room_o``, so the room and
``rx_ready_o`` are as before, and the header still follows its last beat. A posted request
reaches the engine one cycle later, and a peer write retires one cycle later after the router's
pulse, while posted numbers are still taken by the parser at the last beat. Neither input
appears among its failing paths any more. Its clock tree reaches the posted data FIFO's macros
up to 533 ps after the edge, 178 ps after the flops of that FIFO's read buffer, and its worst
path ran from ``msg_ready_i``, whose input delay is the largest of the unit's, through the
posted header FIFO's read enable into the macros, because the FIFOs read their macros in the
cycle a ready arrived. The engine's four RAM FIFOs (posted headers, posted data, non-posted
headers and the writes waiting for B) now have ``Prefetch``, so their read enables and read
addresses come from flops and no pop reaches a macro. The non-posted push and the number of
each issued write also land in registers in front of their FIFOs, as the posted pushes do. A
device read therefore reaches the non-posted decode register one cycle later, and nothing else
changes at the unit's pins. On that RTL no pop reaches a macro any more, and the worst path
still starts at ``msg_ready_i``, whose input delay of 1391 ps leaves the unit 485 ps. A taken
message loads the posted execute stage, and the load selects the next value of the stage's
registers and of the error record (``error_hdr_q``). The path takes 535 ps from the pin through
eight gates and five buffers, two of which fan the load out. It wants the
load decided from flops, or a larger share of the period at that pin, neither of which has been
done. The earlier runs stopped at -168.4 ps of setup (``peer_retire_i``) and -71.2 ps of hold
(``posted_i`` straight into the macros) after clock tree synthesis on ``af51cba``, and at
-112.0 ps (``msg_ready_i`` into the posted header FIFO's macros) on ``e256b72``.

The read engine no longer fails on the retire (``retire_write_i``), which now lands in a
register in front of the free lists (see Retire into the tag free lists). Its worst path after
global routing is the tag state output, from its flop through the output buffer, whose budget
is the floor of 200 ps, and the pick (``pick_write_i``) into the tag state flops follows it.
Both want either a larger share of the period at those pins or a state flop nearer the pin,
and neither has been done. On ``472f23a`` the unit had failed by 96.2 ps at WC after routing,
on the retire.

The peer router passes on the RTL with its landing slices, where on ``f6aeaf6`` its completion
input had missed by 42.6 ps after global routing into the completion beat FIFO's macros. Its
worst setup path at WC leaves the unit from a peer read table's reservation register at
``peer_cpl_reserve_dws_o``. The first call ran with two threads up to the detailed router,
which the kernel stopped at 13.5 GB in its first iteration beside the inbound engine's router
and a synthesis of the whole block. A second call resumed from there with four threads, alone
among the layouts, and its detailed router went from 8,711 violations after its first
iteration to none, at a peak of 17.8 GB.

The ordering queues fail after global routing on the completion reservation, from the inbound
completer's completion input (``ib_cpl_i``) through the sums of the reservation into
``reserved_dws_q``, and the register block on a path that runs from a port block's answer
(``port_reg_resp_i``) to the APB answer (``apb_resp_o``) with no flop on the way. The budgets
of ``c47ee46`` give that input 1676 ps of input delay, because then the error log answered
through logic and the register block took the answer into a flop. Now the error log and the
peer router register their answers and the register block passes them to the APB port in the
access phase, so the input delay and the 562.8 ps of the block port add up to more than the
period before the 439 ps that the path takes in the unit. The budgets now in the repository
give that input 391.0 ps (see Budgets in the repository), which on the same path would leave
+483 ps. The ordering queues have not been changed for their path, and neither unit has been
laid out with the current budgets.

The ordering queues no longer fail on ``ib_cpl_grant_o`` (-522.6 ps under the earlier
constraint), which DR-80 registered.

Earlier runs with the port budgets, on RTL that has changed since in the unit named:

.. list-table::
   :header-rows: 1
   :widths: 13 12 7 7 5 13 9 12 7 8 7

   * - Unit (``make pnr UNIT=``)
     - RTL and budgets
     - Cells
     - Unrouted nets
     - DRC
     - WNS and TNS at WC and BC
     - Worst setup at WC
     - Worst hold at WC and BC
     - Time
     - Peak memory
     - Result
   * - ``host_frontend`` (``PNR_CORES=4``)
     - ``af51cba``, budgets of ``af51cba``
     - 32,765
     - 0
     - 0
     - -3.7 and -3.7 at WC, 0 at BC
     - -3.7
     - +28.7 and +14.4
     - 55 min
     - 12.1 GB
     - fail
   * - ``p2p_router`` (``PNR_CORES=3``, router 4)
     - ``af51cba``, budgets of ``af51cba``
     - 37,214 (18 macros)
     - 0
     - 0
     - -48.8 and -48.8 at WC, 0 at BC
     - -48.8
     - +34.8 and +13.6
     - 56 min
     - 14.7 GB
     - fail
   * - ``err_log`` (``PNR_CORES=3``)
     - ``472f23a``, budgets of ``c47ee46``
     - 17,660
     - 0
     - 0
     - -18.1 and -126.2 at WC, 0 at BC
     - -18.1
     - +11.5 and +0.8
     - 50 min
     - 6.5 GB
     - fail
   * - ``err_log`` (``PNR_CORES=4``)
     - ``8306cb6``, budgets of ``7698aec``
     - 18,606
     - 0
     - 0
     - -26.5 and -2462.5 at WC, 0 at BC
     - -26.5
     - -23.0 and -15.6
     - 58 min
     - 7.0 GB
     - fail
   * - ``ob_read`` (``PNR_CORES=3``)
     - ``8306cb6``, budgets of ``7698aec``
     - 23,921
     - 0
     - 0
     - -89.1 and -40422.2 at WC, -28.5 and -321.9 at BC
     - -89.1
     - +28.6 and -9.0
     - 80 min
     - 10.4 GB
     - fail

On ``af51cba`` the host front end missed by 3.7 ps on the path from ``wr_resp_valid_i`` to
``wr_resp_ready_o``, and the peer router by 48.8 ps on the path from ``reg_req_i[42]`` to
``reg_resp_o[0]``, both through the unit with no flop. The runs on ``8306cb6`` missed on pins
that the floor of the current budget rule covers (``credit_stall_cycles_o[0]`` and
``report_i[1223]`` of the error log, ``pick_write_i[11]`` and ``entry_read_tag_i[3]`` of the
read engine).


The register block and the ordering queues have since changed where these paths end. The
register block's local writes no longer decode the answers of the port blocks, so the error
bit of a port block no longer reaches the clears of the statistics. The error blocks and the
peer router now register their own answers, so the register block passes the answer from its
input to the APB read data and PSLVERR in the access phase, and ``unit_resp_q`` and
``peer_resp_q`` of the table below are gone. The input slices of the ordering queues take the router's beats into a landing register
with no enable. Neither unit has been laid out again. The table gives the worst setup slack at
WC on the floorplan estimate (``floorplan`` target of the flow with ``NUM_CORES=2``, after its
repair), before and after the change, the register block's with those two flops in place.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Unit
     - Endpoints
     - Before
     - After
   * - ``regs``
     - ``statistic_q``
     - -67.0
     - +509.8
   * - ``regs``
     - ``rdata_q``
     - -104.1
     - +241.3
   * - ``regs``
     - ``unit_resp_q`` and ``peer_resp_q``, straight from their inputs
     - (none)
     - +96.8
   * - ``regs``
     - every flop to flop path
     - +662.1
     - +810.8
   * - ``ob_order``
     - ``entry_q`` of the input slices (from ``peer_cpl_i`` before, from ``landing_valid_q``
       after)
     - +10.9
     - +1506.2
   * - ``ob_order``
     - ``landing_q`` of the input slices, straight from ``peer_cpl_i``
     - (none)
     - +65.4
   * - ``ob_order``
     - ``contained_i`` to ``np_ready_o``, a path through the unit with no flop
     - +33.3
     - -43.4
   * - ``ob_order``
     - every flop to flop path
     - +565.7
     - +462.7

The landing flops of the ordering queues take their inputs after 1789.6 ps (``peer_cpl_i``) of
input delay, so their margin is that of the port budget. The
slices touch neither ``np_ready_o`` nor the worst flop to flop path (from ``posted_sent_seq_o``
into ``reserved_dws_q``). Both moved with a different mapping of the unit in synthesis, which
gave ``contained_i`` two more buffers before ``np_ready_o``.

The table below gives the layouts that ran before the port budgets, with 562.8 ps on every port
and outputs counted from the ideal clock edge. They passed against that constraint, which let
a path between units use more than the period, and none of them except the message unit has
been laid out with the budgets. Each row comes from ``make pnr UNIT=<unit>`` with the other
settings of the repository, on a machine of 8 cores and 24 GB that was
shared with a synthesis of the whole block and other jobs (load average 8 to 20). The message
unit ran on the RTL of commit ``759eed9`` with four threads (the default ``PNR_CORES``), the
error log on that of ``88dc718`` with three threads (``PNR_CORES=3``), the DMA master on that
of ``da829cd``, the registers on that of ``83f42e9`` and the read engine on that of ``511a5ce``
with two (``PNR_CORES=2``). The files that the message unit, the error log, the registers and
the read engine with its tag tracker read have not changed since.
Of the DMA master's, only ``tcl_fifo`` has, which gained a prefetch read stage that the DMA
master leaves off, so its logic is the same and one instance name differs. ``syn/orfs/pnr_report.py`` printed every figure
except the peak memory, which is the largest figure of the step logs (the detailed router's in
every run). Slacks are in picoseconds, and the cell count leaves out fillers and tap cells.

.. list-table::
   :header-rows: 1
   :widths: 13 8 7 7 5 13 9 12 8 9 9

   * - Unit (``make pnr UNIT=``)
     - RTL
     - Cells
     - Unrouted nets
     - DRC
     - WNS and TNS at WC and BC
     - Worst setup at WC
     - Worst hold at WC and BC
     - Time
     - Peak memory
     - Result
   * - ``msg_unit``
     - ``759eed9``
     - 3,027
     - 0
     - 0
     - 0 and 0 at both
     - +31.8
     - +23.2 and +9.3
     - 41 min
     - 2.2 GB
     - pass
   * - ``err_log``
     - ``88dc718``
     - 19,933
     - 0
     - 0
     - 0 and 0 at both
     - +35.6
     - +20.3 and +7.1
     - 103 min
     - 6.8 GB
     - pass
   * - ``ob_read``
     - ``511a5ce``
     - 20,159 (7 macros)
     - 0
     - 0
     - 0 and 0 at both
     - +39.3
     - +15.2 and +9.8
     - 110 min
     - 8.9 GB
     - pass
   * - ``dma_master``
     - ``da829cd``
     - 20,284
     - 0
     - 0
     - 0 and 0 at both
     - +87.8
     - +26.9 and +6.9
     - 57 min
     - not recorded
     - pass
   * - ``regs``
     - ``83f42e9``
     - 44,261
     - 0
     - 0
     - 0 and 0 at both
     - +86.7
     - +9.2 and +1.4
     - 110 min
     - 14.0 GB
     - pass

The time is the sum of the step logs' elapsed times, so it counts the finished layout only.

In the earlier run the message unit's worst setup path ran from the kind of an offered message (``msg_i``)
through the INTx decode, the arbiter's request and its grant to ``event_ready_o``, with no flop
on the way (ten gates and three buffers). It got what the two port delays left of the period,
about 620 ps behind a clock tree of 127 ps, and used 592 ps of it. In the whole block this is a path from a port's flops through the
message unit into the unit that offers the events. The repair after global routing left it at
+6.5 ps on estimated parasitics, short of its 10 ps margin, and the extracted layout gave
+31.8 ps. The detailed router went from 988 violations after its first iteration to none after
its fifth.

Earlier layouts
~~~~~~~~~~~~~~~

The message unit and the error log were first laid out from the RTL of commit ``da829cd``, and
both passed. Those rows no longer stand, because the message unit's output stage has been
rebuilt (see Record stream in the architecture) and the containment flag now comes from a flop
of its own. The message unit then had +49.1 ps of setup and +18.3 ps of hold at BC with 3,374
cells. The error log had +25.1 ps of setup and +7.3 and +7.5 ps of hold with 20,141 cells, in
78 minutes with two threads. Its hold repair started from 1,350 failing endpoints (worst
-46.5 ps at WC, every one of them a bit of ``report_i`` going straight into ``report_q``) and
added 3,867 buffers, and its detailed router peaked at 6.4 GB. The kernel stopped that router
once for lack of memory, and a further call finished the layout from where it had stopped.

The DMA master needed three calls. The first stopped at pin placement, because its 4,803 pins
did not fit a 30% die, which is why it has its own utilization (see Flow settings). In the
second the kernel stopped the detailed router for lack of memory at 9.0 GB, in its first
iteration. A third call, ``make pnr UNIT=dma_master PNR_CORES=6``, routed it from its global
routing to none of 269 violations. Most steps of its row ran with two threads.

Units not finished
~~~~~~~~~~~~~~~~~~

Every run in this section and the next used the earlier constraint of 562.8 ps on every port.

The receive parser (``make pnr UNIT=rx_parser``, 34,225 cells after synthesis at the smallest
sizes) passed clock tree synthesis with 45 hold buffers and +4.5 ps of setup at WC on
``decode_addr_o``, and the repair after global routing found neither a setup nor a hold
violation. Its detailed router was then stopped by the kernel for lack of memory (signal 9),
54 minutes into the step and 70% through its first iteration, with a peak of 11.0 GB and 2,898
violations counted so far. The write engine was in global routing at the same time (1.3 GB),
and other jobs held the rest of the machine. The router was started again from global routing
with no other layout beside it. That run left 7,054 violations after its first iteration, 35
minutes into the step, and had grown to 12.4 GB. It was stopped in its second iteration, so
the receive parser has no final report.

The write engine (``make pnr UNIT=ob_write``, 27,944 cells and 12 macros at the smallest sizes)
missed setup at WC on one output, ``wr_req_ready_o``, by 126.8 ps after clock tree synthesis
and by 77.6 ps on the estimate after global routing, which is the best figure so far. The path
started at the request input (``wr_req_i``, the burst length and kind) and ended at the ready
output without a flop. In ``tcl_ob_write`` the ready was ``burst_push_ready && fits``, where
``fits`` compared the free rows with the burst length plus one for a memory write, or tested
the response and configuration slots. The logic took 439 ps through seven gates and four
buffers. The input delay counts from the clock at a flop of the unit, which the clock tree
reaches 438 ps after the edge (70 ps of it on the wire from ``clk_i`` to the root buffer),
while the output delay counts from the ideal edge, so a path from input to output gets the
period less both port delays and the insertion delay, 312 ps here. The miss is smaller than
the insertion delay, which Flow settings above calls pessimistic for outputs, but the
constraint stays as it is. The write engine was stopped before its detailed router, so that
the receive parser could route alone.

The ready no longer looks at the request (DR-61 in the Design review). It is decoded from the
free rows and slots, the burst FIFO's count, and a copy of the kind and length of a request
that was refused in the previous cycle. A request offered for the first time is taken at once
only when the largest burst would fit. ``cfg_wr_done_ready_o``, which followed
``cfg_wr_done_valid_i`` and ``wr_resp_ready_i`` through two gates, now comes from the count of
a FIFO for the configuration answers. No other output of the unit has a path from an input.
The layout above ran on the RTL before this change.

We checked the change with the flow's synthesis of the unit at the smallest sizes, the synth
step that ``make pnr UNIT=ob_write`` runs first, and OpenSTA on its result. The report of
``syn/orfs/report_timing.tcl`` and a search for paths from every input to every output gave:

.. list-table::
   :header-rows: 1
   :widths: 16 14 12 18 40

   * - RTL
     - Cells (macros)
     - Flops
     - Worst setup at WC
     - Paths from an input to an output
   * - ``88dc718``
     - 27,932 (12)
     - 5,172
     - +377.3 ps
     - ``wr_req_i`` (bits of the length and kind) to ``wr_req_ready_o``, the worst path of
       the unit, and ``cfg_wr_done_valid_i`` and ``wr_resp_ready_i`` to
       ``cfg_wr_done_ready_o``
   * - ``4546890``
     - 28,044 (12)
     - 5,198
     - +573.4 ps
     - none, ``rst_ni`` included

These are figures before placement, with ideal clocks and no wires. On ``4546890`` the ready's
worst path starts at ``free_rows_q`` and reaches the pin 435.6 ps after the clock edge, with
877.6 ps to spare against the output delay. In the earlier layout the clock tree reached the
unit's flops 438 ps after the edge, and a path from a flop to an output pays that delay too.
The unit's worst path now runs from the reader into ``free_rows_q``.

A second layout, ``make pnr UNIT=ob_write PNR_CORES=3`` on the RTL of ``f05f029`` (28,056
cells after synthesis), met setup at WC through clock tree synthesis (+314.8 ps) and global
routing (+362.1 ps on estimated parasitics after the flow's repair). Its
detailed router was then stopped by the kernel for lack of memory, at 9.5 GB, four minutes and
20% into its first iteration with no violation counted so far. The machine also held the CI
run, a synthesis of the whole block and the read engine's layout at that time. The write
engine therefore has no final report, and its best figure is the setup slack after global
routing.

Read engine and units not laid out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read engine with its tag tracker (``make pnr UNIT=ob_read PNR_CORES=2``, default sizes,
17,936 cells after synthesis) passed on the RTL of ``511a5ce``, before DR-75 gave the tag
tracker its void flags. The repair after global routing left +1.4 ps of setup at WC on
``issue_o`` (estimate), short of its 10 ps margin. The path
starts at the tag tracker's outstanding count, compares it with the limit (``outstanding_q <
limit_q`` in ``free_valid_o`` of ``tcl_tag_tracker``) and runs through the read engine's issue
decision to the pins. The kernel stopped the first call's detailed router for lack of memory at
8.0 GB, 70% through its first iteration, when a synthesis of the whole block shared the
machine. The second call routed the same global routing from 8,534 violations after its first
iteration to none after its sixth, at up to 8.9 GB, and the extracted layout has +39.3 ps of
setup at WC (see the table of results).

Two earlier layouts of the read engine ran on older tag trackers. One passed, and one stopped
in clock tree synthesis because detailed placement found no site for a clock dummy load
(``clkload2``).

The inbound engine (``make pnr UNIT=ib_engine PNR_CORES=3``, default sizes) was laid out twice
on RTL before DR-78 moved its error message report to the posted queue's input. The first
run, on ``83f42e9`` at 30% utilization, stopped in clock tree synthesis. Setup repair had
reached +2.1 ps at WC on
``read_valid_o`` (-77.4 ps before it), and hold repair found 1,845 failing endpoints and added
6,497 buffers, of which detailed placement could not place 118 (see Flow settings). The
second run, on ``d9fb7b2`` at 20%, passed clock tree synthesis with 9,183 hold buffers, all
placed. After global routing the repair left four endpoints failing setup at WC on the
estimate, worst -64.4 ps on ``read_valid_o``, an output whose path pays the clock tree's
insertion delay against an output delay counted from the ideal edge, and the larger die adds
wire to it. Its incremental global route then ran for more than an hour. These are its two
attempts, and its best figure is the +2.1 ps at WC after clock tree synthesis, before any
wire.

The registers (``make pnr UNIT=regs``, default sizes, 46,421 instances in the router) ran on
the RTL of ``83f42e9``, before DR-82 changed the decode of the inbound words. A first call with
three threads passed placement, clock tree synthesis and global routing, and the kernel
stopped its detailed router for lack of memory at 13.6 GB, 80% through its first iteration,
beside a synthesis of the whole block and another layout. A second call with two threads
(``PNR_CORES=2``) routed the same global routing with no other router beside it. The router's
memory grew as before (9.2 GB at 20% of the first iteration, against 9.3 GB with three
threads), so the thread count does not set it. The first iteration left 10,982 violations and
the fifth none, at a peak of 14.0 GB, and the extracted layout passes (see the table of
results).

The ordering queues (``make pnr UNIT=ob_order PNR_CORES=2``, smallest sizes, 76,328 cells
after synthesis) were laid out twice on RTL before DR-80 registered the completion grants.
The first call stopped in the power grid step, because the macro placer had left a channel
1.1 um high on M2 that the grid could not repair (PDN-0179). A macro halo of 4 um for this
unit (``TCL_HALO_tcl_ob_order`` in ``syn/orfs/config.mk``) removed the channel in the second
call, which passed placement and clock tree synthesis with 5,390 hold buffers. Setup at WC
failed on ``ib_cpl_grant_o``, the grant to the inbound completer, by 595.1 ps after clock
tree synthesis and by 522.6 ps (141 endpoints) after the repair of global routing had run for
about 30 minutes on estimated parasitics. We stopped that call there to free its memory for
the other layouts, and a unit of 76,000 cells would need a larger detailed router than the
14.0 GB of the registers. These are its two attempts, and its best figure is -522.6 ps at WC
after global routing. DR-80 has since made ``ib_cpl_grant_o`` leave a flop (see Budgets in the
repository).

The reassembly engine (``make pnr UNIT=cpl_reasm PNR_CORES=2``, smallest sizes, 29,380 cells
after synthesis) was laid out once, on the RTL of ``511a5ce``, before DR-71 changed its cell
buffer on 256-bit builds. Placement and clock tree synthesis passed, and the repair after
global routing left 17 endpoints failing setup at WC on the estimate, worst -115.7 ps on
``rmw_write_o[8]``, an output. We stopped its detailed router 30% into its first iteration, at
11.9 GB and 1,568 violations counted so far, to give the memory to the synthesis of the whole
block. This is one attempt, on RTL that has changed since.

The peer router (``make pnr UNIT=p2p_router PNR_CORES=2``, smallest sizes, 34,500 cells after
synthesis) passed placement, clock tree synthesis and global routing on RTL that has changed
since. The repair after global routing left -7.8 ps of setup at WC on
``peer_cpl_o[281]``, an output (estimate). Its detailed router was held while other routers
ran and had not started when the session's runs ended, so it has no final report.

The host front end (smallest sizes, 32,448 cells after synthesis) had no layout under that
constraint. Its run was replaced before its detailed router by a run on RTL in which the
front end announced its next AW head to the write engine, which failed setup at WC after global
routing by 73.2 ps on the new output ``wr_next_o`` and was stopped when that change was taken
back. A third call of the write engine on the same RTL passed global routing at +10.4 ps and was
stopped for the same reason. A third call of the receive parser, with one thread
(``PNR_CORES=1``), passed global routing with no setup or hold violation on the RTL before DR-72
and DR-74 changed the parser, and its detailed router was held before it had finished its pin
access.

The detailed router's memory is what limits these runs. The registers' router grew to 14.0 GB
and the reassembly engine's to 11.9 GB within a third of its first iteration, against 8.9 GB
for the read engine. With two threads the registers' router took the same memory at the
same point as with three, so fewer threads do not help.
