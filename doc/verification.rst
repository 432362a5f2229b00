============
Verification
============

Tincal-RC is verified against one transaction-level reference model of the whole block,
written from the interface specification by engineers who do not read the RTL. The model
predicts every AXI response, TLP, interrupt record and register value. Where the model and the
RTL disagree, the specification decides which one is fixed. Expected values always come from
the model or from an independent implementation (cocotbext-pcie's TLP encoder and decoder,
cocotbext-axi's AXI models), never from the design.

Environment
===========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Content
   * - Simulator
     - Verilator 5.052 with assertions on, ``--x-assign unique``, ``--x-initial unique`` and
       random initial state from the seed (``+verilator+rand+reset+2``)
   * - Test framework
     - cocotb 2.1 under pytest, one Verilator build per configuration and fixed seeds, with the
       package versions pinned in ``dv/requirements.txt``
   * - Reference model (``dv/model``)
     - Front end decode, piece cutting, tag and completion checks, per-ID order, timeouts and
       register state, in Python
   * - Host and memory
     - cocotbext-axi AXI master on the host slave and AXI RAM on the DMA master, with random
       ready and valid throttling
   * - Link adapter (``dv/env``)
     - Turns the TLP stream and header sideband into cocotbext-pcie ``Tlp`` objects and back,
       runs the credit exchange and link up
   * - Devices
     - cocotbext-pcie endpoint models behind the adapter for configuration space and memory,
       and a device model of our own that adds latency, RCB splitting, random tag order and
       faults (wrong Byte Count or Lower Address, short or mid-RCB completions, UR, CA, CRS,
       poisoned data, late and missing completions)
   * - Scoreboard
     - Compares every R beat, TLP and register read with the model and checks the three
       invariants below

The scoreboard checks these invariants in every top-level test:

#. Every host request gets exactly one response, with ``len+1`` beats and one RLAST.
#. Each tag delivers exactly its requested bytes, in address order.
#. At idle every port's free cell gauge is back at the full count, reserved cells and
   outstanding tags are zero, and no TLP has passed another against the ordering table.

Each test also runs with the assertions inside the RTL enabled, and an assertion failure fails
the test.

Unit testbenches
================

Only the hardest units get a testbench of their own. Each one drives the unit's ports from a
small Python model of its neighbours and checks against an independent model of the unit. The
tests live in ``dv/unit`` and ``dv/common``.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Unit (folder)
     - Tests
     - Status
   * - Completion reassembly engine (``dv/unit/reasm``)
     - ``random_many_ids``, ``random_one_id``, ``same_cycle_commit_and_promotion``,
       ``back_to_back_one_tag``, ``expiry_every_cycle``, ``check_failures``,
       ``check_failures_all_ones``, ``latency``, ``reset_in_traffic``, ``contained_and_flush``,
       ``posted_barrier``, ``issue_meets_pick``, ``malformed_after_sop``,
       ``malformed_after_sop_all_ones``, ``expiry_before_first_completion``,
       ``free_fifo_refill``, on the 512-bit build, and ``random_many_ids``, ``latency``,
       ``expiry_every_cycle`` and ``malformed_after_sop`` also on the 256-bit build
     - written
   * - Tag tracker and admission (``dv/unit/tracker``)
     - ``all_owners_every_cycle``, ``mass_expiry_under_full_rate``, ``quarantine_and_reuse``,
       ``limit_and_ten_bit_tags``, ``reset_in_traffic``, ``admission_random``
     - written
   * - Outbound read engine (``dv/unit/link``)
     - ``random_reads``, ``directed_reads``, ``throughput``, ``reset_in_traffic``
     - written
   * - Receive parser (``dv/unit/link``)
     - ``random_tlps``, ``random_tlps_wide``, ``back_to_back``, ``reset_in_traffic``, with
       completions, requests, messages, poisoned and malformed TLPs sorted into their paths
     - written
   * - Inbound engine, completer and DMA master (``dv/unit/inbound``)
     - ``reads_every_size`` (every size class and alignment, MPS 128 to 512, checked for RCB 64
       and 128), ``writes_and_reads`` (byte enables, zero-length reads and writes, reads after
       writes), ``messages_in_posted_order``, ``unsupported_and_malformed``, ``axi_errors``,
       ``axi_decerr``, ``containment_with_dma_in_flight``, ``reset_in_traffic``,
       ``throughput_512``, ``throughput_4096``, ``throughput_4096_mps128``, ``dma_weights``,
       ``posted_pass_blocked_reads`` on the 512-bit build, and
       ``reads_every_size``, ``writes_and_reads``, ``axi_errors`` and ``throughput_4096`` on the
       256-bit build. Two ports share the DMA master, host memory is cocotbext-axi's
       ``AxiRam`` with random pauses on all five channels, and a model of the completion queue
       grants reservations and checks that none is exceeded or left over
     - written
   * - Credit manager (``dv/unit/link``)
     - ``credits_wrap``, ``infinite_and_link_down``, ``receive_overflow``, ``reset_in_traffic``
     - written
   * - NP queue and transmit arbiter (``dv/unit/link``)
     - ``credits_withheld``, ``posted_barrier``, ``random_traffic``, ``reset_in_traffic``
     - written
   * - Host front end and registers (``dv/unit/host``)
     - ``test_decode``, ``test_local_beats``, ``test_per_id_rule``, ``test_merge_round_robin``,
       ``test_merge_urgent``, ``test_random_traffic``, ``test_registers``
     - written
   * - Common blocks (``dv/common``)
     - FIFO, skid buffer, RAM wrappers, realigner, arbiters, counters and reset synchronizer, as
       the common blocks document lists
     - written

Top-level tests
===============

Top-level tests run on ``tcl_rc_top`` with the model, the adapter and the devices, one seed
each. Directed tests come first, then random traffic, each with backpressure on R, on the TLP
streams and on credits. Tests marked slow (those on the largest builds) are left out of
``make test``. The build column names the configuration (default is 4
ports, 512 bits, 256 tags, 64 KiB and 8 ID bits, small is 1 port, 256 bits, 32 tags, 8 KiB and 4
ID bits, large is 8 ports, 512 bits, 1024 tags, 256 KiB and 12 ID bits).

.. list-table::
   :header-rows: 1
   :widths: 30 45 10 15

   * - Test (``dv/top``)
     - Covers
     - Build
     - Status
   * - ``smoke``
     - A few reads end to end
     - small, one-port, large
     - written, one-port expected to fail
   * - ``smoke_ten_bit_tags``
     - Enough reads outstanding on one port to use tags above 255
     - large
     - written
   * - ``read_basic``
     - One port, INCR reads of 1 to 256 beats, every size, aligned
     - default
     - written
   * - ``read_pieces``
     - MRRS 128 to 4096, 4 KB crossings, WRAP in one and two pieces, FIXED, narrow and
       unaligned beats
     - default
     - written
   * - ``read_random``
     - Random reads on every port and many IDs, random completion split and order
     - default
     - written
   * - ``decode``
     - Windows, ECAM bus ranges, overlap priority, DECERR and SLVERR from the local responder
     - default
     - written
   * - ``same_id_ports``
     - One ID to two ports and the local responder, R order and the AR stall
     - default
     - written
   * - ``flush_read``
     - Zero-length reads, Byte Count 1, Lower Address of the DW address
     - default
     - written
   * - ``reset_traffic``
     - Reset in mid-traffic, then an access in the first cycle after reset
     - default
     - written
   * - ``hol_blocked_port``
     - One port never answers while reads of other IDs go to other ports
     - default
     - expected to fail (DR-19)
   * - ``cfg_read_offsets``
     - ECAM reads of 1, 2 and 4 bytes at offsets 0x00, 0x02, 0x10 and 0x3E, Type 0 and Type 1
     - default
     - written
   * - ``cfg_read_completer_id``
     - Completions with a completer ID of bus 0 device 0, and UR from a switch's own ID
     - default
     - written
   * - ``cfg_read_ur_crs``
     - UR returns all-ones with OKAY, CA, and CRS with software visibility on and off
     - default
     - written, needs CRS visibility
   * - ``cfg_endpoint``
     - A cocotbext-pcie endpoint behind the adapter answers configuration and memory reads
     - default
     - written
   * - ``cpl_errors``
     - Each completion check failing, UR, CA, poisoned beats, unexpected and malformed
       completions, both error response modes
     - default
     - written
   * - ``timeout_window``
     - Timeout between T-1 and T+1 ticks, prescaler clamp, late completion dropped
     - default
     - written
   * - ``timeout_burst_under_load``
     - 128 tags expiring in one tick under full-rate completion traffic
     - default
     - written
   * - ``ur_flood_32_tags``
     - More UR reads than tags with a long timeout
     - small
     - written
   * - ``stale_tag_reuse``
     - A completion held past its timeout, and the reuse of its tag after quarantine
     - small
     - written
   * - ``early_fail_late_completion``
     - A split read failed by a bad Byte Count on its first completion, and its second
       completion, sent a timeout period after the failure, dropped as unexpected because the
       quarantine runs from the original deadline
     - default
     - written
   * - ``cpl_to_r_latency``
     - Cycles from the final completion beat to the first R beat
     - default
     - written
   * - ``registers``
     - Reset values, access types, PSLVERR, counters and gauges
     - default
     - written
   * - ``r_busy_many_ids_one_port``, ``r_busy_many_ids_all_ports``,
       ``r_busy_one_id_one_port``, ``r_busy_one_id_all_ports``
     - R-busy target with many IDs and with one ID
     - default
     - written
   * - ``mrrs_throughput_512``, ``mrrs_throughput_4096``
     - Link throughput at 2 us device latency with MRRS 512 and 4096
     - default
     - written

The tests below cover features of the first release that are not built yet.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Covers
     - Status
   * - ``cfg_write_offsets``, ``cfg_write_then_mem_write``
     - Configuration writes, B order for one ID across ECAM and memory
     - planned
   * - ``write_sparse_then_read``, ``read_before_write_data``
     - Write splitting at MPS and strobe holes, early B, read ordering, no wait for W
     - planned
   * - ``inbound_dma``
     - Device reads and writes at the top level, completer-side splitting cross-checked with
       cocotbext-pcie's root complex (the unit bench checks them against its own model)
     - planned
   * - ``intx_after_dma_write``, ``msi_after_dma_write``
     - Message and interrupt records after their posted barrier at the interrupt-record output
       (the unit bench covers the records at the port, ``messages_in_posted_order``)
     - planned
   * - ``peer_read_reserve``, ``peer_read_target_dies``, ``peer_write_then_host_read``
     - Peer-to-peer forwarding, reservation, timeout and ordering
     - planned
   * - ``contain_mid_write_burst``, ``contain_read_at_barrier``, ``contain_dma_release``,
       ``contain_answer_time``, ``contain_release_first_cycle``
     - Containment, answers within the timeout plus 64 cycles, release and the first access
       after it
     - planned
   * - ``cfg_crs_retry``
     - CRS visibility, re-issue delay and limit
     - planned

Targets
=======

The targets are stated in the interface specification (sections R data and order, Timeouts and
Containment). Each is measured from cycle stamps on the block's ports, and the result is printed
beside its target.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Target
     - Measured by
     - Test
   * - R busy
     - Busy R cycles over the cycles from the first to the last R beat
     - ``r_busy_many_ids_one_port``, ``r_busy_many_ids_all_ports``, ``r_busy_one_id_one_port``,
       ``r_busy_one_id_all_ports``
   * - Completion-to-R latency
     - Receive handshake of the final completion beat to the first R handshake of the piece
     - ``cpl_to_r_latency``
   * - Timeout accuracy
     - Issue of the MRd to the error answer on R
     - ``timeout_window``, ``timeout_burst_under_load``
   * - Containment answer time
     - Trigger to each answer
     - ``contain_answer_time`` (planned)

Make targets
============

Lint and elaboration run on the common blocks and on three shipped builds of the top level:
default (4 ports, 512 bits, 256 tags, 64 KiB, 8 ID bits), min (1 port, 256 bits, 32 tags,
8 KiB, 4 ID bits) and max (8 ports, 512 bits, 1024 tags, 256 KiB, 12 ID bits).

.. list-table::
   :header-rows: 1
   :widths: 15 60 25

   * - Target
     - What it runs
     - Where
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the common blocks and each shipped build, every waiver
       with its reason
     - CI
   * - ``make elab``
     - Yosys reads the same designs and reports no unintended latch, combinational loop,
       undriven or multiply driven net
     - CI
   * - ``make test``
     - pytest over ``dv``, every unit and top-level test not marked slow, on fixed seeds
     - CI
   * - ``pytest dv -m slow``
     - The tests on the largest builds, whose compiles take longest
     - By hand, not yet in a make target
   * - ``make model``
     - The Murphi models with rumur
     - Outside CI
   * - ``make coverage``
     - The test suite with line, branch and user coverage, against the limits below
     - CI, once every unit runs at the top level
   * - ``make formal``
     - SymbiYosys proofs at small sizes
     - CI, once every unit runs at the top level
   * - ``make mutants``
     - 30 one-line faults, each against the tests that should catch it
     - CI, per unit as its tests pass
   * - ``make synth``, ``make pnr``
     - Synthesis and timing of the full design, and the OpenROAD flow on ASAP7 at 533 MHz
     - Release

CI aims at ten minutes for lint, test and elab, and at half an hour once coverage, formal and
mutants join. A target that cannot run fails.

Coverage
========

``make coverage`` requires 90% of the RTL's lines and branches, with every exclusion listed
beside its reason, and every cover point below hit at least once. Cover points are concurrent
SVA cover properties in the RTL and in the testbench tops, and their counts are read from the
Verilator coverage data file.

#. Each completion check failing (unexpected tag, TC, status, Byte Count, Lower Address,
   payload, RCB, EP)
#. Each tag state transition of the tag states table, including QUARANTINED to FREE
#. RCB 64 and RCB 128, with completions ending on and off the boundary
#. MRRS 128, 256, 512, 1024, 2048 and 4096
#. Tags above 255 in use with 10-bit tags enabled
#. WRAP split in two pieces and WRAP in one piece
#. FIXED bursts of several beats
#. Narrow beats and an unaligned start address
#. Flush reads
#. Configuration reads, Type 0 and Type 1
#. A commit and a promotion of the same tag in one cycle
#. An event (expiry or flush) taking the slot ahead of a received completion
#. A cell read yielding to a bank conflict
#. A free FIFO refilled after its fill counter is spent
#. Backpressure on R, on the transmit stream, on credits, on the tag pool and on admission
#. MRd64 and MRd32 headers
#. A configuration read waiting behind another on the same port
#. The per-ID target rule holding AR

Formal
======

``make formal`` proves, with SymbiYosys at small sizes (32 tags, 8 KiB of cells, two AXI IDs),
the properties that simulation misses most easily. Every property is also written as
concurrent SVA and runs in Verilator, and a bounded proof states its depth.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Statement
   * - Cell ownership
     - Every cell is in exactly one place, which is a free FIFO, the fill counter's unused
       range or one tag's list
   * - Tag ownership
     - Every tag is in exactly one state, and a free tag is in exactly one free list once
   * - Nothing lost or duplicated
     - Every issued tag produces exactly one answer on R with its number of beats
   * - Reservation
     - Reserved cells never exceed the buffer and never go negative
   * - Per-ID order
     - Tags of one ID leave the sequencer in issue order
   * - Progress
     - A complete tag at the head of its ID reaches R within a stated bound while R is ready

Mutants
=======

``make mutants`` applies 30 one-line faults, drawn once with ``shuf`` from lines across the
units, half of them in control logic. The script ``dv/mutants/draw_mutants.py`` draws the
lines from a fixed seed and gives each one a fault from a fixed list of operators: swap ``==``
and ``!=``, ``&&`` and ``||``, ``&`` and ``|``, ``+`` and ``-``, ``>`` and ``>=``, or ``'0`` and
``'1``, flip ``1'b0`` and ``1'b1``, turn ``<`` into ``<=``, or drop a ``!`` or ``~``. Lines in
reset branches and in the simulation-only assertion blocks are not drawn. The table
``dv/mutants/mutants.tsv`` holds each fault's unit, class, file, line, old text, new text and the
tests that must catch it. It is committed before any run, a row leaves it only when it does not
build or its line is gone, and later draws only add rows. Each fault is applied to a copy of the
RTL and run against its tests. When an edit moves a drawn line within its file,
``draw_mutants.py --follow`` moves the row to the line that now holds its old text, and a row
whose text is gone from the file leaves the table. A survivor gets a new test or is shown equivalent with eqy or mcy,
and at most two are waived, each with its reason. A unit's share joins CI when its own tests
first pass.

The table holds 31 rows, 16 of them in control logic, and every unit's share runs in CI.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Unit
     - Rows
     - Killed
     - Survivors
   * - Tag tracker and admission
     - 3
     - 3
     - none
   * - Link-side units
     - 8
     - 8
     - none
   * - Host front end and registers
     - 6
     - 6
     - none
   * - Common blocks
     - 4
     - 4
     - none
   * - Reassembly engine
     - 10
     - 9
     - ``m27``, proved equivalent by eqy (``dv/mutants/equivalent.tsv``)

``m27`` lets a loop in the payload realigner run one pass too far. That pass writes an element
that does not exist, so the write is dropped and no output changes. ``make mutants`` runs eqy on
it every time instead of the tests. No mutant is waived.

Known issues
============

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Host write path with early B
     - Not yet built, so AW, W and B stay idle
   * - Configuration writes
     - Not yet built, they need the write path
   * - Ordering queues and posted barriers
     - Not yet built. Until then every completion reservation of a device read is granted at
       once and its completions go straight to the transmit arbiter, so the DMA master's R
       channel can wait behind one port's transmit stream
   * - Message and interrupt unit
     - Not yet built, so no interrupt record is sent. The ports' record outputs are held, so a
       device that sends an MSI write, INTx or error message stops the later posted requests of
       its port at the top level
   * - Inbound error pulses
     - ``MALFORMED_TLP``, ``UNSUPPORTED_REQ``, ``POISONED_REQ``, ``DMA_AXI_ERROR`` and the
       ``MSG_ERR_*`` pulses have no consumer until containment is built, so only
       ``MALFORMED_CPL`` and ``DECODE_ERROR`` count them
   * - Inbound posted data FIFO size
     - 200 beats of 64 bytes (12.5 KiB) on a 512-bit build against 8 KiB in the RAM plan,
       because a short posted TLP still takes a whole beat
   * - Peer-to-peer router
     - Not yet built, so completions for other requester IDs are dropped as unexpected
   * - Containment and release
     - Not yet built, so ``link_disable_o`` stays low and a failing port is only answered by
       timeouts
   * - CRS visibility and retry
     - Not yet built, so every CRS completion fails its configuration read
   * - ``make coverage`` and ``make formal``
     - Not yet set up as targets, they follow once every unit runs at the top level
   * - ``make synth`` on the full four-port build, ``make pnr``
     - Not yet run. ``make synth`` was run on one-port builds only, before placement (see the
       timing chapter), and ``make pnr`` is not set up
   * - An MRd held in the non-posted queue past its tag's quarantine (link down or no NP
       credits for more than twice the timeout)
     - It is still sent when credits return, after its tag may have been reused. Containment on
       link down and the credit-stall error remove it, and neither is built
   * - A port out of tags, cells or NP queue space
     - Its next read stalls AR for every port, because the front end has one AR queue. This is
       the same head-of-line case as DR-19
   * - Inbound posted barrier in the R sequencer
     - The barrier is tested at the stream stage, so a tag waiting at its barrier holds ready
       tags of other IDs behind it
   * - Per-ID chain tails held in flops
     - 2^IDbits entries of a tag number each, large for 12-bit IDs. They belong in a RAM with
       a pipelined issue
   * - IDs wider than 8 bits in the per-ID target rule
     - Tracked by their low 8 bits, which can hold a read longer than needed but never lets
       one pass wrongly
   * - The timer hand's revisit when its expiry queue is full
     - No test depends on it (a planted fault there survived the tracker tests), because a
       missed visit is caught one sweep later, still within one tick
   * - The reassembly Murphi model's run time
     - 191 s on a quiet machine and 297 s on a loaded one, close to the five-minute limit
   * - Builds with 1024 tags and 12-bit IDs
     - Only the slow smoke tests run them, outside CI
   * - CI time
     - ``.ci/run`` took about 14 minutes on 8 cores on a clean clone, above the ten-minute aim.
       The top-level builds take about 4 minutes each and every mutant rebuilds its unit
   * - The two-entry read buffer behind a RAM read
     - The same logic stands in ``tcl_fifo`` and in the tag free list, and belongs in one common
       block
   * - DR-19, one port stalling host reads to every port
     - Open in this release, AR stalls behind a read whose ID waits for another target
