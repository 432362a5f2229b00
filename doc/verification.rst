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
       random initial state from the seed (``+verilator+rand+reset+2``). Every bench holds
       concurrent assertions off until the first clock edge with reset low
       (``tcl_tb_assert_gate``), because the random start values of the inputs can make a
       clock edge at time 0 while the state is still random
   * - Test framework
     - cocotb 2.1 under pytest, one Verilator build per configuration and fixed seeds, with the
       package versions pinned in ``dv/requirements.txt``
   * - Reference model (``dv/model``)
     - Front end decode, piece cutting, tag and completion checks, per-ID order, timeouts and
       register state, in Python
   * - Error and containment model (``dv/model/errors.py``, ``dv/model/containment.py``)
     - Every error kind of the port error block with its status, mask, severity, count, header
       log and ``IRQ_EVENT`` record, and the containment episodes of each port
   * - Error injection and link events (``dv/env/device.py``, ``dv/env/events.py``)
     - TLPs for every error kind sent by the device side, a data link layer that drops the link
       on ``link_disable_o`` and trains it again after release, and monitors of the interrupt
       records and of the DMA master
   * - Host and memory
     - cocotbext-axi AXI master on the host slave and AXI RAM on the DMA master, with random
       ready and valid throttling
   * - Link adapter (``dv/env``)
     - Turns the TLP stream and header sideband into cocotbext-pcie ``Tlp`` objects and back,
       runs the credit exchange and link up. It sets Byte Count 4 on the endpoint model's
       completions to configuration writes, which cocotbext-pcie leaves at 0 where PCIe asks
       for 4
   * - Devices
     - cocotbext-pcie endpoint models behind the adapter for configuration space and memory,
       and a device model of our own that adds latency, RCB splitting, random tag order and
       faults (wrong Byte Count or Lower Address, short or mid-RCB completions, UR, CA, CRS,
       poisoned data, late and missing completions)
   * - Scoreboard
     - Compares every R beat, TLP and register read with the model and checks the three
       invariants below
   * - Host write side (``dv/env/writes.py``)
     - AW and W bursts with any strobes through cocotbext-axi's write channel drivers, random
       throttling of AW, W and B, and a monitor of every AW, W and B handshake
   * - Peer-to-peer model (``dv/model/peer.py``)
     - Window decode, pair enables, every forwarded TLP compared header and payload with what
       its source sent and in order per source and class, completion routing by requester bus,
       the peer read entries with their checks, timeout and containment answers
   * - Write model (``dv/model/writes.py``, ``dv/model/crs.py``, ``dv/model/ordering.py``)
     - Write decode, the bytes each burst must carry, MWr and CfgWr checks, B responses in
       per-ID AW order, CRS re-issue of configuration reads and writes, and the outbound
       ordering table

The scoreboard checks these invariants in every top-level test:

#. Every host request gets exactly one response, with ``len+1`` beats and one RLAST.
#. Each tag delivers exactly its requested bytes, in address order.
#. At idle every port's free cell gauge is back at the full count, reserved cells and
   outstanding tags are zero, and no TLP has passed another against the ordering table.

Each test also runs with the assertions inside the RTL enabled, and an assertion failure fails
the test.

Host writes are checked TLP by TLP. The model splits each burst into address ranges, cuts
them at MPS and groups the strobed bytes into runs exactly as the interface specification gives
in section Write TLPs, so every MWr must have the expected address, Length and byte enables, the W data on its
enabled bytes and zero on the others. The TLPs of a burst can leave before its last W beat, so
the model holds them until that beat is known and then compares. The specification's own
examples are checked against this cut in ``dv/model/test_write_model.py``, which also plants
faults (TLPs swapped, split, merged across MPS, a wrong byte) and expects each to be reported.

B must come after the last W beat of its burst, and after the completion for a configuration
write, in AW order for each ID, and the memory-write B responses of one port in AW order. The ordering table is checked on every transmitted TLP: a
non-posted request must not leave while a posted write whose B was seen before the request
entered the block (its AR, or the W beat of a configuration write) still has bytes to send.
A completion is held to the same rule from the arrival of the device request it answers,
unless RO is set, or IDO is set and the IDs differ. Posted writes of one port must leave in
AW order.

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
       ``free_fifo_refill``, ``cfg_writes``, ``cfg_writes_all_ones``, ``crs_retry``,
       ``barrier_passing``, on the 512-bit build, and ``random_many_ids``, ``latency``,
       ``expiry_every_cycle``, ``malformed_after_sop`` and ``crs_retry`` also on the 256-bit
       build
     - written
   * - Tag tracker and admission (``dv/unit/tracker``)
     - ``all_owners_every_cycle``, ``mass_expiry_under_full_rate``, ``quarantine_and_reuse``,
       ``limit_and_ten_bit_tags``, ``reset_in_traffic``, ``admission_random``,
       ``revisit_when_queue_full``, ``crs_retry_event``. A copy of the timer wheel whose hand
       moves on instead of going back when the expiry queue is full was run against
       ``revisit_when_queue_full`` by hand, and the test failed it (ten expiries about 500
       cycles late)
     - written
   * - Outbound read engine (``dv/unit/link``)
     - ``random_reads``, ``directed_reads``, ``throughput``, ``reset_in_traffic``,
       ``cfg_writes``
     - written
   * - Outbound write engine (``dv/unit/write``)
     - ``directed_bursts``, ``sparse_strobes``, ``random_traffic``, ``early_b``,
       ``b_backpressure``, ``throughput``, ``containment_mid_burst``, ``cfg_writes``,
       ``spec_examples``, ``reset_in_traffic`` on the 512-bit build, and ``directed_bursts``,
       ``sparse_strobes``, ``random_traffic`` and ``throughput`` also on the 256-bit build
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
       ``throughput_64``, ``throughput_512``, ``throughput_4096``, ``throughput_4096_mps128``,
       ``write_throughput_128``, ``write_throughput_512``, ``dma_weights``,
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
   * - Ordering queues, transmit arbiter and credit manager (``dv/unit/order``)
     - ``random_traffic``, ``ro_and_ido``, ``steady_posted_fairness``,
       ``credits_withheld_per_class``, ``credit_stall``, ``containment_discard``,
       ``containment_cut``, ``weighted_sources``, ``reset_in_traffic``, on the 512-bit and the
       256-bit build
     - written
   * - Port error log and containment (``dv/unit/contain``)
     - ``error_records``, ``contain_triggers``, ``flush_walk``, ``release_rules``,
       ``event_records`` on a 32-tag build, and ``flush_walk`` also on a 256-tag build (slow)
     - written
   * - Peer-to-peer router (``dv/unit/p2p``)
     - ``decode_windows``, ``forward_every_pair``, ``congested_egress_weights``,
       ``peer_read_reserve``, ``peer_read_target_dies``, ``requester_contained``,
       ``bad_last_beat``, ``completer_error_status``, ``disabled_pairs``,
       ``containment_source_and_target``, ``reset_in_traffic``, ``register_block``,
       ``random_traffic`` on four-port builds of 512 and 256 bits
     - written, passing
   * - Message and interrupt unit (``dv/unit/msg``)
     - ``intx_aggregation``, ``record_backpressure`` on one-, four- and eight-port builds
     - written
   * - Host front end and registers (``dv/unit/host``)
     - ``test_decode``, ``test_local_beats``, ``test_per_id_rule``, ``test_merge_round_robin``,
       ``test_merge_urgent``, ``test_random_traffic``, ``test_registers``, ``test_statistics``,
       ``test_write_decode``, ``test_write_routing``, ``test_write_b_order``,
       ``test_write_cfg_then_mem``, ``test_error_counts``, ``test_read_side_buffer``,
       ``test_read_queue_full``, ``test_contained``, ``test_reset_mixed``,
       ``test_random_mixed``, ``test_held_ids``, ``test_read_queue_stress``,
       ``test_contained_while_offered``, ``test_contained_read_waits_past_release``, on the
       default build and on 8 ports, 256 bits and 12-bit IDs
     - written
   * - Common blocks (``dv/common``)
     - FIFO, skid buffer, RAM wrappers, realigner, arbiters, counters and reset synchronizer, as
       the common blocks document lists
     - written
   * - Error and containment model (``dv/model``)
     - ``test_containment_model.py`` (severity reset, mask, messages, flush answers, local
       answers, release rule, reads accepted as the release falls and reads the port takes
       after it) and ``test_inbound_model.py`` (the completer splitting checks),
       in Python without a simulator
     - written, passing
   * - Peer-to-peer model (``dv/model``)
     - ``test_peer_model.py`` (register masks, decode priority and own windows, forwarding
       unchanged and in order, a disabled pair, completion checks, the timeout window, answers
       for a contained target and drops for a contained source), in Python without a simulator
     - written, passing

The router's testbench plays the receive parsers of four ports, a device below each port that
answers every forwarded read with completions cut at random RCB boundaries, and each port's
ordering queues, including the completion line reservation. Its model decodes the windows,
expects every TLP unchanged and in order per source and egress pair, computes the worst-case
lines of each read, and builds the answers for failed reads with cocotbext-pcie's ``Tlp``
class. A completion beat sent without a reserved line fails the test. In
``congested_egress_weights`` two sources send 32-byte writes to a port that takes a beat in
half of the cycles, and over 600 cycles the second source got 150 of 301 TLPs with weights 1:1
and 262 of 300 with weights 1:7, against shares of 0.5 and 0.875 from the weights (the test
allows 0.03).

The write engine's testbench checks every MWr against TLPs that its own model builds with
cocotbext-pcie's ``Tlp`` class, header and payload byte for byte, and checks ``seq_last``,
``posted_take``, B and the configuration records. Its ``throughput`` test streams 24 bursts of
4 KB with full strobes and no backpressure and counts posted beats from the first to the last.
The figures below were measured with ``make test TESTS=dv/unit/write``, which prints them as
``THROUGHPUT`` lines.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Build
     - MPS 128
     - MPS 256
     - MPS 512
   * - 512-bit
     - 1.000 beats per cycle
     - 1.000 beats per cycle
     - 1.000 beats per cycle
   * - 256-bit
     - 1.000 beats per cycle
     - 1.000 beats per cycle
     - 1.000 beats per cycle

Top-level tests
===============

Top-level tests run on ``tcl_rc_top`` with the model, the adapter and the devices, one seed
each. Directed tests come first, then random traffic, each with backpressure on R, on the TLP
streams and on credits. Tests marked slow (``smoke_ten_bit_tags`` on the large build) are left
out of ``make test``. The build column names the configuration (default is 4
ports, 512 bits, 256 tags, 64 KiB and 8 ID bits, small is 2 ports, 256 bits, 32 tags, 8 KiB and 4
ID bits, min is the same with 1 port, one-port is the default with 1 port, and large is 8 ports,
512 bits, 1024 tags, 256 KiB and 12 ID bits).

The smallest and the largest builds each get one short ``smoke`` run in ``make test``. The
large build took 8 minutes 10 seconds to compile with two jobs on the shared 8-core machine,
and its smoke run 16 seconds, so it adds one long build to one worker of the CI run.

CI runs every top-level test on seed 1. On the default build, ``read_basic``, ``registers``,
``contain_trigger_basic``, ``dma_read_sizes``, ``msi_after_dma_write`` and ``write_bursts``
were also run on seeds 7 and 11 and passed, as were ``device_read_after_own_write``,
``msix_records``, ``record_backpressure``, ``err_messages``, ``intx_overlap``,
``dma_completion_order``, ``reset_traffic`` and ``dma_reset_traffic`` on both seeds.
``reset_write_traffic`` passed on seeds 1 and 11 and fails on seed 7 (see Known issues). Other
seeds change the random initial state as
well as the traffic, so they are how a dependence on initial values shows up.

.. list-table::
   :header-rows: 1
   :widths: 30 45 10 15

   * - Test (``dv/top``)
     - Covers
     - Build
     - Status
   * - ``smoke``
     - A few reads end to end
     - small, one-port, min, large
     - written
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
     - written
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
     - written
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
     - Reset values, access types, PSLVERR, counters and gauges of the global, port, peer and
       error blocks (the DMA and MSI windows, ``DMA_WEIGHT``, ``PEER_ENABLE`` and ``PEER_WEIGHT``
       included), W1C of ``ERR_STATUS`` and ``ERR_FIRST`` after an unexpected completion, and the
       traffic counters after reads and writes on port 0, predicted by the model from the TLPs
       on the link. The effect of ``ORDER_WEIGHT`` needs peer traffic and is covered by the
       ordering unit test only
     - default
     - written
   * - ``r_busy_many_ids_one_port``, ``r_busy_many_ids_all_ports``,
       ``r_busy_one_id_one_port``, ``r_busy_one_id_all_ports``
     - R-busy target with many IDs and with one ID
     - default
     - written
   * - ``mrrs_throughput_512``, ``mrrs_throughput_4096``
     - Link throughput at 2 us device latency with MRRS 512 and 4096, the 4096 limit taken from
       the budget's arithmetic (93.7% in the default build)
     - default
     - written, fails (see Known issues)
   * - ``write_bursts``
     - INCR of 1 to 256 beats at every size, aligned and unaligned, WRAP in one and two runs,
       FIXED of several beats, MWr32 and MWr64
     - default
     - written
   * - ``write_strobes``
     - Sparse, random, all-zero and alternating strobes, narrow sparse beats, a burst that
       strobes nothing
     - default
     - written
   * - ``write_mps_cuts``
     - MPS 128, 256 and 512 with unaligned starts and lengths, 4 KB bursts ending on the page
       boundary, holes at every MPS block
     - default
     - written
   * - ``cfg_write_offsets``
     - ECAM writes of 1, 2 and 4 bytes at offsets 0x00, 0x02, 0x10 and 0x3E, Type 0 and Type 1,
       partial and empty strobes, SLVERR for two beats and for beats wider than a DW, DECERR
     - default
     - written
   * - ``cfg_write_endpoint``
     - Configuration writes to a cocotbext-pcie endpoint (BAR, Command, Interrupt Line), read
       back through the block and compared with the endpoint's own registers
     - default
     - written
   * - ``cfg_write_status``
     - Configuration writes answered with SC, UR, CA, CRS then SC, and CRS past the limit, in
       both error response modes
     - default
     - written
   * - ``cfg_write_then_mem_write``
     - One ID mixes configuration, memory and undecoded writes on two ports, with W and B
       throttled, and its B responses keep AW order (DR-3)
     - default
     - written
   * - ``write_sparse_then_read``
     - A 4 KB write with one byte in eight, and reads of it before and after its B, with the
       TLP side throttled (DR-4)
     - default
     - written
   * - ``read_before_write_data``
     - AW, then a read that must return before the write's W beats are sent (DR-20)
     - default
     - written
   * - ``cfg_crs_retry``
     - CRS on configuration reads with visibility on and off, re-issue delay and limit, and CRS
       on configuration writes
     - default
     - written
   * - ``posted_mixed_reads``
     - Random writes, configuration writes and reads on every port, with backpressure on B, R,
       W, the TLP side, posted credits and NP credits
     - default
     - written
   * - ``posted_not_blocked``
     - NP credits used up by reads while writes to the port still get B and leave
     - default
     - written
   * - ``posted_stream_fairness``
     - A steady stream of 4 KB writes while reads of other IDs are issued, each read leaving
       within 200 cycles of the writes whose last W beat came before its AR, with the link
       ready 70% of cycles
     - default
     - written
   * - ``reset_write_traffic``
     - Reset in mid-burst under write and read traffic, then AW, W, AR and APB in the first
       cycle after reset
     - default
     - written
   * - ``smoke_writes``
     - A few writes of each kind with reads, throttled
     - min
     - written
   * - ``write_throughput_mps128``, ``write_throughput_mps256``, ``write_throughput_mps512``
     - Full-strobe 4 KB writes to one port, MWr payload per cycle on the link
     - default
     - written

The tests below cover device requests, messages, containment and error records.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Covers
     - Status
   * - ``dma_read_sizes``
     - Device reads of 20 sizes from 1 to 4096 bytes at 7 alignments, RCB 64 and 128, MPS 128,
       256 and 512, each checked against the completer rules, the cut at every MPS boundary and
       memory, and its payload against cocotbext-pcie's root complex, whose own completions
       must pass the same rules. Also run on the small build
     - written
   * - ``dma_zero_length``
     - A zero-length read answered with one CplD and no AXI read, a zero-length write that
       changes nothing
     - written
   * - ``dma_write_sizes``
     - Device writes of every size and alignment up to MPS at MPS 128, 256 and 512, and a read
       after the device's own write. Also run on the small build
     - written
   * - ``dma_write_above_mps``
     - Writes one DW above MPS, with and without the byte count above it, and across 4 KB:
       dropped as malformed, logged, credits released, memory unchanged
     - written
   * - ``dma_malformed_requests``
     - Each request rule broken once (4 KB crossing, Length 1 with a Last BE, a First BE of
       0000, non-contiguous enables, an I/O read of two DWs, later beats that break Length):
       dropped, counted, credits released, nothing on AXI or the link. Sparse enables that the
       rules allow are written and read byte for byte
     - written
   * - ``dma_unsupported``
     - IORd, IOWr, CfgRd0, CfgWr1, MRdLk, FetchAdd and Swap each answered with one UR Cpl with
       Byte Count 4 and Lower Address 0, an unknown message counted and a vendor-defined Type 1
       message dropped silently
     - written
   * - ``dma_poisoned_write``
     - A write with EP dropped and logged, a read of its bytes returns the old data
     - written
   * - ``dma_endpoint_master``
     - cocotbext-pcie's endpoint as DMA master through the link adapter
     - written
   * - ``dma_axi_error``
     - SLVERR on an R beat in the middle of a device read ends it with a CA after the good
       completions, a read that fails on its first beat gets one CA, a device write with SLVERR
       on B still counts as visible, DECERR ends a read with UR, and each counts
       ``DMA_AXI_ERROR`` once
     - written
   * - ``dma_reset_traffic``
     - Reset while devices read and write on every port and the host reads, then a host read
       and a device write
     - written
   * - ``dma_rx_overflow``
     - Posted writes beyond the advertised credits with AW held are a fatal RX_OVERFLOW
     - written
   * - ``dma_backpressure``
     - Device reads, writes and INTx on every port with random backpressure on every DMA
       master channel and on the record stream
     - written
   * - ``dma_throughput``
     - Completion stream busy for 512-byte and 4 KB device reads, W busy for device writes of
       MPS bytes, then reads and writes on every port at once. Also run on the small build
     - written
   * - ``device_read_after_own_write``
     - A device read behind its own write waits for the write's B, also with RO and with IDO
       from another function, and returns the new bytes while another port is served. A
       zero-length read behind a write is answered only after the write's B
     - written
   * - ``dma_completion_order``
     - Reads of several sizes, zero-length reads and I/O reads on one port with R throttled:
       completions leave in request order, UR and zero-length answers included
     - written
   * - ``intx_after_dma_write``, ``intx_levels``
     - DR-5, the INTx record after the write's B, and INTx levels ORed across ports and
       dropped by containment
     - written
   * - ``intx_overlap``
     - INTA to INTD from every port in random overlap, with the record stream free and then
       throttled: records alternate from assert and follow the OR of the port levels
     - written
   * - ``host_read_after_inbound_write``
     - A host read completion waits for an earlier device write's B, also with IDO, and a
       completion with RO passes it
     - written
   * - ``msi_after_dma_write``
     - An MSI after eight device writes leaves after their B responses and writes no memory,
       a read in the MSI window gets UR, and with ``MSI_ENABLE`` clear the write reaches memory
     - written
   * - ``dma_window``
     - Device reads and writes inside the DMA window served, outside it on both sides and with
       ``DMA_ENABLE`` clear answered with UR or dropped and counted
     - written
   * - ``msix_records``
     - MSI-X writes (MWr64) from three functions below every port among device writes, with
       the record stream throttled: port, requester ID, address and first DW in each port's
       order. Also run on the small build
     - written
   * - ``record_backpressure``
     - The record stream held under 60 MSI writes holds the posted path of their port only,
       and no record is dropped
     - written
   * - ``err_messages``
     - ERR_COR, ERR_NONFATAL and ERR_FATAL from several functions below every port: records
       in port order, the error log, and containment on ERR_FATAL only with ``FATAL_MSG`` set.
       A message behind a device write is logged at once and recorded after the write's B
     - written
   * - ``peer_write_basic``
     - MWr from a device below port 0 to the windows of ports 1, 2 and 3, MWr32 and MWr64, each
       leaving its egress port unchanged, the lowest port winning an overlap, and a write to the
       device's own port's window taken as no peer request
     - written
   * - ``peer_read_basic``
     - MRd of 4 to 4096 bytes to three ports, forwarded unchanged, and their completions back
       unchanged to the port whose bus range holds the requester, two requester IDs with one tag
     - written
   * - ``peer_read_reserve``
     - DR-2, four 4 KiB peer reads from port 1 to port 2 while port 1's posted head has no
       credits, so its completions cannot leave. Port 2's host reads and device writes go on,
       and every completion arrives once port 1 moves
     - written
   * - ``peer_read_target_dies``
     - DR-16, a peer read never answered, one answered in part and one answered late get CA for
       the bytes still to come within one tick of the timeout, the late completion is dropped
       and counted at the completing port, and a read to a port that is then contained gets UR
     - written
   * - ``peer_write_then_host_read``
     - DR-17, a host read completion on port 0 waits while an earlier peer write of port 0's
       device cannot enter port 2's posted merge, which a 512-byte peer write of port 1 holds
       while port 2 has no posted credits, and returns once the credits come
     - written
   * - ``peer_disabled_ur``
     - A pair disabled in ``PEER_ENABLE``: the read gets UR from its own port, the write is
       dropped, both count in ``DECODE_ERROR``, nothing reaches the target or the DMA master
     - written
   * - ``peer_weights``
     - Two sources flood port 2 with 32-byte writes while it takes a beat in half the cycles,
       with weights 1:7, 1:1 and 3:0, and source 1 gets 7/8, 1/2 and 1/4 of the TLPs within 0.03
       over at least 256 TLPs
     - written
   * - ``peer_contained_source``
     - Writes of a contained source are dropped whole, one cut by the trigger and one whose tail
       comes after release, while another source's write to the same port passes
     - written
   * - ``peer_unexpected_cpl``
     - Completions for a requester below port 0 with a wrong tag, Byte Count, Lower Address or
       requester, or for a bus no port claims, dropped and counted at port 2, and the entry
       they missed then completes
     - written
   * - ``contain_trigger_basic``
     - Software trigger with reads outstanding, local answers while contained, a completion
       dropped and counted in ``LATE_DROPPED``, release and reads again
     - written
   * - ``contain_release_first_cycle``
     - An AR and an APB read in the first cycle after the release takes effect
     - written
   * - ``contain_release_too_early``
     - A release written while R holds the flush answers waits and reads back 1, and a release
       written while running does nothing
     - written
   * - ``contain_answer_time``
     - DR-10, every port loaded with 4 KB reads and each one contained in turn, with reads of
       1 to 64 beats and one narrow read, a configuration write waiting for its completion and
       two writes waiting for W outstanding at the trigger
     - written
   * - ``contain_queued_requests``
     - Reads queued without NP credits fail at once when the port is contained (the message
       model's fault M11)
     - written
   * - ``contain_credit_stall``
     - A queue head without credits past ``CREDIT_STALL`` is fatal
     - written
   * - ``contain_link_down_traffic``
     - One port's link drops under R-busy load on every port while the host keeps reading it,
       the other ports fill every R cycle that the port's answers leave free, then release and
       an access in the first cycle
     - written
   * - ``contain_r_busy_other_ports``
     - The R-busy load on every port, then one port's link goes down and the port is released
       later. While it is contained the other ports' R busy figure stays within 2 points of the
       figure before the link went down and at 85% or more, their writes get OKAY, a device
       write and read on each of them return the written data, and every read outstanding on
       the contained port, and every read and write sent to it, is answered once
     - written
   * - ``contain_repeat_random``
     - Sixteen episodes on random ports by software, malformed TLP, ERR_FATAL, link down and a
       kind made fatal, some released right after the trigger, under random reads of 1 to 64
       beats and random writes on every port, from a fixed seed. The model checks that every
       request is answered once, that every read returns its own bytes or error beats, and
       that no TLP leaves a port from 16 cycles after its trigger until its release
     - written, passing
   * - ``contain_read_at_barrier``, ``contain_read_at_barrier_b_held``
     - DR-7, DR-18 and the findings MF-3 and MF-2: a complete read at its posted barrier when
       the port is contained, with the device write discarded or with its B held
     - written
   * - ``contain_dma_release``
     - DR-8, release waits for a DMA read on AXI, and a device read after release gets its own
       data
     - written
   * - ``contain_mid_write_burst``
     - DR-6, a burst cut by containment takes all its W beats and gets SLVERR, no MWr leaves
       the port after the trigger, and a write of the same ID to another port behind it gets
       OKAY
     - written
   * - ``error_kinds``
     - Each completion error kind injected alone, with its status bit, count, header log, port
       counter and ``IRQ_EVENT`` record
     - written
   * - ``error_kinds_inbound``
     - The same for unsupported and poisoned requests and for ERR_COR and ERR_NONFATAL, with
       their forwarded records
     - written
   * - ``error_fatal_kinds``
     - A malformed TLP and an unexpected completion made fatal, and link down, one port each,
       each contained and released
     - written
   * - ``error_fatal_message_stall``
     - The same for ERR_FATAL and for a credit stall
     - written
   * - ``error_mask_severity``
     - Masked kinds only counted, severity and the message enables deciding containment
     - written
   * - ``error_count_same_cycle``
     - Parser and reassembly unexpected completions back to back, each counted
     - written
   * - ``late_completion_after_reuse``, ``poisoned_mid_request``
     - A completion after its timeout and after its tag's reuse, and a poisoned completion in
       the middle of a 4 KB read, with their header logs
     - written

Containment in the model
========================

A trigger, a release and the front end's switch to local answers reach the port's units
through a few registered stages, so the model allows a window of 16 cycles around each. A read
picked for R or accepted within 16 cycles of a trigger may return its own data or an error,
and later ones must return an error. The first few pieces after R was held across the trigger
may also return their own data, because the sequencer picked them before it. For the same
reason up to four pieces of the port may return their own data after the window, as long as
they leave before the port's first error answer and R has carried beats in every cycle since
the window. A contained answer is all-ones data with SLVERR, or with OKAY where the port's
``CTRL.ERROR_ALL_ONES`` is set, and a local answer to a contained port does not count in
``DECODE_ERRORS``. Completions received more than 16 cycles after a trigger must be dropped
and counted in ``LATE_DROPPED``, and no TLP of any kind may leave a port from 16 cycles after
its trigger until its release.

The trigger is the cycle the APB write completes, the last beat of the fatal TLP on the receive
stream, or the fall of ``link_up_i``, and ``link_disable_o`` must rise within 16 cycles of it.
A ``RELEASE`` write counts only once ``link_disable_o`` is high, and one that completes within
16 cycles of the trigger, before the rise, may be taken or ignored. A release that the rule
allows must take effect, and a finished flush must show in ``CONTAIN_STATUS``, within
2 * tags + 24 cycles, which is one clean pass of the tag walk and some slack. The count starts
at the last of the release write, the last answer of the flush and the last DMA response of the
port. The flush has finished once every host read outstanding at the trigger has had its last
R beat. The testbench's data link layer drops the link 8 cycles after ``link_disable_o`` rises,
takes no transmit beat while the link is down, resets the device model, and trains again with
fresh InitFC 32 cycles after ``link_disable_o`` falls.

``link_disable_o`` is not judged in cycles where ``rst_ni`` is low, because the reset rules
constrain only ready and valid outputs while the block is in reset. The testbench drives
``rst_ni`` low from time 0, and the reset synchronizer's output can start low as well, so in
simulation no falling edge reaches the asynchronously reset flops and they keep their random
start value until the first rising clock edge. From the first cycle with ``rst_ni`` high the
output is judged again, so a port that leaves reset with ``link_disable_o`` high still fails.

A write gets SLVERR when its AW was accepted more than 16 cycles into an episode, or when the
port was contained from its last W beat until its B. A write whose last W beat or B falls
within 16 cycles of a trigger or a release may get SLVERR or its own response. At the release
the model stops waiting for the MWr of every burst the port took more than 16 cycles before
it, because the port has discarded those it had not sent by then. Every read and write
outstanding on the port at the trigger counts toward the answer time, a read until its last R
beat and a write until its B.

Occurrences of error kinds are reported through pipelines of different depth, so the model
accepts any unmasked occurrence within 16 cycles of the first as the one logged in
``ERR_FIRST``. Fatal severity is code 2, so ``ERR_SEVERITY0`` resets to 0x4669_5555. One
``IRQ_EVENT`` record can be pending per port and kind, so the model expects between one record
and one per occurrence for every enabled kind that occurred, none for other kinds, and a record
no earlier than the kind's last occurrence. A record carries the kind in ``data[4:0]`` and the
kind's two-bit severity field, as programmed, in ``data[9:8]``, so a kind set to 3 reports 3.
The header log is zero for timeouts, credit stalls, DMA errors and link down.

The model predicts a containment episode wherever a test meets a fatal error.
``CONTAINMENT_BUILT`` in ``dv/model/containment.py`` turns the prediction off, for a block built
without containment.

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
   * - DMA read throughput
     - Completion beats on one port's transmit stream per cycle, over the middle half of a
       stream of 512-byte and of 4 KB device reads at MPS 512, and of 4 KB reads at MPS 128,
       with host memory answering at full rate and the link always ready, against the 92.4% a
       full link needs
     - ``dma_throughput`` (``make target-dma-throughput``)
   * - DMA throughput of one-beat reads and of writes (no stated target, reported beside the
       link rate)
     - Completion beats per cycle for reads of one bus beat, and W beats per cycle over the
       middle half of a stream of device writes of MPS bytes at MPS 128, 256 and 512
     - ``dma_throughput`` (``make target-dma-throughput``)
   * - R busy
     - Busy R cycles over the cycles from the first to the last R beat
     - ``r_busy_many_ids_one_port``, ``r_busy_many_ids_all_ports``, ``r_busy_one_id_one_port``,
       ``r_busy_one_id_all_ports``
   * - R busy of the other ports while one is contained
     - Cycles with an R beat of another port over 6000 cycles of containment, against the same
       figure with the port idle and running (``make target-r-busy``)
     - ``contain_r_busy_other_ports``
   * - Completion-to-R latency
     - Receive handshake of the final completion beat to the first R handshake of the piece
     - ``cpl_to_r_latency``
   * - Timeout accuracy
     - Issue of the MRd to the error answer on R
     - ``timeout_window``, ``timeout_burst_under_load``
   * - Containment answer time
     - Trigger to the last R beat of each read and to the B of each write outstanding at the
       trigger, worst case over every port in turn with every port loaded, against the
       request's timeout plus 64 cycles (``make target-containment``). The unit test measures trigger to
       the last waiting tag leaving WAITING against 4·``tags`` + 16 cycles
     - ``contain_answer_time``, unit ``flush_walk``
   * - Host write throughput
     - MWr payload bytes per cycle on the link, over the middle half of the bytes of 160
       full-strobe 4 KB writes, at MPS 128, 256 and 512
     - ``write_throughput_mps128``, ``write_throughput_mps256``, ``write_throughput_mps512``
       (``make target-write-throughput``)

The write throughput target is the link rate, because a steady write load must be able to fill
the link. At 533 MHz the 64-byte data path carries 34.1 GB/s and the link needs 31.5 GB/s, so
the MWr payload must reach 31.5 / 34.1, or 92.4%, of a full beat per cycle on the default
build. The header travels beside the data, so an MPS of 128 bytes costs no beat of its own.
``make target-write-throughput`` measured 100.0% of the data path (64 bytes per cycle) at MPS
128, 256 and 512.

The containment answer time is checked with ``TIMEOUT.TICKS`` at 8 and a 512-cycle wheel tick,
so the limit is 4160 cycles. The timeout stays above the device latency of 1500 to 1875 cycles,
so no read times out before its trigger. ``make target-containment`` measured 1127 cycles worst
over 536 requests (524 reads and 12 writes) outstanding at the four triggers.

The same share applies to the completions of device reads, because a device that reads host
memory must be able to fill its link. ``make target-dma-throughput`` measured 100.0% of the
cycles carrying a completion beat for 512-byte and for 4 KB reads, and for 4 KB reads at MPS
128, on the default and on the small build. Reads of one bus beat and device writes of MPS
bytes at MPS 128, 256 and 512, which have no stated target, kept their streams 100.0% busy on
both builds too.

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
     - ``smoke_ten_bit_tags`` on the large build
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
#. A configuration write answered, a CRS shown to software, re-issued, and past its limit
#. A read held at its inbound posted barrier while another read passes it
#. The per-ID target rule holding AR
#. Write TLPs: a QW-aligned pair with a hole, a TLP across buffer rows, MWr64, a burst whose
   last rows have no strobes, a WRAP split at its wrap point, and an AW waiting for buffer rows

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

The first draw gave 31 rows across the read path's units. Two have left the table because
their lines are gone (``m09`` from the rewritten NP queue and ``m12`` from the reworked front
end), and a second draw added 16 rows for the write engine, the ordering queues, containment,
the message unit, the inbound path and the router once their own tests passed. The table holds
45 rows, 24 of them in control logic, and every unit's share runs in CI.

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
     - 7
     - 7
     - none
   * - Host front end and registers
     - 5
     - 5
     - none
   * - Common blocks
     - 4
     - 4
     - none
   * - Reassembly engine
     - 10
     - 9
     - ``m27``, proved equivalent by eqy (``dv/mutants/equivalent.tsv``)
   * - Write engine
     - 3
     - 3
     - none
   * - Ordering queues
     - 2
     - 1
     - ``m36``, proved equivalent by eqy
   * - Error log and containment
     - 2
     - 2
     - none
   * - Message unit
     - 2
     - 1
     - ``m40``, waived (``dv/mutants/waived.tsv``)
   * - Inbound path and DMA master
     - 4
     - 4
     - none
   * - Peer-to-peer router
     - 3
     - 3
     - none

``m27`` lets a loop in the payload realigner run one pass too far, and ``m36`` does the same in
the ordering queues' table of recent peer IDs. The extra pass writes an element that does not
exist, so the write is dropped and no output changes. ``make mutants`` runs eqy on them every
time instead of the tests, with the package read beside the mutated file.

``m40`` lets the message unit's record loop run one pass too far. That pass compares the grant
index with two values the round-robin grant never reaches in the branch it sits in, so no
record changes, but eqy's partitions leave the grant index free and cannot prove it. It is the
one waived mutant. The router's file list is not part of the block yet, so the build check that
precedes each mutant run does not read the router's mutated files, and a router mutant that
broke its bench's build would count as killed. None of the three did.

Known issues
============

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Inbound posted data FIFO size
     - 200 beats of 64 bytes (12.5 KiB) on a 512-bit build against 8 KiB in the RAM plan,
       because a short posted TLP still takes a whole beat
   * - ``make coverage`` and ``make formal``
     - Not yet set up as targets, they follow once every unit runs at the top level
   * - ``make synth`` on the full four-port build
     - Missed. The run on two cores of a shared machine, on the RTL before the reassembly
       tables moved into RAMs, was stopped still in ABC mapping after 3 hours 32 minutes, and a
       one-port run at the default sizes was stopped in ABC after about two hours. There is no
       cell count and no slack for it yet and 533 MHz is not shown for the full
       design. Only one-port builds have figures (see the timing chapter)
   * - ``make pnr``
     - Not run to the end. The message unit passed with earlier settings (see the timing
       chapter). With the settings in the repository the message unit routed with no DRC
       violation and missed hold, worst -2.0 ps at WC and -1.3 ps at BC, and the error log was
       still in detailed routing when the runs were stopped. The
       error log's first run, with a 100 ps minimum input delay from the clock edge, stopped in
       clock tree synthesis at the resizer's buffer limit (3,516 hold buffers, worst hold slack
       -54.3 ps left). The other ten units were not run
   * - A TLP on the link when containment starts
     - It is cut after the beat in the transmit register, and the data link layer that
       containment disables must discard it
   * - Completion queue lines
     - Every line keeps a header sideband and a barrier, though only first beats need them. A
       separate header FIFO would save about a fifth of the completion RAM
   * - The barrier test at a queue head
     - A 32-bit compare behind the FIFO read mux, not yet timed on its own
   * - A port out of tags, cells or NP queue space
     - Reads for it wait in the front end's 32-entry read queue, and AR stalls for every port
       once all 32 entries wait
   * - A write that waits at the head of AW (per-ID rule, no posted space, an ECAM write
       waiting for its W)
     - It holds every write behind it, because W arrives in AW order and the front end does
       not buffer a waiting burst's W. Reads are not held
   * - Held reads in the read queue
     - The oldest held read of each ID is checked once per rotation over all held IDs, so a
       held read can wait up to one cycle per held ID (at most 32) after its ID has drained
   * - Inbound posted barrier with IDO
     - A completion with IDO and without RO waits for the full barrier, because the
       reassembly engine sees no posted number per requester ID. It never passes wrongly
   * - IDs wider than 8 bits in the per-ID target rule
     - Tracked by their low 8 bits, which can hold a read longer than needed but never lets
       one pass wrongly
   * - The reassembly Murphi model's run time
     - 191 s on a quiet machine and 297 s on a loaded one, close to the five-minute limit
   * - Builds with 1024 tags and 12-bit IDs
     - Only the short ``smoke`` runs them in CI, and ``smoke_ten_bit_tags`` runs outside it
   * - CI time
     - Well above the ten-minute aim. On a clean clone with 8 cores and an otherwise idle
       machine, ``.ci/run`` took 35 minutes with 309 tests: about 2 minutes of lint and
       elaboration, 20.5 minutes of ``make test`` (the large build's smoke compiling for about 8
       minutes on one worker) and 11.7 minutes of ``make mutants``, where every mutant rebuilds
       its unit bench. With the router and the new device-request, containment and peer tests,
       ``make test`` ran 354 tests in 47 minutes on 8 workers while other simulations shared
       the machine. It has not been timed on an idle machine
   * - ``mrrs_throughput_4096`` below the budget
     - Admission reserves a piece's cells whole, and 64 KiB holds exactly sixteen 4 KB pieces,
       so the next piece waits until the oldest has drained completely, where the budget counts
       half the drain. The hold grows from about 1183 to about 1215 cycles, which leaves the
       link about 91% busy against the budget's 93.7% (``make target-link-throughput``). MRRS
       512, the reset value, fits the budget
   * - DMA AXI ID scheme
     - Every read of a port uses one AXI ID and every write one more. Its design review (DR-21
       to DR-27) found that an interconnect which serializes one ID across slaves costs a port
       most of its read throughput and lets one port's slow read delay every port's reads. The
       fix, one read ID per slot with R beats written into the read's completion reservation,
       is not built, so the specification states the host memory the figures hold for
   * - Device writes and host memory with several slaves
     - Posted order across slaves rests on host memory making a port's same-ID writes visible
       in issue order (DR-21), and sixteen writes per port in flight limit the B round trip at
       which writes fill the link (DR-26). Neither is covered by a test, because the
       testbench's host memory is one in-order slave
   * - Device reads behind posted writes with RO or IDO
     - A device read waits for every earlier posted write of its port even when RO is set, or
       IDO with another requester ID, where PCIe would let it pass. This is stricter than needed
       and costs latency, but it never reorders wrongly
   * - Top-level tests on other seeds
     - The tests run on seed 1 in CI, and the wider runs on seeds 7 and 11 are listed under
       Top-level tests. ``link_disable_o`` high before the first clock edge and an assertion on
       the random start state at time 0 were testbench faults and are fixed. In
       ``reset_write_traffic`` on seed 7 the testbench sees a transmit beat without start of
       packet on port 1 at cycle 421, shortly after the reset in mid-burst has ended, while the
       test passes on seeds 1 and 11. Not yet traced, so whether the block or the testbench's
       link state across the reset is at fault is open
   * - Timing of the peer decode
     - The router's window decode result reaches the inbound engine's inputs through logic in
       the receive parser that has not been timed, like the rest of the full build
   * - Release while a read waits in the read queue
     - The specification lets a release be taken while a read for the port still waits in the
       front end's read queue. The reference model cannot tell such a read from one the port
       itself holds, so it would report that release as early. No test makes that case today,
       and a read taken by the port after release is checked only by the model's own tests
   * - Mutant ``m40``
     - Waived, see Mutants