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

``make synth`` synthesizes one build with the flow and prints its cell, flop and macro counts,
worst slack and TNS at WC, the slack of the named paths below and the run times of the two
Yosys steps (see the build chapter). It runs outside CI and works in ``build/orfs``. With no
arguments it synthesizes the default build, and a smaller build is picked on the command line,
for example ``make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8
TCL_AXI_ID_BITS=4`` for the min build (flow variant ``p1_d256_t32_b8_i4``).

The flow reads the period from ``set clk_period`` in the SDC and passes it to ABC as ``-D
1876``, which ``1_2_yosys.log`` shows on its ``abc`` command line. ``make synth`` maps with the
flow's area script (``ABC_AREA=1``, set by ``SYNTH_ABC_AREA`` in ``syn/orfs/orfs.mk``). With the
speed script, ABC spent 55 minutes on the host front end of the default build alone, where the
area script mapped all 15 kept modules in about 30 minutes. The slacks below are those of
OpenSTA on the mapped netlist, before placement and its timing repair.

Results
-------

The default build has been synthesized seven times with ``make synth`` and the area script, on
a machine shared with simulations and layouts (load average 8 to 30, 8 cores). The latest run
is from commit ``e17ecb3`` of ``main``, the current RTL. It has the held write of packed
register files (DR-64), the front end's read queue reservation (DR-65), the answer of
configuration writes beside the ready FIFO (DR-62) and the timer wheel's tick of DR-69. A run
on ``ac9f392``, before DR-69, gave 2,012,271 cells, 334,081 flops and the same worst path
(+237.0 ps). The run on ``f05f029`` had none of those changes. The run before it, from ``88dc718``,
has the router's posted drop and buffer reads, the port's event vectors and the reassembly
engine's early stamp pick, but not the barrier release of DR-60, the write engine's ready of
DR-61, the owed counts of DR-63 or the peer ingress on ``tcl_fifo``. The runs from ``da829cd``,
``56b3b29`` and ``759eed9`` are kept in the table because the fixes in the sections below were
measured against them. A run
from ``da829cd`` with the speed script finished Yosys after 2 hours 11 minutes (of which about
55 minutes on the host front end alone) with 1,779,495 cells, but the kernel stopped its timing
report for lack of memory, so there is no slack from the speed script to compare. The min build
was synthesized with ``make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8
TCL_AXI_ID_BITS=4`` and the area script from commit ``759eed9``, as the first step of ``make
gate``.

Since ``e17ecb3`` the front end announces its next AW head to the write engines (DR-70). The
whole build has not been synthesized on that RTL. Only the write engine's unit was timed again
(see Units not finished under Placement and routing).

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - Result
     - Default build, ``e17ecb3`` (``make synth``)
     - Default build, ``f05f029`` (``make synth``)
     - Default build, ``88dc718`` (``make synth``)
     - Default build, ``759eed9`` (``make synth``)
     - Default build, ``56b3b29`` (``make synth``)
     - Default build, ``da829cd`` (``make synth``)
     - Min build, ``759eed9`` (``make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4``)
   * - Standard cells
     - 2,009,001
     - 1,999,137
     - 1,925,337
     - 1,904,526
     - 1,800,015
     - 1,700,912
     - 353,193
   * - Flops
     - 334,089
     - 332,330
     - 323,742
     - 318,362
     - 294,725
     - not counted by that run's report
     - 65,932
   * - Macros
     - 684
     - 684
     - 692
     - 692
     - 692
     - 692
     - 131
   * - Worst setup slack at WC
     - +237.0 ps
     - -536.5 ps
     - -610.3 ps
     - -720.9 ps
     - -732.2 ps
     - -1098.9 ps
     - +252.9 ps
   * - WNS and TNS at WC
     - 0 and 0
     - -536.5 and -36,749.7 ps
     - -610.3 and -51,131.6 ps
     - -720.9 and -100,933 ps
     - -732.2 and -1,162,594 ps
     - -1098.9 and -4,574,083 ps
     - 0 and 0
   * - Endpoints below 0 and below 188 ps
     - 0 and 0
     - 100 of the 400 reported, then +151.4 ps and up
     - 156 of the 400 reported, the rest not counted
     - not counted
     - not counted
     - 17,930 and 26,920
     - 0 and 0
   * - Yosys run time (canonicalize and synthesis)
     - 25 s and 36 min 28 s
     - 41 s and 50 min
     - 43 s and 1 h 16 min
     - 48 s and 1 h 4 min
     - 4 min and 36 min
     - 22 s and 1 h 9 min
     - 9 s and 29 min 6 s, of which 7 min 39 s in ABC
   * - Peak memory of Yosys
     - 4.9 GB
     - 5.0 GB
     - 4.9 GB
     - 4.7 GB
     - 4.7 GB
     - 2.2 GB
     - 1.0 GB

On ``e17ecb3`` no path misses 1876 ps at WC before placement. The worst path (+237.0 ps, the
same in every port) runs in the write engine from the read pointer of its descriptor FIFO
(``u_ob_write/u_descs.read_ptr_q[0]``) into its free row count (``free_rows_q``). The barrier
queue's group of the run on ``f05f029`` is gone, because its macro's write mask now comes from
flops (DR-64), and so is any path from the barrier queue among the 400 worst endpoints. The
flow step that writes the synthesized database and its timing peaked at 7.2 GB.

On ``f05f029`` one group of paths misses. All 100 failing endpoints start at bit 0 of the
barrier queue's write pointer (``u_barrier.u_held.write_ptr_q[0]``) in each port's reassembly
engine, into the pointer's next state (-536.5 ps) and the write mask of the queue's
register-file macro, through the unbuffered net described below. Every other path has at least
151.4 ps to spare, the owed counts of the peer read tables among them. The macros went from 692
to 684 because the ready FIFO's banks of each port became flops (DR-60). The RTL has since taken
this group away (DR-64, see Write mask of the barrier queue), and the whole build has not been
timed on that change.

On ``88dc718`` two groups of paths still missed. The 400 worst endpoints hold 104 in the
barrier queue's write pointer and its macro's write mask (worst -610.3 ps, every port) and 52
in the peer read tables' owed counts (worst -99.5 ps, from a completion source's route register
``cpl_route_q`` through the table lookup of that source). Every group of the earlier runs from
the router's completion sources into another source, from the containment flag into the posted
sources and from the read-modify-write stage into the ready FIFO has gone, and the TNS halved.
The owed counts changed after ``88dc718`` (see Read table owed counts), and on ``f05f029`` no
path into them is among the failing endpoints. The paragraphs and table below describe the run
on ``759eed9``.

The default build still misses 533 MHz before placement, but the TNS of the ``759eed9`` run is
a tenth of the run before it. The flops grew by 23,637 with the input slices of the ordering
queues and the registered event pulses. The 400 worst endpoints of the latest run fall into the
groups below, by the kept modules of their start and end points, worst first. Each group has an
endpoint in every port, or in every source of the router.

.. list-table::
   :header-rows: 1
   :widths: 12 12 38 38

   * - Worst slack
     - Of the 400 worst endpoints
     - From
     - To
   * - -720.9
     - 128
     - the write pointer of the reassembly engine's posted barrier queue (``u_barrier.u_held``)
     - the same pointer and the write mask of its register-file macro
   * - -490.3
     - 72
     - the head beat of a router completion source (``gen_source.u_cpl``)
     - another completion source's buffer (pointers, count, read enable of its macro)
   * - -181.1
     - 55
     - the head beat of a router completion source
     - the owed counts of the peer read table (``gen_reads.u_reads``)
   * - -311.5
     - 28
     - a port's containment flag (``u_contain``)
     - router posted sources (``gen_source.u_posted``)
   * - -165.2
     - 117
     - the read-modify-write stage of the reassembly engine (``u_rmw``)
     - its ready FIFO (``u_order.u_ready``, the write slot and the macro's write mask)

The worst group is not a logic path. Bit 0 of the barrier queue's write pointer drives 26
write-mask pins of the 128x64 register-file macro (121 fF) from an x1 flop and an x1 inverter,
and the two unbuffered nets take 2177 ps of the 2562 ps path, so the resizer's buffering at
placement removes it. The router's completion group is logic: the head beat of one source
decides, through the peer read table's lookup and the completion egress arbiter, the pop of
another source in the same cycle (about 1.5 ns of gates, then an unbuffered inverter with a
fan-out of 17). The reassembly group runs about 1.6 ns of logic from a pending extra beat
through the commit and the per-ID order into the ready FIFO's write slot, with two unbuffered
nets worth about 450 ps. The groups that started at the containment state and ended in the
ordering queues, the counters and the router's completion sources are gone, as are those from
the router's non-posted sources. The containment flag still reached the router's posted
sources at -311.5 ps in this run, and the change after it (see Router posted drop below) was
timed as a unit only.

The named paths of the ``759eed9`` and ``88dc718`` runs are in the table of the next section.

RAM macros
----------

Every RAM wrapper of the default build becomes the macros below. The list comes from the
generic synthesis netlist of ``make synth-size`` (``build/size/<variant>_macros.txt``), which
elaborates the same RAM wrappers as the flow. The flow's netlist of the min build (commit
``759eed9``) has 131 macros from the same wrappers at its smaller sizes (16 ``fakeram7_128x64``
for the cells, 73 ``fakeregfile_128x64`` and 42 ``fakeregfile_32x46``). The
counts are per port, except for the peer router, which exists once. They agree with the RAM
table of the architecture chapter. The ready FIFO's two banks (one ``fakeregfile_32x46`` each)
became four banks of flops with DR-60, which the unit synthesis of the reassembly engine shows
(36 macros before, 34 after), and ``make synth-size`` has not been run again since. The held
writes of packed register files (DR-64) changed no macro. The unit runs in Write mask of the
barrier queue have the same macros before and after the change.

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
thus held in the receive parser, in the router's RAM and in its read buffer. The router's buffers
have changed since, and each now holds three words and three body registers behind its RAM (see
Router worst paths). The host front
end's per-ID tables (``tcl_id_target`` twice and the held counts and chain tails of
``tcl_ar_queue``) are 9,852 and 3,523 flops with wide read multiplexers, 62,636 and 22,322
cells. They need up to five reads a cycle, which a 1R1W macro cannot give.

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

``syn/orfs/report_paths.tcl`` (run by ``make synth``) reports the worst path of each
group below on the current RTL, as ``tcl_path`` lines in ``tcl_paths_synth.log``.

.. list-table::
   :header-rows: 1
   :widths: 24 16 12 12 12 12 12

   * - Path
     - Group
     - Min build (``759eed9``)
     - Default build (``759eed9``)
     - Default build (``88dc718``)
     - Default build (``f05f029``)
     - Default build (``e17ecb3``)
   * - APB decode into the counter clears (from ``apb_*`` to ``tcl_regs`` ``counter_q``)
     - ``apb_to_counters``
     - +457.5
     - +308.1
     - +282.9
     - +372.3
     - +292.8
   * - Any path into the counters
     - ``counter_clears``
     - +457.5
     - +308.1
     - +282.9
     - +372.3
     - +292.8
   * - Reassembly ready-FIFO pick (from ``tcl_reasm_order``)
     - ``ready_fifo_pick``
     - +659.2
     - +372.9
     - +355.7
     - +361.3
     - +338.2
   * - ``s_axi_rready`` into the per-ID counts of ``tcl_id_target``
     - ``rready_to_id_counts``
     - +873.8
     - +773.6
     - +749.3
     - +774.0
     - +655.1
   * - Any path into the per-ID counts
     - ``id_count_tables``
     - +837.2
     - +393.9
     - +400.6
     - +429.2
     - +461.6
   * - ``rx_ready_o``
     - ``rx_ready``
     - +1060.1
     - +1048.1
     - +1028.8
     - +1028.8
     - +1133.9
   * - Barrier compare at a queue head (from the ordering queues' FIFO heads)
     - ``queue_head_barrier``
     - +698.4
     - +438.6
     - +473.5
     - +444.8
     - +463.6
   * - Peer decode (from the receive parser through the peer router)
     - ``peer_decode``
     - +737.2
     - +468.5
     - +424.1
     - +435.9
     - +437.6

Each group gives the worst path among all paths that match it, so the path named in the first
column has at least that slack. In the min build the worst path from the queue heads runs from
the output buffer of a completion queue's FIFO into the bank select of the same FIFO's RAM
read, and the worst path from the receive parser through the router runs from its peer FIFO
into the router's verdict count, not through the window decode. ``rx_ready_o`` comes straight
from a flop (1060.1 ps is the output delay budget left after the clock-to-output of that flop).
The APB address still reaches the counters, through the port's register decode and back into
``tcl_regs``, with 457.5 ps to spare in the min build, and this is also the worst path into the
counters. The worst path into the per-ID counts starts at the read output of the reassembly
sequencer. The worst path of the whole min build (+252.9 ps) runs inside the peer read table,
from an entry's state into its owed counts. In the default build every named group has at
least 292 ps to spare on ``e17ecb3`` (361 ps on ``f05f029``, 282 ps on ``88dc718`` and 308 ps on ``759eed9``), and the worst path into the
counters, which started at a port's containment state on ``56b3b29`` (-449.4 ps), now starts
at the APB address.

The per-ID chains now pick at the pop and read the successor and ID RAMs at the tag that the
ready FIFO will show next, so the FIFO's next output is also a RAM read address. We ran ``make
synth`` of the min build on this RTL and on the RTL before the change, one after the other on
a loaded machine, and compared the worst paths at WC with a query beside the named groups.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Paths, min build
     - Before
     - After
     - Change
   * - From the chains' own flops (``ready_fifo_pick``)
     - +1009.0
     - +528.7
     - -480.3
   * - Any path into the chains and the ready FIFO
     - +516.7
     - +353.7
     - -163.0
   * - From the sequencer into the chains
     - +708.8
     - +718.3
     - +9.5
   * - Worst path of the build
     - +9.2
     - +130.4
     - elsewhere

After the change the worst path into the chains starts at the commit tag of the
read-modify-write stage, compares it with the successor (the commit meets its promotion), runs
through the FIFO's next state for a cycle with a pop, reaches the read address at about 1211 ps,
and ends after the 32-way read multiplexer of the ID RAM, which is flops at this size. In the
default build both RAMs are register-file macros with 50 ps of address setup, while the head
and done lookups become 256-way, so we expect that path to keep a few hundred picoseconds, but
the default build has not been timed. The pop itself passes only the final select of the FIFO's
next state, and its paths did not get longer. The worst path of both builds runs from a port's
containment state into the counters, through none of the changed logic, so its difference comes
from synthesis. These two runs are older than commit ``759eed9``, whose figures are in the
tables above.

First run of the default build
------------------------------

The first ``make synth`` of the default build that finished (commit ``da829cd`` of ``main``, the
flow's ABC area script) gave 1,700,912 cells and 692 macros, a worst setup slack of -1098.9 ps
and a TNS of -4,574,083 ps at WC, with 17,930 endpoints below 0 and 26,920 below 188 ps (10%
of the period). We read the worst paths of each group on that netlist with OpenSTA, loaded
through the flow's ``run`` target as ``make synth`` loads it for ``report_timing.tcl``, with one
``report_checks -from -to -format full -fields {fanout net}`` per group. The table lists the
groups that end in the ordering queues, the register block, the error log, the inbound engine
and the write engine, and the containment state's fan-out into the router's posted buffers.
Slacks are before placement, so a net has no wire and no buffer tree yet.

.. list-table::
   :header-rows: 1
   :widths: 20 9 9 32 30

   * - From and to
     - Slack
     - Failing / below 188 ps
     - RTL cause
     - Fix
   * - ``tcl_regs`` ``ctrl_o`` to ``tcl_ob_order``
     - -895.1
     - 3,080 / 3,088
     - The router compared each completion's requester bus with every port's bus range
       (``SECONDARY``, ``SUBORDINATE``), looked it up in the requester's read table, checked it
       and arbitrated it, all in one cycle, and its ``peer_cpl`` output reached the ordering
       queues at 2047 ps. There the header looked up the posted numbering (674 ps more to the
       completion FIFO's RAM).
     - The router has since registered its lookup. The ordering queues now take ``peer_cpl``,
       ``peer_np`` and ``peer_posted`` into input slices, so every path from the router ends at
       a flop of the port after 187 ps (input to slice count).
   * - ``ctrl_o`` to ``tcl_regs`` ``counter_q``
     - -891.5
     - 128 / 128
     - The same router path, to the unexpected-completion pulse of the completing port, then
       659 ps in the register block (two event pulses added and a saturating 32-bit add).
     - The register block registers the event pulses before it counts them. An event shows
       in its counter one cycle later, as the register chapter states.
   * - ``ctrl_o`` to ``tcl_err_log`` ``report_q``
     - -364.2
     - 516 / 516
     - The same router path. ``report_q`` is already the error log's input register, and the
       path spends 83 ps in the port.
     - None in the error log. The router's registered lookup takes ``ctrl_o`` off the path, and
       its accept now reads the ordering queues' registered ready.
   * - ``tcl_contain`` ``state_o`` to the router's ``gen_source.u_posted``
     - -683.3
     - 4,572 / 5,362
     - The containment flag was a decode of the state (157 ps and a fan-out of 30 before it left
       the port). In the router it decides the drop of a buffered write, and with it the egress
       request and grant (1136 ps), then the ordering queues' ``peer_posted_ready`` followed the
       merge grant of the same valid (313 ps) back into the router's pop, and the pop drives the
       enables of the beat buffer's 1,300 read flops through one unbuffered inverter (1076 ps).
     - The flag now has a flop of its own, and the ordering queues' ready comes from the slice.
       In the router the flag no longer enters the egress request, and the pop no longer
       enables the wide registers of the beat buffer (see Router posted drop below).
   * - ``gen_source.u_np`` to ``tcl_ob_order``
     - -469.5
     - 1,024 / 3,268
     - The router's read forwarding (1494 ps from its non-posted FIFO to ``peer_np``), then the
       peer non-posted queue's push with its barrier lookup (708 ps).
     - The input slice. The lookup is made at the slice's output.
   * - ``state_o`` to ``tcl_ob_order``
     - -260.9
     - 939 / 998
     - Another port's containment through the router's posted drop to ``peer_posted`` (1510
       ps), then the peer take of the ordering queues compared the write's requester ID with
       the four IDs of ``tcl_ob_seq`` and wrote the table in the same cycle.
     - The take is registered and reaches the numbering one cycle later (see the
       architecture chapter for why no barrier changes).
   * - ``state_o`` to ``tcl_ib_engine``
     - -151.2
     - 44 / 64
     - The router's posted retire pulse, which follows the same pop as above (through the
       ordering queues from 1136 to 1449 ps), into the inbound engine's retire counter
       (``peer_retired_q``, 305 ps from 1688 ps).
     - The ready from the slice takes the ordering queues out of the pop. Nothing changed in
       the inbound engine, so no credit is returned later.
   * - ``state_o`` to ``tcl_ob_write``
     - -5.2
     - 2 / 5,210
     - The peer write's valid (1136 ps) decided the posted merge's grant, and with it the
       host's ``posted_ready_o`` into the write engine's reader (1472 ps).
     - The peer request of the merge now comes from the slice.

The first three groups run through the router's completion path, the four from the
containment state through its posted drop, and the non-posted group through its read
forwarding. The after figures below come from each changed unit synthesized alone with the
flow at the default sizes (``TCL_UNIT``), where an input has the SDC's 562.8 ps input delay. A
unit run cannot show a path that starts in another unit, so these groups are closed only when
``make synth`` of the whole build is timed again.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Path in the unit run
     - Before
     - After
     - Command
   * - ``peer_posted_valid_i`` to its first flop in ``tcl_ob_order``
     - +650.2 (``tcl_ob_seq``)
     - +1126.1 (slice count)
     - ``TCL_UNIT=tcl_ob_order``
   * - ``peer_np_i`` to its first flop
     - +540.3 (peer non-posted queue)
     - +1156.9 (slice count, from ``peer_np_valid_i``)
     - ``TCL_UNIT=tcl_ob_order``
   * - ``peer_cpl_valid_i`` to its first flop
     - +377.4 (completion FIFO)
     - +1157.4 (slice count)
     - ``TCL_UNIT=tcl_ob_order``
   * - ``peer_cpl_i`` to its first flop or RAM
     - +577.0 (completion FIFO RAM)
     - +1222.8 (slice entry)
     - ``TCL_UNIT=tcl_ob_order``
   * - Slice to the completion FIFO (``gen_slice`` to ``gen_cpl``)
     - none
     - +833.6
     - ``TCL_UNIT=tcl_ob_order``
   * - Registered take to the ID table of ``tcl_ob_seq``
     - none
     - +1063.9
     - ``TCL_UNIT=tcl_ob_order``
   * - Worst register-to-register path of ``tcl_ob_order`` (``tcl_ob_seq`` retired count to the
       completion FIFO)
     - +444.3
     - +440.9
     - ``TCL_UNIT=tcl_ob_order``
   * - ``events_i`` to its first flop in ``tcl_regs``
     - +562.8 (``counter_q``, 750 ps behind the input)
     - +1283.2 (``events_q``)
     - ``TCL_UNIT=tcl_regs``
   * - Registered events to ``counter_q``
     - none
     - +897.2
     - ``TCL_UNIT=tcl_regs``

Each unit run is ``make -C build/orfs -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/orfs/config.mk
TCL_UNIT=<unit> TCL_PORTS=4 TCL_DATA_BITS=512 TCL_TAGS=256 TCL_BUFFER_KIB=64 TCL_AXI_ID_BITS=8
ABC_AREA=1 synth``, then the flow's ``run`` target with a script that loads ``1_synth.odb`` and
``1_synth.sdc`` and calls ``report_checks -from -to`` on the cells and ports named in the
table. The before runs used the same commands on commit ``56b3b29`` of ``main``. The
containment flag's own flop shortens only paths that leave the port, so no unit run shows it.
The slices cost area. In the unit runs the ordering queues grew from 77,369 cells and 14,433
flops to 99,101 cells and 20,291 flops per port, and the register block from 38,238 to 38,443
cells.
Behind the 562.8 ps input delay, the peer inputs now pass at most 187 ps of logic before a flop
instead of up to 936 ps, so a router output that arrives by 1501 ps keeps 188 ps. On the first
run's router the non-posted output arrived at 1637 ps and the completion output at 2047 ps, so
both groups still depend on the router's own timing.

Router posted drop
~~~~~~~~~~~~~~~~~~

The drop decision must see the containment flag of the same cycle, because the specification
drops every TLP of a contained source whose first beat has not left, and a registered flag
would let one leave in the first cycle of containment. The router therefore keeps the flag
direct but moves it off the long path (DR-57). A first beat at the head of a source buffer
requests its egress port from flops alone (valid, sop, target, verdict and the pair enable), and
the flags of the source and the target only mask the winner's valid and accept and add to the
source's drop. The second half of the old path was the pop's fan-out into the 1,300 flops of the
buffer's two-entry read buffer. Each peer buffer now passes only sop, eop and the fields that the
router decides on (the target of a write, the header of a completion) through that read
buffer, and the wide rest of every beat lands in two registers used in turn, whose enables come
from flops. The pop then reaches a few pointers, the narrow read buffer and the RAM's read
enable. The completion sources got the same change, because their drop had the same form.

Across units the flag now starts at the flop in ``tcl_contain``, passes a few gates in the
router (a 4-to-1 select by the head's target and the winner's index, then the accept and the
pop) and ends at the pointers of the source buffer, the arbiters' credits, the router's
``posted_retire`` into the inbound engine's retire counter and ``peer_posted_valid`` into the
ordering queues' slice count. The path through the ordering queues, from the flag to the
slice's ready and back into the router's accept, adds the slice's count compare before the same
few gates.

The router alone at the default sizes was put through the flow's synthesis, before the change
(commit ``759eed9``) and after it, each in a folder of its own with ``make -C <folder> -f
$FLOW_HOME/Makefile DESIGN_CONFIG=syn/orfs/config.mk TCL_UNIT=tcl_p2p_router TCL_PORTS=4
TCL_DATA_BITS=512 TCL_TAGS=256 TCL_BUFFER_KIB=64 TCL_AXI_ID_BITS=8 ABC_AREA=1 NUM_CORES=4
synth``, then the flow's ``run`` target with ``report_timing.tcl`` and a script that calls
``find_timing_paths -from -to`` on the ports and buffers named below. The machine had a load
average of 12 to 30, and Yosys took 1 h 35 min on the first run. In the unit run every input,
``contained_i`` among them, arrives 562.8 ps into the cycle, where the flag's own flop in
``tcl_contain`` makes it arrive far earlier in the whole block.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit run of ``tcl_p2p_router``
     - Before
     - After
   * - Cells, flops and macros
     - 250,174, 29,161 and 120
     - 258,694, 29,161 and 120
   * - Worst setup slack and TNS at WC
     - -649.3 and -2,834,331.6 ps
     - -499.0 and -1,210,599.5 ps
   * - Worst path
     - ``contained_i[1]`` to ``gen_source[1].u_cpl`` ``read_ptr_q`` (the completion buffer's
       RAM read pointer, about 40 gates after the input)
     - ``gen_source[3].u_posted`` ``u_verdicts`` ``read_ptr_q`` to the same buffer's
       ``stored_q`` (register to register, the head's verdict through request, arbitration
       and pop into the RAM fetch)
   * - Worst register-to-register path
     - -438.1 (``gen_source[1].u_cpl`` head register to its ``read_ptr_q``)
     - -499.0 (the worst path above)
   * - Worst path from ``contained_i``
     - -649.3 (into a completion buffer), -529.3 into a posted buffer
     - -223.2 (into ``gen_source[1].u_posted`` ``stored_q``)
   * - Worst path to ``peer_cpl_o``, ``peer_posted_o`` and ``posted_retire_o``
     - -517.8, -357.0 and -268.5, each from ``contained_i``
     - -298.0, +70.4 and +101.9, each from a buffer's flops
   * - Worst path to ``peer_posted_valid_o`` and ``peer_cpl_valid_o``
     - -21.1 and +22.4
     - +226.0 and +48.0
   * - ``peer_posted_ready_i`` and ``peer_cpl_ready_i`` to their first flop
     - +199.4 and +33.8
     - -82.2 and +69.8

Of the 400 worst endpoints before the change, every one starts at ``contained_i``, and 388 of
them are bits of ``peer_cpl_o``. After the change the flag's worst path has 426 ps more, and it
is no longer among the worst. In the whole block the flag starts at its flop in ``tcl_contain``
rather than 562.8 ps into the cycle, so by our estimate that path keeps a few hundred
picoseconds there, before wires.

The router still misses the period on its own, and its worst path between flops is 61 ps worse
than before the change, which we have not traced. That path now runs between the flops of a
posted buffer, from the verdict FIFO's read pointer through the head's verdict, the egress
request and its arbitration, the accept and the pop, into the read buffer's fetch and the count
of words left in the RAM (-499.0 ps). ``peer_posted_ready_i`` reaches the same fetch through the
accept (-82.2 ps behind its 562.8 ps input delay). Both are taken off in the next section.

Router worst paths
~~~~~~~~~~~~~~~~~~

With the containment flag off the long path, the router's worst paths had one shape. The head
of one source's buffer decides, through its egress request and arbitration, the pop of its own
buffer or of another source's, and the pop started the next RAM read in the same cycle. In the
unit run after the fence change the worst path is the posted one above. In the whole build (the
``make synth`` run before the fence change) the router's worst group had the same form on the
completion side. From the head beat of one source's completion buffer it ran about 45 gates
through the checks against the registered entry, the request and the completion arbiter of
the egress port into another source's count of words left in the RAM (-425 to -490 ps), and
into its read pointer, the RAM macro and the read table's owed counts (-175 to -181 ps).

Three changes take the pop and the slow head fields off these paths. The router does the same
at its ports, in the same cycles.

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

The unit run was repeated on the change with the same command as above, but ``NUM_CORES=2``,
followed by the flow's ``run`` target with ``report_timing.tcl`` and a script that calls
``find_timing_paths`` on the groups below. Yosys took 29 min 12 s and peaked at 4.8 GB, at a
load average of 12 to 20.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit run of ``tcl_p2p_router``
     - Before (RTL of commit ``fd7e41d``)
     - After
   * - Cells, flops and macros
     - 258,694, 29,161 and 120
     - 278,067, 34,533 and 120
   * - Worst setup slack and TNS at WC
     - -499.0 and -1,210,599.5 ps
     - -276.5 and -669,330.6 ps
   * - Worst path
     - ``gen_source[3].u_posted`` ``u_verdicts`` ``read_ptr_q`` to the same buffer's
       ``stored_q``
     - ``gen_source[1].u_np`` ``read_ptr_q`` to ``peer_np_o`` (the non-posted head through the
       read forwarding and the non-posted egress arbiter, at 1589.7 ps against the output's
       562.8 ps external delay)
   * - Worst register-to-register path
     - -499.0 (the worst path above)
     - -36.5 (``gen_reads[2].u_reads`` ``state_q`` to its ``owed_dws_q``, inside the read
       table), with 27 endpoints between flops below zero
   * - Worst path into a peer buffer
     - -499.0 (the worst path above)
     - +83.9 (``contained_i[0]`` to the verdict count of ``gen_source[0].u_cpl``), and +251.0
       from one source's registered lookup into another completion buffer's front entries
   * - Worst path from ``contained_i``
     - -223.2
     - -163.5 (to ``peer_np_o``)
   * - Worst path to ``peer_cpl_o``, ``peer_posted_o`` and ``posted_retire_o``
     - -298.0, +70.4 and +101.9
     - -148.7 (from ``look_remaining_q``), +154.2 and +246.0
   * - Worst path to ``peer_posted_valid_o`` and ``peer_cpl_valid_o``
     - +226.0 and +48.0
     - +323.4 and +160.7
   * - ``peer_posted_ready_i`` and ``peer_cpl_ready_i`` to their first flop
     - -82.2 and +69.8
     - at least +552.9 (its worst path, to ``posted_retire_o``) and +286.3 (to ``owed_dws_q``)

The flops added are the third body register and front entry of each of the eight buffers
(about 4,650 and 600 bits) and the stored payload bytes. No path into a peer buffer fails any
more. The 400 worst endpoints all end at ``peer_np_o``, whose RTL did not change and whose slack
the run before did not record. The worst path to ``peer_cpl_o`` runs from the registered lookup
through the checks and the completion arbiter's select. In the whole block these outputs enter the ordering queues' input slices, which take
them into a flop within 187 ps (see First run of the default build), so by our estimate the
worst of them keeps about 70 ps there before wires, where the unit run charges the SDC's
562.8 ps. The worst register-to-register path is inside the read table, from an entry's state
through the hand's select of that entry and the sum of what ended entries give back into the
owed counts (-36.5 ps). It is taken off in the next section. ``make synth`` of the whole build
has not been run on the change, so its completion group is judged from the unit run alone.

Read table owed counts
~~~~~~~~~~~~~~~~~~~~~~

Each peer read table keeps owed counts of DWs and completions to give back on
``peer_cpl_unused``. In every cycle they lose what is sent and gain what an ended entry, an
answer, the hand and a held grant give back, in one adder of four operands. In the unit run
above the worst path between flops ran from an entry's state into the owed DW count. By our
reading of the logic and of the gate netlist below, it passes the answer's priority encoder
over the failed entries, the compare of the answer's entry with the hand's (``hand_busy``) and
the hand's decision, and then the hand's share enters the adder. The answer's share takes the
same encoder and a 32-to-1 select of its entry's space, and its take comes from the completion
egress arbiter and ``peer_cpl_ready``.

The answer's and the hand's shares are now registered before the adder, as an ended entry's
share already was (DR-63). The entry states, the hand's select, the answer's pick and the
arbiter end at those registers, and the adder's operands come from flops apart from the held
grant, which is given back when the head read goes away or needs more. The space of an
answered or quarantined entry reaches the owed counts one cycle later. Only failed reads and a
contained requester port give back on these two paths, so no rate or order that the interface
specification states depends on that cycle. A forwarded completion's share and the held
grant's are as before.

The change was not timed, because the router's unit synthesis at the default sizes (about
250,000 cells) was too large for the shared machine at the time. We judged the path from the
netlist structure instead. The read table alone at the default sizes (4 ports, 32 entries), in
a wrapper that brings its ports out, went through Yosys to generic gates (``synth -flatten
-noabc``, then ``abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX``), once on the RTL of commit
``88dc718`` and once with the change, and the gates on the longest path between the named
points were counted.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Read table alone, gates on the longest path
     - Before
     - After
   * - Entry states to the owed counts
     - 61
     - no path
   * - Hand pointer, entry fields, ``answer_ready_i`` and ``update_valid_i`` to the owed counts
     - 44, 46, 41 and 38
     - no path
   * - Any flop to the owed counts
     - 61 (an entry's state)
     - 42 (the held grant's DWs, through the compare with the head read)
   * - An owed count to itself
     - 29
     - 29
   * - Any flop to the new share registers
     - none
     - 31 (the answer's completions, through its encoder and select)
   * - Cells and flops
     - 37,139 and 3,113
     - 37,301 and 3,151

These are counts of gates from an area mapping, not delays, so they only rank the paths. The
path that failed by 36.5 ps was 61 gates long, and the longest path left into the owed counts
is the held grant's at 42 (41 before), to which the router adds the few gates from its
non-posted FIFO's head to the head read's size. The router's unit run was not repeated.
``make synth`` of the default build on ``f05f029``, which has the change, has no failing path
into the owed counts, and its failing endpoints all start in the reassembly engines.

Commit into the ready FIFO
--------------------------

``make synth`` of the default build (1,904,526 cells, worst slack -720.9 ps) had a logic path
in every port's reassembly engine from the read-modify-write stage's ``extra_pending_q`` into
the ready FIFO's ``write_slot_q`` at -165.2 ps, with 17 endpoints at the FIFO's register-file
banks near -106 ps. About 450 ps of it was two unbuffered nets that placement will buffer. The
rest was logic in one cycle, in this order:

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
write slot plus one and plus two in advance, so the late spill count only selects. No stage was
added, so the latency from the final completion beat to the first R beat is unchanged. Its
test ``cpl_to_r_latency``, which ``make target-latency`` runs, measured 8 cycles on this RTL,
the requirement's limit.

We timed the engine alone at the default sizes, with ``TCL_UNIT=tcl_cpl_reasm`` and the
commands of the unit runs above and ``report_timing.tcl`` for the worst path of the unit, then
loaded ``1_synth.odb`` and asked for the worst path between the named points. The after run
also contains the barrier queue's release rule of the design review (Fairness of the posted
barrier). In a unit run every input has the SDC's 562.8 ps input delay, so the
paths that start at a flop are the ones that carry over to the whole build.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Path in the unit run
     - Before
     - After
     - End
   * - ``extra_pending_q`` to ``write_slot_q``
     - +69.5
     - +954.2
     - ``write_slot_q[3]``, after ``[7]``
   * - ``extra_pending_q`` to the ready FIFO banks
     - -101.0
     - +717.6
     - ``wmask_in[16]`` of bank 1
   * - Any flop to ``write_slot_q``
     - +69.5 (``extra_pending_q``)
     - +598.0 (``commit_tag_o``)
     - ``write_slot_q[3]``, after ``[7]``
   * - Any flop to the ready FIFO banks
     - -101.0 (``extra_pending_q``)
     - +361.5 (``commit_tag_o``)
     - ``wmask_in[16]`` of bank 1
   * - ``tag_state_i`` to the ready FIFO banks
     - -311.8
     - +9.2
     - ``wmask_in[16]`` of bank 1
   * - ``inbound_visible_seq_i`` to the ready FIFO banks
     - -46.3
     - -20.3
     - ``wmask_in[16]`` of bank 1
   * - Worst path of the unit (barrier queue write pointer, see below)
     - -535.2
     - -457.1
     - ``u_barrier.u_held`` write mask

The unit grew from 44,372 to 45,421 cells and from 6,026 to 6,028 flops. The before run used
the same commands on the RTL before the change. The path from ``inbound_visible_seq_i`` still
fails in the unit run only because of the input delay, and in the whole build that number comes
from a flop of the inbound engine. The worst path of the unit, and of the whole build at -720.9
ps, is the barrier queue's ``write_ptr_q[0]``, which drives 26 write-mask pins of its
register-file macro from an x1 flop through one unbuffered net. Placement buffers it, so the
queue was not restructured. ``make synth`` of the whole build on this RTL (``88dc718``) gives
the same group at -610.3 ps and no path from the read-modify-write stage among its 400 worst
endpoints.

The release from the barrier queue later got an input of its own at the per-ID order (DR-60),
so the ready FIFO takes a third push. Its valid comes from the queue's output register, the
visible number and the head flag of the released tag, and it is the last of the three pushes,
so the commit's hold still decides only its own push and the places of the pushes behind it.
The FIFO has four banks, so that three tags spilled in one cycle go to three banks. At the
default size a bank holds 64 tags of 8 bits, which the RAM wrapper keeps in flops (512 bits,
its limit for a table). No stage was added, and ``make target-latency`` measured 8 cycles on
this RTL. We ran the same unit synthesis on commits ``88dc718`` and ``703ac1b`` and asked for
the same paths. The before run gives the figures of the after column above.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Path in the unit run
     - Before
     - After
     - End after
   * - ``extra_pending_q`` to ``write_slot_q``
     - +954.2
     - +1102.1
     - ``write_slot_q[5]``
   * - ``extra_pending_q`` to the ready FIFO banks
     - +717.6
     - +863.0
     - a flop of bank 2
   * - Any flop to ``write_slot_q``
     - +598.0 (``commit_tag_o``)
     - +679.3 (the FIFO's front register)
     - ``write_slot_q[2]``
   * - Any flop to the ready FIFO banks
     - +361.5 (``commit_tag_o``)
     - +441.2 (the FIFO's front register)
     - a flop of bank 2
   * - ``tag_state_i`` to the ready FIFO banks
     - +9.2
     - +122.2
     - a flop of bank 2
   * - ``inbound_visible_seq_i`` to the ready FIFO banks
     - -20.3
     - +187.0
     - a flop of bank 3
   * - Barrier queue output register to the ready FIFO banks
     - +454.4
     - +553.3
     - a flop of bank 3
   * - Worst path of the unit (barrier queue write pointer)
     - -457.1
     - -535.2
     - the pointer's own flop

The banks gain slack mostly because their endpoints are now flops and no longer the write-mask
pins of a register-file macro. The unit grew from 45,421 to 56,192 cells and from 6,028 to 8,103
flops, most of it the four flop banks with their write decode and read muxes, and it has two
macros fewer (34). The worst path of the unit is still the barrier queue's write pointer through
the same unbuffered net of 26 write-mask pins, now into the pointer's own next state, and
placement buffers it. ``make synth`` of the whole build on this RTL (``f05f029``) gives the same
group at -536.5 ps, and it is the only group that fails there.

Write mask of the barrier queue
-------------------------------

The barrier queue of each reassembly engine is a ``tcl_fifo`` of 256 entries of 24 bits (tag
and stamp) in a ``tcl_ram_1r1w``. The wrapper keeps two entries in each row of one
``fakeregfile_128x64`` and writes one of them through the macro's bit mask. The mask of each half
of the row was decoded from bit 0 of the write address, which is the FIFO's write pointer. That
flop therefore drove the 24 mask pins of one half, and through one inverter the 24 of the other,
beside its own next state. Both nets had 26 loads of about 121 fF each, driven by x1 cells
before placement, and they took 2185 ps of the 2368 ps path into the pointer's own flop. This
was the only group that failed in ``make synth`` of the default build on ``f05f029``.

A register file that packs several words into a row now holds every write for one cycle, as the
old-data register files already did, and decodes the word's lane into a one-hot register as it
holds the write (DR-64). Each lane's mask pins are driven by that lane's flop through one
inverter, because the flops of the library have only an inverted output. The write pointer drives
only its own next state and the held address. A read of the held address takes the held word,
so every read returns what it returned before, in the same cycle, and the FIFO behaves as it did.
The word behind the bypass is now copied every cycle instead of on a hit, so the new compare
of the read address with the held address ends at a single flag flop. For the barrier queue the
change adds 60 flops (the held flag, address, word and two lanes, the bypass flag and its word).
An option to keep one word per row was not taken. It would have put the queue in two
``fakeregfile_128x64`` instead of one, in every port, and left the other packed RAMs as they
were.

The reassembly engine alone at the default sizes went through the flow's synthesis before the
change (commit ``83f42e9``) and after it, each in a folder of its own outside the repository,
with ``make -C <folder> -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/orfs/config.mk
TCL_UNIT=tcl_cpl_reasm TCL_PORTS=4 TCL_DATA_BITS=512 TCL_TAGS=256 TCL_BUFFER_KIB=64
TCL_AXI_ID_BITS=8 ABC_AREA=1 NUM_CORES=2 synth``. Then the flow's ``run`` target was called
with ``report_timing.tcl`` (``TCL_ODB=1_synth.odb TCL_SDC=1_synth.sdc``, as ``make synth`` calls
it) and with a script that calls ``find_timing_paths -from -to`` on the flops and macro pins
named below. Yosys took about one minute for each run.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Unit run of ``tcl_cpl_reasm``
     - Before
     - After
   * - Cells, flops and macros
     - 56,192, 8,103 and 34
     - 57,063, 8,368 and 34
   * - Worst setup slack and TNS at WC
     - -535.2 and -10,198.6 ps
     - +11.3 and 0 ps
   * - Worst path of the unit
     - the barrier queue's ``write_ptr_q[0]`` into its own next state
     - ``cfg_wr_done_ready_i`` to ``release_cells_o[7]``, from an input to an output
       (-126.2 ps before)
   * - Worst path from the barrier queue's write pointer
     - -535.2 (``write_ptr_q[0]`` into itself, fan-out 26 on the flop and 26 on its inverter)
     - +1529.4 (``write_ptr_q[0]`` into ``write_ptr_q[7]``, fan-out 2)
   * - Worst path to the barrier queue's write mask
     - -358.6 (from ``write_ptr_q[0]``)
     - +950.1 (from a lane flop, 24 pins on its inverter)
   * - Worst path between flops and macros
     - -535.2 (the pointer), then +101.3 (``u_sequencer`` ``cell_o`` into the bypass word of
       the cell links ``u_buffer.u_link``)
     - +390.9 (the ready FIFO's output register into its own banks, ``u_order.u_ready``)
   * - Read address to the new bypass flags of ``u_order.u_ids`` and ``u_next``
     - none
     - +429.4 and +475.5 from the ready FIFO's output register, +122.5 and +149.1 from
       ``tag_state_i``

The macros are the same in both runs (8 ``fakeram7_256x256``, 11 ``fakeregfile_128x64`` and
15 ``fakeregfile_32x46``). The path from an input to an output exists only in a unit run, where
it pays both port delays, and its slack moved with the mapping. The read address of the per-ID
chains now also passes the compare with the held address into the bypass flag. In this run that
costs about 148 ps against the macro's address pin. ``tag_state_i`` comes from the tag
tracker's state flops in the whole block, not 562.8 ps into the cycle.

Every other ``tcl_ram_1r1w`` of the default build that packs words into a register file row
had the same decode, and the table gives the worst path from a flop to its write mask before and
after the change. The tag tracker was timed in the unit run of ``tcl_ob_read`` and the inbound
engine's write FIFO in that of ``tcl_ib_engine``, with the same commands. With four or more
words in a row, each lane's mask comes from a decode gate that drives at most 16 pins, and the
address bits reach only those gates. Only the two-word rows of the barrier queue put an address
bit straight on the mask pins, so none of the others was close. The two old-data RAMs already
held their writes and decoded the mask from the held address.

.. list-table::
   :header-rows: 1
   :widths: 34 12 8 18 10 10 8

   * - RAM wrapper instance
     - Words x bits
     - Words a row
     - Macros (unchanged)
     - Before
     - After
     - Unit run
   * - ``u_cpl_reasm.u_barrier.u_held``
     - 256 x 24
     - 2
     - 1 ``fakeregfile_128x64``
     - -358.6
     - +950.1
     - ``tcl_cpl_reasm``
   * - ``u_cpl_reasm.u_buffer.u_poison``
     - 1024 x 1
     - 32
     - 1 ``fakeregfile_32x46``
     - +586.8
     - +1684.2
     - ``tcl_cpl_reasm``
   * - ``u_cpl_reasm.u_alloc.gen_bank[0..3].u_free``
     - 256 x 8
     - 4
     - 2 ``fakeregfile_32x46`` each
     - +1167.4
     - +1219.8
     - ``tcl_cpl_reasm``
   * - ``u_cpl_reasm.u_order.u_ids``
     - 256 x 8
     - 4
     - 2 ``fakeregfile_32x46``
     - from an input only
     - +1206.5
     - ``tcl_cpl_reasm``
   * - ``u_cpl_reasm.u_order.u_next``
     - 256 x 8
     - 4
     - 2 ``fakeregfile_32x46``
     - +825.7
     - +1206.5
     - ``tcl_cpl_reasm``
   * - ``u_cpl_reasm.u_order.u_tails`` (old data)
     - 256 x 8
     - 4
     - 2 ``fakeregfile_32x46``
     - +1181.5
     - +1205.9
     - ``tcl_cpl_reasm``
   * - ``u_cpl_reasm.u_buffer.u_link`` (old data)
     - 1024 x 10
     - 4
     - 2 ``fakeregfile_128x64``
     - +1049.4
     - +1080.3
     - ``tcl_cpl_reasm``
   * - ``u_tag_tracker.u_short_list.gen_bank[0..1].u_bank``
     - 128 x 8
     - 4
     - 1 ``fakeregfile_32x46`` each
     - +1324.6
     - +1464.6
     - ``tcl_ob_read``
   * - ``u_tag_tracker.u_timer_wheel.u_deadline_table``
     - 256 x 16
     - 4
     - 1 ``fakeregfile_64x64``
     - +966.7
     - +1219.7
     - ``tcl_ob_read``
   * - ``u_ib_engine.u_write_fifo``
     - 512 x 16
     - 4
     - 1 ``fakeregfile_128x64``
     - +1167.5
     - +1219.7
     - ``tcl_ib_engine``

In the two other unit runs the cells, flops and macros went from 18,385, 2,147 and 7 to 18,678,
2,251 and 7 (``tcl_ob_read``) and from 28,187, 3,747 and 34 to 27,743, 3,794 and 34
(``tcl_ib_engine``). Their worst setup slack at WC went from +360.1 to +360.1 ps and from +541.4
to +533.3 ps, on paths that do not touch these RAMs. ``make synth`` of the whole build has not
been run on the change, so the figures of the Results section above are still those of
``f05f029``.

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
       successor now comes from a RAM read in the cycle before its tag
       reaches the ready FIFO output, and the ready FIFO writes banks
       behind a front register instead of a 256-entry flop array. Its slack
       on the current RTL is under Paths followed by name
       (``ready_fifo_pick``).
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
     - Min build, ``759eed9`` (``make gate``)
   * - Netlist
     - The one in the synthesis results above (353,193 cells, 131 macros)
   * - ``smoke``
     - Passed, 1,417 ns of simulated time
   * - Control outputs after reset
     - All 0 or 1 at the first clock edge and after it settled
   * - Run time on the loaded machine
     - 1 h 13 min in all: 43 min of synthesis and timing reports, 6 min of Icarus compile and
       24 min of simulation

What was not run
----------------

Placement, clock tree synthesis, routing and the flow's repair steps were not run on the
builds above, so there is no wire delay, no clock skew and no hold repair in these figures,
and hold was not reported for either build. The RAM list above comes from the generic
synthesis of ``make synth-size``, and the flow's netlist of the default build has 692 macros
against the 648 of that list, because its router had grown since. Builds with more than 256
tags were not synthesized. Nothing in the RTL was refused by the flow. slang read every file and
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
     - 250,174 (120), commit ``759eed9``
     - smallest

The cell counts come from the flow's synthesis report (``synth_stat.txt``) of each unit at the
default sizes. The host front end's synthesis at the default sizes was stopped in ABC after
35 minutes, so it is set to the smallest sizes without a count. The router's count comes from
the cell count of ``report_timing.tcl`` after its unit synthesis (see Router posted drop). Both
carry the 512-bit paths of all four ports, more than the ordering queues carry for one. The credit manager, admission control, the inbound completer and the reset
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

The tops are read by slang in the flow, and ``make lint`` checks each of them with ``slang
-Werror`` (``lint-units``). Verilator 5.052 does not accept a type parameter taken from a class
(it reports dotted expressions in parameters), so the tops have no Verilator lint. A unit port
that a top lacks stops its layout at the flow's first step, which is how the read engine's top
fell behind the tracker's new answer port once.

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

The table gives the units laid out on the current RTL. Each row comes from ``make pnr
UNIT=<unit>`` with the settings in the repository, on a machine of 8 cores and 24 GB that was
shared with a synthesis of the whole block and other jobs (load average 8 to 20). The message
unit ran on the RTL of commit ``759eed9`` with four threads (the default ``PNR_CORES``), the
error log on that of ``88dc718`` and the read engine on that of ``f05f029`` with three
(``PNR_CORES=3``), and the DMA master on that of
``da829cd``. The files that the message unit and the error log read have not changed since.
The read engine's tag tracker has changed since ``f05f029`` (DR-62 and DR-69), so its row
stands for that commit only, and its layout on the newer RTL is described below.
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
     - ``f05f029``
     - 19,392 (7 macros)
     - 0
     - 0
     - 0 and 0 at both
     - +73.5
     - +39.2 and +5.9
     - 98 min
     - 8.1 GB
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

The time is the sum of the step logs' elapsed times, so it counts the finished layout only.

The message unit's worst setup path runs from the kind of an offered message (``msg_i``)
through the INTx decode, the arbiter's request and its grant to ``event_ready_o``, with no flop
on the way (ten gates and three buffers). It gets what the two port delays leave of the period,
about 620 ps behind a clock tree of 127 ps, and uses 592 ps of it. In the whole block this is a path from a port's flops through the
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
The layout above ran on the RTL before this change and has not been run again.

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
   * - ``3f7c2fe``
     - 27,974 (12)
     - 5,198
     - +502.8 ps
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
engine therefore has no final report. These are its two attempts, and its best figure is the
setup slack after global routing.

DR-70 gave the write engine a copy of the front end's next AW head, and the ready now compares
that copy with the free rows and slots. We took the unit's timing again on ``3f7c2fe`` in the
same way, with the flow's synthesis at the smallest sizes (38 seconds of Yosys) and OpenSTA. The
search from every input to every output still finds no path. The same search from the inputs
to the flops and from the flops to the outputs finds paths, so an empty answer is not a
mistake in the query. The ready's worst path starts at ``resp_slots_q`` and has 922.2 ps to
spare, and ``wr_next_i`` reaches the copy with 1237.0 ps to spare. The worst path of the
unit still runs from the reader's ``started_q`` into ``free_rows_q`` (+502.8 ps). It does not
pass the copy or its compare, and we have not looked further into why it lost 70.6 ps against
``4546890``. The unit has not been laid out on this RTL.

Read engine and units not laid out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read engine with its tag tracker (``make pnr UNIT=ob_read PNR_CORES=3``, default sizes, 16,636
cells after synthesis) was laid out on the RTL of ``f05f029``. Its clock tree synthesis left
88 outputs (``issue_o``) at up to -21.8 ps of setup at WC on placement parasitics, as in an
earlier run. The path starts at the tag tracker's outstanding count, compares it with the limit
(``outstanding_q < limit_q`` in ``free_valid_o`` of ``tcl_tag_tracker``) through a chain of
majority cells, and runs through the read engine's issue decision to the pins, behind a clock
tree 314 ps deep. The repair after global routing met setup on the estimate (+16.3 ps worst).
The detailed router went from 4,814 violations after its first iteration to none, at up to
8.1 GB, and the extracted layout passes (see the table of results).

The read engine's layout on commit ``2367077``, which has the tracker's answer port (DR-62)
but not the timer wheel of DR-69, stopped in clock tree synthesis. Detailed placement found a
site for every one of its 19,454 cells but one, a dummy load that clock tree synthesis adds to
balance a branch (``clkload2``), and the flow stops on any cell it cannot place. The first call
on that RTL stopped at the flow's first step, because the unit's layout top lacked the
tracker's new port. ``make lint`` now reads every layout top with slang, so a top that falls
behind its unit fails there.

The inbound engine (``make pnr UNIT=ib_engine PNR_CORES=3``, default sizes) was laid out twice
on RTL whose logic for it is that of the current tree. The first run, on ``83f42e9`` at 30%
utilization, stopped in clock tree synthesis. Setup repair had reached +2.1 ps at WC on
``read_valid_o`` (-77.4 ps before it), and hold repair found 1,845 failing endpoints and added
6,497 buffers, of which detailed placement could not place 118 (see Flow settings). The
second run, on ``d9fb7b2`` at 20%, passed clock tree synthesis with 9,183 hold buffers, all
placed. After global routing the repair left four endpoints failing setup at WC on the
estimate, worst -64.4 ps on ``read_valid_o``, an output whose path pays the clock tree's
insertion delay against an output delay counted from the ideal edge, and the larger die adds
wire to it. Its incremental global route then ran for more than an hour. These are its two
attempts, and its best figure is the +2.1 ps at WC after clock tree synthesis, before any
wire.

The registers (``make pnr UNIT=regs PNR_CORES=3``, default sizes, 46,421 instances in the
router) were laid out once, on ``83f42e9``, whose logic for them is that of the current tree.
Placement, clock tree synthesis and global routing passed, and the kernel stopped the detailed
router for lack of memory at 13.6 GB, in its first iteration (80% through, 5,720 violations
counted so far). A synthesis of the whole block, the inbound engine's layout and several
simulations shared the machine. The router's memory grows with the work done in its first
iteration (1.5 GB at its start, 5.0 GB at 10%, 9.3 GB at 20% with no violation counted, 11.5
GB at 60%), so the registers need a machine with more memory or a router run alone.

The reassembly engine, the ordering queues, the host front end and the peer router have not
been laid out on the current RTL. The machine had memory for one detailed router at a time
beside the CI run and the synthesis of the whole block, and the reassembly engine, the
ordering queues and the peer router each synthesize to more cells than the registers at their
layout sizes (the host front end has no count).
