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
       (``p1_d512_t256_b64_i8`` for one port at default sizes).
   * - ``syn/orfs/constraint.sdc``
     - Clock and port delays
   * - ``syn/orfs/pre_floorplan.tcl``
     - Turns off recovery and removal checks for the floorplan step
   * - ``syn/orfs/report_timing.tcl``
     - Cell and macro counts, WNS and TNS, the 400 worst endpoints and the
       20 worst paths at WC
   * - ``syn/orfs/orfs.mk``
     - The ``synth`` target

The configuration uses the slang frontend, ``SYNTH_ARGS = -noabc`` and an
empty ``ADDER_MAP_FILE``. The flow still maps gates with ABC after the
generic synthesis. Both corners are loaded (``CORNERS = WC BC``), each with
the macros' Liberty files added to its cell libraries. The flow's slang
frontend treats every cell named in ``ADDITIONAL_LIBS`` as a black box, so
the macro names in ``tcl_sram_macro`` and ``tcl_regfile_macro`` bind to the
Liberty views.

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

``make synth`` synthesizes one build with the flow and prints its cell count,
macro count, worst slack and TNS. It runs outside CI. The default is the
default build (four ports), and a smaller build is picked on the command line,
for example ``make synth TCL_PORTS=1``. It needs ``FLOW_HOME`` and works in
``build/orfs``.

The results below were produced step by step, from the repository root::

    make -C build/orfs -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/orfs/config.mk \
        NUM_CORES=2 TCL_TAGS=256 TCL_BUFFER_KIB=64 TCL_AXI_ID_BITS=8 synth
    make -C build/orfs -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/orfs/config.mk \
        NUM_CORES=2 TCL_TAGS=256 TCL_BUFFER_KIB=64 TCL_AXI_ID_BITS=8 \
        results/asap7/tcl_rc_syn/p1_d512_t256_b64_i8/2_1_floorplan.odb
    make -C build/orfs -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/orfs/config.mk \
        NUM_CORES=2 TCL_TAGS=256 TCL_BUFFER_KIB=64 TCL_AXI_ID_BITS=8 run \
        RUN_SCRIPT=$PWD/syn/orfs/report_timing.tcl RUN_LOG_NAME_STEM=tcl_timing_floorplan \
        TCL_ODB=2_1_floorplan.odb TCL_SDC=1_synth.sdc

The small build uses the defaults of ``config.mk`` (one port, 512 bits,
32 tags, 8 KiB, 4-bit IDs) and flow variant ``p1_d512_t32_b8_i4``.

Results
-------

Both builds in the table have one port and 512-bit data. They were taken on
an earlier state of the RTL, before the tables indexed by tag and ID moved into
RAMs (see below), so they must be taken again on the final RTL. The times were
taken on a shared machine with two cores given to the flow.

Two later runs have no figure yet. The four-port default build
(``make synth``), on the RTL before the RAM changes and the router, was stopped
still in ABC mapping 3 hours 32 minutes after it started, 3 hours 7 minutes of
it in ABC, with about 1.5 GB of memory in ABC.
The one-port build at the default sizes, with the deadline table, tag free
lists, ID chain tails and successors, cell free FIFOs and poison flags in RAMs
but the ready FIFO and chain owners still in flops, was run as::

    make synth TCL_PORTS=1 ORFS_CORES=2 ORFS_BUILD=$PWD/build/orfs

and was still in ABC mapping 1 hour 49 minutes after it started, 1 hour 32
minutes of it in ABC. ABC got about half a core under the load of the machine.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Result
     - 32 tags, 8 KiB, 4-bit IDs
     - 256 tags, 64 KiB, 8-bit IDs
   * - Cells after synthesis, macros included
     - 105,732
     - 240,273
   * - Cells after floorplan, tie cells added
     - 109,734 and 32 macros
     - 249,937 and 20 macros
   * - Flops
     - 18,098
     - 37,820
   * - Macros
     - 32 fakeram7_128x64 (cell buffer)
     - 8 fakeram7_256x256 (cell buffer), 12 fakeregfile_128x64 (cell links,
       per-tag list table of ``tcl_reasm_rmw``, sequencer records, issue
       table)
   * - Synthesis time
     - 6 min
     - 63 min (47 min of CPU)
   * - Floorplan time (``2_1_floorplan``)
     - 14 min
     - 14 min
   * - Worst slack at WC after floorplan
     - +210.7
     - +269.9
   * - WNS and TNS at WC after floorplan
     - 0 and 0
     - 0 and 0

No path misses 1876 ps in either build. The floorplan's timing repair found
no setup violation and left the netlist unchanged apart from tie cells.
These figures carry no wire delay, because nothing is placed yet, and ABC has
already buffered the large fanouts. The slack that remains is what placement
and routing can spend on wires.

Size of the build
-----------------

The flow flattens the design before ABC maps it, so ABC sees every port at once and its run
time grows with the whole block. Four ports at the default sizes are about four times the
one-port build plus the host front end. Most of a port is data path (the 512-bit realigners,
skid buffers and FIFO read buffers), but the largest single items were tables indexed by tag or
by AXI ID that sat in flops, each with a write decoder and a 256-way read mux per read port.
These tables are the ones worth moving, because a small register file macro replaces all
three.

We moved the following into RAM wrappers. A ``tcl_ram_1r1w`` above 512 bits now goes to the
register file macros, which takes the timer wheel's deadline table, the tag free list banks and
the ID chain tails out of flops. The reassembly engine keeps its cell free FIFOs, its poison
flags, and the successor and owning ID of each chained tag in RAMs. Its ready FIFO keeps the two
oldest tags in a front register and the rest in two RAM banks, so a tag still leaves one cycle
after its push, and ``make target-latency`` still measures 8 cycles. The per-tag ID compare of
the chains became an open flag per AXI ID.

Two groups of flop tables remain. The host front end keeps a count and a target per 8-bit ID in
``tcl_id_target`` (once for reads and once for writes) and a held count and chain tail per ID in
``tcl_ar_queue``. Each table has up to four reads per cycle, which a 1R1W macro cannot serve,
but they exist once per block and do not grow with the port count. The tag tracker keeps the
three-bit state of every tag in flops, because five owners write it and the reassembly engine
and timer wheel read any entry of it in any cycle.

Paths with the least margin
---------------------------

The table groups the 20,000 worst endpoints of the default-size port by start
and end module, in order of slack. They were taken from the synthesized
netlist, which has the same slacks as the floorplan. The first two groups hold the 20 worst paths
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
       (a ready flop set from the completion FIFO's count), and not yet
       synthesized again.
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
       flop array. This path has not been timed again.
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

Placement, clock tree synthesis, global and detailed routing and the flow's
repair steps after the floorplan were not run, so there is no wire delay, no
clock skew and no hold repair in these figures. Macro placement, tap cells and
the power grid (the later floorplan steps) were not run either. The four-port
default build did not finish synthesis, and builds with 256-bit data or more
than 256 tags were not synthesized. Nothing in the RTL was refused by the flow. slang read
every file and Yosys reported no problem in its check.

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
Liberty files, a macro halo of 2 um and a placement density of 0.55) with one change. A unit
has many pins for its size (the error log has 2,320 for its 12,394 cells), so its core
utilization is 30% rather than 40% to give the pins more edge. Timing repair runs with the flow's defaults, with no slack margins,
and the final report times the routed layout with parasitics extracted by OpenRCX.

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

Only the message unit has reached the end of the flow so far. Its run was made with the
flow's ``finish`` target, before ``make pnr`` wrapped it, and its final report was made again
by ``make pnr UNIT=msg_unit``. Two settings have since changed. It ran at a core
utilization of 40% and with a minimum input delay of 100 ps from the ideal clock edge (its run
with 0 had stopped in clock tree synthesis, as described above).
``syn/orfs/pnr_report.py`` read its reports and printed:

.. code-block:: text

   variant                           cells  macros  unrouted  DRC  WC WNS  WC TNS  WC setup  WC hold  BC WNS  BC TNS  BC setup  BC hold    time  result
   tcl_msg_unit_p4_d512_t256_b64_i8   3373       0         0    0     0.0     0.0     103.3      5.6     0.0     0.0     456.4     44.2  49 min    pass

Slacks are in picoseconds. The time is the sum of the step logs' elapsed times, with
``NUM_CORES=4`` on a shared machine whose load average was 18 to 26 when checked, so
the router got about one core. The cell count leaves out fillers and tap cells.

With the settings in the repository, ``make pnr UNIT=msg_unit`` (run at the same time as the
error log) routed the message unit with no DRC violation but missed hold by a few picoseconds
at both corners:

.. code-block:: text

   variant                           cells  macros  unrouted  DRC  WC WNS  WC TNS  WC setup  WC hold  BC WNS  BC TNS  BC setup  BC hold    time  result
   tcl_msg_unit_p4_d512_t256_b64_i8   3396       0         0    0     0.0     0.0      45.7     -2.0     0.0     0.0     419.1     -1.3  43 min    fail

The hold repair after global routing found nothing to fix on its parasitic estimate, and the
extracted parasitics of the final report differ by those few picoseconds. A hold slack margin
(``HOLD_SLACK_MARGIN``) of about 10 ps is the next thing to try. It was not run. The error log
had not finished when the runs were stopped. It had
passed clock tree synthesis and was in detailed routing. Its tree has 2,302 sinks and is three
or four buffers deep, and counted from the one flop, 1,305 endpoints still failed hold by up to
42 ps at first (a zero delay from the other flop's clock leaves out its clock-to-Q and the skew
between the two). The flow's hold repair fixed them with 2,568 buffers (8.7% of the area), and
one output path (``reg_resp_o[7]``) was 0.1 ps short of setup at WC, left to the repair after
global routing. The error log's first run, with the 100 ps input delay, stopped in
clock tree synthesis as described above. The other ten units were not run, and no unit has
been synthesized at the smallest sizes.
