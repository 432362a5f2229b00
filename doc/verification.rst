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
       concurrent assertions off until just after the first clock edge with reset low
       after time 0 (``tcl_tb_assert_gate``), because the random start values of the inputs
       can make a clock edge at time 0 while the state is still random, and a reset that
       is low from time 0 reaches the flops only at that edge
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
   * - Host memory models (``dv/env/memory.py``)
     - ``FaultyMemory`` makes chosen addresses of the AXI RAM answer SLVERR, or DECERR, on R
       and B. ``TwoSlaveMemory`` is host memory of two slaves interleaved by granule behind an
       interconnect, with a latency per slave for reads and for writes. The interconnect keeps
       one ID at one slave, so a burst whose ID has responses outstanding at the other slave
       waits at the head of its channel with every burst behind it. It can also send one ID's
       writes to both slaves at once and put only their B responses back in order, so a write
       to a fast slave becomes visible before an earlier one to a slow slave. When both slaves
       have R beats ready they take turns, so reads at different slaves interleave. Both models
       serve the top-level and the inbound unit benches
   * - DMA master rules (``dv/model/dma.py``)
     - Every AR, R, AW and B handshake of the DMA master against the interface specification:
       INCR bursts of the full bus width inside 4 KB, one ARID per read slot that is never
       reused before its RLAST, at most ``dma_slots`` reads and 512 writes per port
       outstanding, AWID with zero slot bits, and with ``WRITE_ORDER`` set, every AW sent while
       writes wait for B in the granule of all of them
   * - Link adapter (``dv/env``)
     - Turns the TLP stream and header sideband into cocotbext-pcie ``Tlp`` objects and back,
       runs the credit exchange and link up. It raises ``link_up_i`` only after a cycle with
       ``link_disable_o`` low and no sooner than the third cycle after the last sop beat, gives the device the ``fc_advert_o`` it samples in the cycle
       ``link_up_i`` rises as InitFC, and adds up every release reported after that cycle for
       UpdateFC. It sets Byte Count 4 on the endpoint model's completions to configuration
       writes, which cocotbext-pcie leaves at 0 where PCIe asks for 4
   * - Receive credit ledger (``dv/model/credits.py``)
     - What the receive queues of each port hold, from the sop beats taken and the releases
       reported, with the checks of the advertisement and of receive overflows across link
       cycles (see the models chapter, section Receive credits in the transaction model)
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

The model also checks the completion-to-R latency target on every piece of every top-level
test, under the conditions that the interface specification gives for it (see the models
document, section Latency check in the transaction model). Each test logs how many pieces
the check took, the worst latency among them and how many pieces it left out, by reason.

Each test also runs with the assertions inside the RTL enabled, and an assertion failure fails
the test.

The assertions at the end of ``tcl_rc_top`` watch every external interface in every top-level
test. Valid must be held with a stable payload until ready on each channel of the host slave,
the DMA master, the receive and transmit TLP streams and the interrupt record stream (except a
transmit beat that a contained port withdraws once its link is down), and an
APB setup phase must be followed by its access phase, held until ``apb_pready``. On transmit,
every beat before eop is full, and outside containment (which may cut a TLP) and the cycle
after it, a sop starts every TLP and the payload of the beats up to eop equals the header's
Length (zero for a TLP without data). ``link_disable_o`` must be high
exactly while the port's containment state is not running. A count of outstanding reads and
writes per AXI ID, kept only in simulation, checks that no R or B leaves for an ID with
nothing outstanding, so no host request is answered twice. That every request is answered at
all is left to the scoreboard, because a test may end with requests still open.

Host writes are checked TLP by TLP. The model splits each burst into address ranges, cuts
them at MPS and groups the strobed bytes into runs exactly as the interface specification gives
in section Write TLPs, so every MWr must have the expected address, Length and byte enables, the W data on its
enabled bytes and zero on the others. The TLPs of a burst can leave before its last W beat, so
the model holds them until that beat is known and then compares. The specification's own
examples are checked against this cut in ``dv/model/test_write_model.py``, which also plants
faults (TLPs swapped, split, merged across MPS, a wrong byte) and expects each to be reported.

Host read requests are checked TLP by TLP as well. Each MRd or CfgRd must be a piece that the
read queue's order allows next on its port. Reads of one ID keep AR order, reads of different
IDs that were never held keep AR order too, and a read that the per-ID target rule holds joins
them inside a window around the RLAST that ends its hold (see the models document, section Read
order in the transaction model). A request TLP carries no AXI ID, so reads of two IDs that ask
for the same bytes send identical MRds. Where the order of two such reads is free, the model
pairs the TLPs with them provisionally and swaps the pairing when a later TLP, an R beat or the
reuse of a tag shows the other one. ``posted_mixed_reads`` logs how often identical MRds met,
how often their order was free and how often the pairing was swapped. Outside containment, an R
beat of a piece whose request never left its port is reported.

Each MRd must also keep the port's tags that are not free within ``TAG_LIMIT``. The model counts
every piece not yet answered and every quarantined tag until the earliest end of its quarantine
that the tracker allows. It leaves out a tag whose piece has no more than three beats left to
take on R, because those beats may already wait in the R output buffer with the tag free, and a
tag freed without quarantine because its request became void. For example, with ``TAG_LIMIT`` 2
and one tag quarantined after a timeout, a second MRd while the first is still waiting for its
completion is reported.

B must come after the last W beat of its burst, and after the completion for a configuration
write, in AW order for each ID, and the memory-write B responses of one port in AW order. The ordering table is checked on every transmitted TLP: a
non-posted request must not leave while a posted write whose B was seen before the request
entered the block (its AR, the end of its hold for a read that the per-ID target rule held, or
the W beat of a configuration write) still has bytes to send.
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
       ``posted_barrier``, ``issue_meets_pick``, ``one_id_one_beat_stream``,
       ``malformed_after_sop``, ``malformed_after_sop_all_ones``, ``expiry_before_first_completion``,
       ``free_fifo_refill``, ``cfg_writes``, ``cfg_writes_all_ones``, ``crs_retry``,
       ``barrier_passing``, ``held_read_beside_direct_stream``, ``release_meets_direct_commit``,
       ``releases_beside_commits_and_promotions``, ``tail_pick_link_then_reuse``,
       ``tail_pick_link_keeps_id_open``,
       ``stale_tail_pick_meets_link``, ``tail_pick_meets_issue``, ``ready_fifo_banks_stream``,
       ``cfg_write_beside_read_chain``, ``release_meets_own_promotion``,
       ``reused_tag_relaxed_completion``, ``cfg_write_ahead_of_head_read``,
       ``release_after_short_hold``, ``cfg_write_beside_release``, ``cfg_writes_back_to_back``,
       ``cfg_write_behind_held_read``, ``cfg_write_held_at_containment``,
       ``posted_after_arrival``, ``spill_beside_one_beat_read``,
       ``spill_with_buffer_nearly_full``, ``expiry_beside_one_beat_read``,
       ``spills_with_buffer_near_full``, ``spill_beside_read_with_buffer_nearly_full``,
       ``events_among_completion_stream``, ``spill_without_pair_beside_one_beat_read``,
       ``event_forced_without_gaps``, on the 512-bit build, and ``random_many_ids``,
       ``latency``, ``expiry_every_cycle``, ``malformed_after_sop``, ``crs_retry``,
       ``release_meets_direct_commit``, ``release_after_short_hold``,
       ``first_read_beside_second_row``, ``posted_after_arrival``,
       ``spill_beside_one_beat_read``, ``spill_with_buffer_nearly_full``,
       ``expiry_beside_one_beat_read``, ``spills_with_buffer_near_full``,
       ``spill_beside_read_with_buffer_nearly_full``, ``events_among_completion_stream``,
       ``spill_without_pair_beside_one_beat_read`` and ``event_forced_without_gaps`` on the
       256-bit build. The completion driver
       stands in for the receive parser and leaves the input empty where the parser's gaps
       would. ``spill_beside_read_with_buffer_nearly_full`` fills the buffer behind a held read
       until at most eight cells are free and fewer than three banks hold three, and then
       checks the latency of a one-beat read whose completion follows a spilled row.
       ``spill_without_pair_beside_one_beat_read`` fills it until fewer than three banks hold
       two, so the spilled row takes a slot of its own, and
       ``events_among_completion_stream`` offers three expiries and two flushes at once in a
       stream of one-beat completions. Both check that no beat waits at the input and that
       every first R beat comes within 7 cycles of its beat's offer.
       ``event_forced_without_gaps`` leaves the gaps out and checks that an expiry offered at
       the start of a stream of one-beat completions takes the slot ahead of a beat once eight
       completions have started ahead of it (cover point ``event_slot_forced``).
       ``spills_with_buffer_near_full`` answers 800 reads of up to 512 bytes with one
       completion each while R is ready in one cycle of five and in nine of ten by turns, so
       the promise of a second cell comes and goes under spills. A copy of the allocator that
       promises with one free cell per bank instead of two passes this test on both widths,
       but the ``cell_alloc`` proof of ``pair_taken_once`` no longer holds for it, so the
       margin rests on that proof
     - written
   * - Tag tracker and admission (``dv/unit/tracker``)
     - ``all_owners_every_cycle``, ``mass_expiry_under_full_rate``, ``quarantine_and_reuse``,
       ``limit_and_ten_bit_tags``, ``reset_in_traffic``, ``admission_random``,
       ``revisit_when_queue_full``, ``crs_retry_event``, ``answer_meets_hand_free``,
       ``prescaler_write_mid_tick``, ``void_tags_skip_quarantine``,
       ``lend_quarantined_tags``, ``limit_one_reuse``, ``empty_short_list_refill``.
       ``empty_short_list_refill`` takes every tag below 256 with ``TEN_BIT_TAGS`` clear on the
       512-tag build (and on the 1024-tag build in ``make regress``), then returns one tag to the
       empty list by the retire, by a configuration write's answer and by the hand in turn. The
       tracker must offer that tag and no tag from 256 up, and the tag must be issued again.
       ``limit_one_reuse`` runs every owner at
       full rate with the tag limit at 1, past the fill counter, and the tracker must offer a
       tag in exactly the cycles in which the limit allows one, which is two cycles after the
       retire that returned the last tag. ``void_tags_skip_quarantine`` runs the
       tracker through containment with the tag limit at 8. Tags issued while contained must
       go to FREE at retire whatever the sequencer asks, more tags than the limit must be out,
       every quarantined tag must be freed within a tick period once the link is lost, and a
       tag issued afterwards must be held for its whole quarantine again.
       ``lend_quarantined_tags`` flushes every usable tag into quarantine with the link up.
       Pieces issued while contained must then borrow quarantined tags, never expire, go back
       to quarantine at retire and leave it no earlier than the first quarantine allows, and
       no tag may be lent after the release (DR-87). A copy of the timer wheel whose hand
       moves on instead of going back when the expiry queue is full was run against
       ``revisit_when_queue_full`` by hand, and the test failed it (ten expiries about 500
       cycles late). ``prescaler_write_mid_tick`` was run by hand on the wheel before DR-69,
       which loaded a new period only at the end of a tick, and failed at its first write
     - written
   * - Outbound read engine (``dv/unit/link``)
     - ``random_reads``, ``directed_reads``, ``throughput``, ``reset_in_traffic``,
       ``cfg_writes``, ``piece_limit_follows_tags``. A copy of the cutter that ignored the
       piece limit was run against the bench by hand, and ``piece_limit_follows_tags`` and the
       random tests failed it
     - written
   * - Outbound write engine (``dv/unit/write``)
     - ``directed_bursts``, ``sparse_strobes``, ``random_traffic``, ``early_b``,
       ``b_backpressure``, ``throughput``, ``containment_mid_burst``, ``cfg_writes``,
       ``spec_examples``, ``reset_in_traffic``, ``outputs_ignore_inputs`` on the 512-bit build,
       and ``directed_bursts``, ``sparse_strobes``, ``random_traffic`` and ``throughput`` also on
       the 256-bit build
     - written
   * - Receive parser (``dv/unit/link``)
     - ``random_tlps``, ``random_tlps_wide``, ``back_to_back``, ``reset_in_traffic``, with
       completions, requests, messages, poisoned and malformed TLPs sorted into their paths, and
       ``late_faults`` and ``late_faults_wide``, with requests whose payload ends early or late
       or whose middle beat is short, so the fault shows only after sop, and
       ``peer_reads_hold_credits`` (DR-74), 32 peer reads that the router does not take never
       hold the stream, and each returns its header credit only when the router takes it, and
       ``gaps_for_reassembly`` and ``gaps_for_reassembly_wide`` (DR-90), where random event
       reports and spill doubt meet a stream of every kind of TLP, and ``rx_ready_o`` is checked
       in every cycle against the gap rule of the interface specification
     - written
   * - Inbound engine, completer and DMA master (``dv/unit/inbound``)
     - ``reads_every_size`` (every size class and alignment, MPS 128 to 512, checked for RCB 64
       and 128), ``writes_and_reads`` (byte enables, zero-length reads and writes, reads after
       writes), ``read_byte_enables`` (every single-DW enable pattern, sparse and zero-length
       ones included, and every first and last enable pair of longer reads),
       ``messages_in_posted_order``, ``error_messages_on_arrival`` (error messages behind
       writes whose AW is held are reported two cycles after their last beat, records later),
       ``record_withdrawn_at_containment`` (a record on offer to a held stream in the first
       cycle of containment), ``unsupported_and_malformed``, ``axi_errors``,
       ``axi_decerr``, ``containment_with_dma_in_flight``, ``reset_in_traffic``,
       ``throughput_64``, ``throughput_512``, ``throughput_4096``, ``throughput_4096_mps128``,
       ``write_throughput_128``, ``write_throughput_512``, ``dma_weights``,
       ``posted_pass_blocked_reads``, ``posted_queue_fills`` (both posted queues fill behind a
       record that the message unit holds off, every write inside the advertised posted credits
       is taken and none is lost), ``write_depth_slow_b_128``, ``_256`` and ``_512`` (B 533
       cycles after the last W beat), ``ordered_writes_two_slaves`` and
       ``unordered_writes_two_slaves`` (a flag on a fast slave against its data on a slow one,
       with ``WRITE_ORDER`` set and clear), ``ordered_write_throughput``,
       ``ordered_write_throughput_one_granule``, ``ordered_write_throughput_4k_granule``,
       ``slot_reads_alternating_512``, ``slot_reads_alternating_4096`` (two slaves 100 cycles
       away), ``slot_reads_two_slaves`` (one slave 2,000 cycles late),
       ``ar_refused_holds_ports`` (a slave that holds 16 reads refuses port 0's 17th AR, and
       port 1's reads wait behind it) and ``contain_slow_read_release`` on the 512-bit build,
       and ``reads_every_size``,
       ``writes_and_reads``, ``axi_errors``, ``error_messages_on_arrival``, ``throughput_4096``
       and ``slot_reads_two_slaves`` on the 256-bit build. Two ports share the DMA master. Host memory is cocotbext-axi's
       ``AxiRam`` with random pauses on all five channels, or for the tests with slaves in
       their names a model of two slaves interleaved by granule behind an interconnect that
       either keeps one ID at one slave at a time or sends one ID to both and only puts B back
       in order. A model of the completion queue grants reservations and checks that none is
       exceeded or left over
     - written
   * - Credit manager (``dv/unit/link``)
     - ``credits_wrap``, ``infinite_and_link_down``, ``receive_overflow``, ``reset_in_traffic``,
       ``old_link_debt``, ``debt_example``, ``reads_held_over_link_cycle``,
       ``queues_full_over_link_cycle``, ``link_held_while_short``
     - written
   * - NP queue and transmit arbiter (``dv/unit/link``)
     - ``credits_withheld``, ``posted_barrier``, ``random_traffic``, ``reset_in_traffic``
     - written
   * - Ordering queues, transmit arbiter and credit manager (``dv/unit/order``)
     - ``random_traffic``, ``ro_and_ido``, ``steady_posted_fairness``,
       ``credits_withheld_per_class``, ``credit_stall``, ``containment_discard``,
       ``containment_cut``, ``weighted_sources``, ``reset_in_traffic``, ``reservation_unused``
       (peer source) and ``completion_grant_registered`` (the inbound engine's grant up with
       nothing shown and one take a cycle, a peer grant one cycle after its request), on the
       512-bit and the 256-bit build. Every cycle the bench checks both grants against the
       rules of the completion reservation
     - written
   * - Port error log and containment (``dv/unit/contain``)
     - ``error_records``, ``contain_triggers``, ``flush_walk``, ``release_rules``,
       ``event_records``, ``flush_slow_taker``, ``release_behind_issue`` and
       ``issued_piece_flushed_at_once`` on a 32-tag build, and ``flush_walk`` also on a
       256-tag build (``regress``). ``release_behind_issue`` lets the queues empty from 3 cycles
       before to 3 cycles after a piece takes a tag while RELEASE is pending, and the release
       must wait for that piece's flush. In ``issued_piece_flushed_at_once`` pieces issue one
       at a time while the port is contained, and each must be flushed within 8 cycles. In ``flush_slow_taker`` received packets hold the reassembly
       engine's event slot for 4 to 16 cycles at a time, so flushes wait at the walk. Every
       waiting tag must still be flushed, within 20·``tags`` + 16 cycles instead of the
       specification's 4·``tags`` + 16, and a second episode must stay contained for more than
       2^16 cycles until its release
     - written
   * - Peer-to-peer router (``dv/unit/p2p``)
     - ``decode_windows``, ``forward_every_pair``, ``congested_egress_weights``,
       ``peer_read_reserve``, ``peer_read_target_dies``, ``timeout_byte_enables`` (the CA
       answer of a timed-out read carries the Byte Count of its enables, sparse and zero-length
       ones included), ``requester_contained``, ``table_full``, ``table_target_dies``,
       ``tag_reuse_after_timeout``,
       ``bad_last_beat``, ``completer_error_status``, ``disabled_pairs``,
       ``containment_source_and_target``, ``containment_fence_cycles``, ``reset_in_traffic``,
       ``register_block``, ``random_traffic`` on four-port builds of 512 and 256 bits. The pytest
       ``test_read_table_guard`` elaborates the peer read table of a 32-tag build with Verilator
       and slang and expects 64 entries to pass and 65 to be refused with the guard's message.
       Verilator reports the guard as a ``USERERROR`` warning, which the ``-Wno-fatal`` of the
       simulation builds lets through, so the refusal rests on ``make lint`` and slang
     - written, passing
   * - Message and interrupt unit (``dv/unit/msg``)
     - ``intx_aggregation``, ``record_backpressure``, ``intx_held_stream``,
       ``event_fields_at_offer`` on one-, four- and eight-port builds. The last two check every
       offered record against the offer rule of Messages and interrupts: an INTx record's level
       two cycles back, an event handed over in the cycle before its offer, and no pin left
       differing while nothing is offered
     - written, passing
   * - Host front end and registers (``dv/unit/host``)
     - ``test_decode``, ``test_local_beats``, ``test_per_id_rule``, ``test_merge_round_robin``,
       ``test_merge_urgent``, ``test_random_traffic``, ``test_registers``, ``test_statistics``,
       ``test_write_decode``, ``test_write_routing``, ``test_write_b_order``,
       ``test_write_cfg_then_mem``, ``test_error_counts``, ``test_read_side_buffer``,
       ``test_read_queue_full``, ``test_contained``, ``test_reset_mixed``,
       ``test_random_mixed``, ``test_held_ids``, ``test_read_queue_stress``,
       ``test_contained_while_offered``, ``test_contained_read_waits_past_release``,
       ``test_held_release_meets_read``, ``test_release_meets_reads_random``,
       ``test_read_queue_room_after_offer``, on the default build and on 8 ports, 256 bits and
       12-bit IDs
     - written
   * - Register header (``dv/unit/host``)
     - ``test_register_header.py`` reads every table of the register map and every define of
       ``tcl_rc_regs.h``. It fails when a register, field, reset, counter, error kind or
       interrupt record field has no define of equal offset, shift, mask or value, when the
       header defines anything else, or when a table line does not parse. The C compiler
       checks the matching values again, and planted faults in a scratch header show that the
       comparison fails. In Python without a simulator
     - written, passing
   * - Common blocks (``dv/common``)
     - FIFO, skid buffer, prefetch buffer, RAM wrappers, realigner, arbiters, counters and reset
       synchronizer, as the common blocks document lists. ``fifo_wrap`` runs each FIFO build
       without clears until both pointers have wrapped twice, and two of the RAM builds read
       through the prefetch buffer, one with a narrow front. ``ram_read_after_write`` reads
       every RAM build one and two cycles after each write while the next write goes to the
       neighbouring word, which shares a row in the packed register file builds. The prefetch buffer's tests check
       every cycle that its read starts from the words held and on their way alone and that the
       head is the oldest word held, with the whole word in the front and with a 5-bit front,
       and with clears at random in ``prefetch_clear``
     - written
   * - Error and containment model (``dv/model``)
     - ``test_containment_model.py`` (severity reset, mask, messages, flush answers, local
       answers, release rule, reads accepted as the release falls and reads the port takes
       after it, reads of one ID held behind its local answers across a release, writes
       answered SLVERR just before the release, a release held by a device write waiting on
       AW, and a flushed tag against ``TAG_LIMIT`` with the link kept up and taken down) and
       ``test_inbound_model.py`` (the completer splitting checks), in Python without a
       simulator
     - written, passing
   * - Peer-to-peer model (``dv/model``)
     - ``test_peer_model.py`` (register masks, decode priority and own windows, forwarding
       unchanged and in order, a disabled pair, completion checks, the timeout window, answers
       for a contained target and drops for a contained source), in Python without a simulator
     - written, passing
   * - Read request order of the model (``dv/model``)
     - ``test_read_order_model.py`` (a read of another ID passing a held read with an identical
       MRd, a held read sent before its hold ends, reads of one ID out of AR order, identical
       MRds given to the read that reached the port first, reads of two IDs that were never
       held in and out of AR order, identical MRds at a hold's end in both orders, with a
       second piece, with identical data and a reused tag, and well before the hold's end, a
       read accepted beside 1 and 31 held reads, reads accepted 2 and 1 cycles before a
       releasing RLAST and 29 and 30 cycles after it, a posted write that a held read must
       follow, and a read that times out in the non-posted queue, answered with error beats
       from T-1 ticks after it reached the port and never earlier, whose MRd must still leave
       and whose completion is then unexpected, and ``TAG_LIMIT`` with a quarantined tag and
       with a tag whose last beat waits in the R output buffer), in Python without a simulator
     - written, passing

The router's testbench plays the receive parsers of four ports, a device below each port that
answers every forwarded read with completions cut at random RCB boundaries, and each port's
ordering queues, including the completion line reservation. Its model decodes the windows,
expects every TLP unchanged and in order per source and egress pair, computes the worst-case
lines of each read, and builds the answers for failed reads with cocotbext-pcie's ``Tlp``
class. A completion beat sent without a reserved line fails the test, and so does a first beat
of a write or a forwarded completion that leaves in a cycle in which its source or its egress
port is contained. ``containment_fence_cycles`` contains and releases ports at random under
writes, reads and completions for 4,000 cycles to reach that rule in every cycle. In
``congested_egress_weights`` two sources send 32-byte writes to a port that takes a beat in
half of the cycles, and over 600 cycles the second source got 150 of 301 TLPs with weights 1:1
and 262 of 300 with weights 1:7, against shares of 0.5 and 0.875 from the weights (the test
allows 0.03).

The write engine's testbench checks every MWr against TLPs that its own model builds with
cocotbext-pcie's ``Tlp`` class, header and payload byte for byte, and checks ``seq_last``,
``posted_take``, B and the configuration records. Its ``throughput`` test streams 24 bursts of
4 KB with full strobes and no backpressure and counts posted beats from the first to the last.
In every cycle of ``outputs_ignore_inputs`` the bench drives its inputs, scrambles all of them
three times before the next clock edge and puts them back, and each output must stay where it
was. The traffic fills the buffer, holds B and answers configuration writes, so AWs wait and
answers arrive under the probe. On the RTL before DR-61 the test failed on
``cfg_wr_done_ready_o`` and, with that path fixed alone, on ``wr_req_ready_o``.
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
streams and on credits. Tests marked ``regress`` are left out of ``make test`` (see CI and
regression). The build column names the configuration (default is 4
ports, 512 bits, 256 tags, 64 KiB and 8 ID bits, small is 2 ports, 256 bits, 32 tags, 8 KiB and 4
ID bits, min is the same with 1 port, one-port is the default with 1 port, and large is 8 ports,
512 bits, 1024 tags, 256 KiB and 12 ID bits).

The large build gets two short runs in ``make test``, ``smoke`` and
``eight_bit_tags_exhausted``. It took 8 minutes 10 seconds to
compile with two jobs and full optimisation, so its C++ is now compiled with ``-O0`` (see CI and
regression). The min, one-port and small builds run ``smoke`` and the tests of the table Tests
on other builds below.

CI runs the top-level tests of the CI set on seed 1. On the default build, ``read_basic``, ``registers``,
``contain_trigger_basic``, ``dma_read_sizes``, ``msi_after_dma_write`` and ``write_bursts``
were also run on seeds 7 and 11 and passed, as were ``device_read_after_own_write``,
``msix_records``, ``record_backpressure``, ``err_messages``, ``intx_overlap``,
``dma_completion_order``, ``reset_traffic`` and ``dma_reset_traffic`` on both seeds.
``reset_write_traffic`` passed on seeds 1, 7 and 11. Other
seeds change the random initial state as
well as the traffic, so they are how a dependence on initial values shows up.

A run of one build and seed must repeat cycle for cycle, so no test may steer by anything that
follows the memory layout of the simulator's Python process. In particular, a table of TLPs or
requests that lives through a test is keyed by the object itself rather than by ``id()``,
because a new object can take the address of a freed one and find that one's entry.

.. list-table::
   :header-rows: 1
   :widths: 30 45 10 15

   * - Test (``dv/top``)
     - Covers
     - Build
     - Status
   * - ``smoke``
     - A few reads end to end, and on the large build 280 reads outstanding on one port with
       ``TEN_BIT_TAGS`` set, so that some must use tags above 255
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
       unaligned beats. At MRRS 1024, 2048 and 4096 ``TAG_LIMIT`` is lowered to 64, 32 and 16,
       so the piece limit lets the cut follow MRRS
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
   * - ``held_read_same_bytes``
     - A read held by the per-ID target rule and a later read of another ID ask one port for the
       same bytes. The later read's MRds leave first and the held read's identical MRd only
       after the RLAST that ends its hold
     - default
     - written
   * - ``held_read_behind_queued_reads``, ``held_read_released_before_queued_read``
     - Port 1 sends nothing while 20 reads wait in its non-posted queue and read list. A held
       read and a read of another ID then wait for it, the second one accepted before or after
       the RLAST that ends the hold, and the one that joined the list first sends its MRd first
     - default
     - written
   * - ``held_read_with_full_read_queue``
     - 32 held reads fill the read queue, and the host offers a read of another ID before one
       of them is released. AR takes it only after the release, and the released read's MRd
       leaves first
     - default
     - written
   * - ``held_read_with_31_waiting``
     - The same with 31 held reads, so the read of another ID takes the last entry before the
       release and its MRd must leave ahead of the released read's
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
     - UR returns all-ones with OKAY, CA, and CRS with software visibility on and off. A read
       whose re-issue delay outlasts its timeout fails in the delay with error beats and is
       never sent again
     - default
     - written
   * - ``cfg_endpoint``
     - A cocotbext-pcie endpoint behind the adapter answers configuration and memory reads
     - default
     - written
   * - ``cfg_write_timeout``
     - Three configuration writes whose completions the device never sends, each of which
       must time out and get SLVERR on B
     - min
     - written, fails (see Known issues)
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
     - 128 tags expiring in one tick under full-rate completion traffic. A lone read that
       times out first places the ticks, and the 128 reads are issued right after the latest
       tick it allows, with a tick of four times the tag count, so they share one deadline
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
   * - ``tag_limit_with_quarantine``
     - ``TAG_LIMIT`` 2 and the shortest tick. A read whose completion is lost times out, and
       one-beat reads stream behind it. While its tag is quarantined they may hold only the
       other tag, and at least three MRds must leave in that time
     - default
     - written
   * - ``tag_limit_one_stream``, ``tag_limit_two_stream``
     - ``TAG_LIMIT`` 1 or 2 and 96 one-beat reads of four IDs, answered by the device after a
       fixed 120 cycles. A monitor pairs the MRds on the transmit stream with the completions
       taken on the receive stream and reports a tag sent again before the completions of its
       last use have ended, or more MRds waiting than the limit, and the limit must be reached.
       Every read must return the device's bytes with OKAY and its first R beat within 8
       cycles of its final completion beat, plus one cycle for each R beat of another read in
       between. The turnaround from a read's final completion beat to the MRd that the limit
       held back must stay within 404 cycles, because the R target of the requirements lets
       each of 256 tags carry its 4 beats in at most 1204 cycles, of which the device takes
       800. The test prints the turnaround, 11 cycles on ``6922fcb``
     - default, min
     - written
   * - ``eight_bit_tags_exhausted``
     - ``TEN_BIT_TAGS`` clear and ``TAG_LIMIT`` 0 on a build of 1024 tags. The device holds
       every completion while one-beat reads of 16 IDs take tags 0 to 255 on port 0 and four
       more wait, so ``TAGS_OUT`` must read 256 and no further MRd may leave. The device then
       answers the head read of one ID. Exactly one MRd must follow, for the first waiting
       read, with the freed tag and after its completion, within the 404 cycles of
       ``tag_limit_one_stream``. Once the rest are answered, every read must return the
       device's bytes with OKAY in per-ID order, no MRd may carry a tag above 255, and at most
       256 MRds may wait at once
     - large in CI, one port of 256 bits with 1024 tags, 256 KiB and 8 ID bits in regress
     - written
   * - ``cpl_to_r_latency``
     - Cycles from the final completion beat to the first R beat of reads of 1 to 16 beats
       sent one at a time to every port, with completions split at RCB and whole. The model's
       latency check must take every piece that the test measures
     - default
     - written
   * - ``cfg_write_beside_one_beat_reads``
     - One-beat reads of other IDs beside a configuration write on port 0, each against the
       latency target. The write's completion passes its barrier and four reads complete in
       consecutive cycles from 1 to 4 cycles later, or in the same cycle on port 1. Then the
       write waits at the barrier of a device write whose B is held, its completion 0 to 4 or
       40 cycles before the B, and the reads, with RO, complete from 3 cycles before the B to
       6 after it. Data, R order and the write's B after the device write's B are checked too.
       It measured 9 cycles before configuration writes were answered beside the ready FIFO
       (DR-62) and 8 after, the worst of 220 reads
     - default
     - written
   * - ``barrier_release_beside_commit``
     - A one-beat read held at the barrier of a device write, its completion 0 to 4 or 40
       cycles before the write's B, and a one-beat read of another ID with RO that completes
       from 3 cycles before the B to 6 after it, against the latency target. Then four such
       reads in consecutive cycles, of which those behind the released read's R beat may
       start later, but never while R is idle. The held read returns only after the B
     - default
     - written
   * - ``posted_right_after_completion``
     - A 64-byte host read whose completion is received in cycle t, and a one-beat device
       write received in t+1, t+2 or t+3 while host memory holds AWREADY for 600 cycles, or an
       ERR_COR message in t+1 or t+2. Only a posted request received before the completion may
       hold the read, so every read is checked against the latency target
     - default
     - written
   * - ``two_cell_completion_then_read``
     - A read of ID 1 waits behind an earlier read of its ID, and its one CplD of 5 to 14 DWs
       crosses a 64-byte cell boundary (8 DWs at Lower Address 0x30 first). A 64-byte read of
       ID 2 completes in the next cycle and must keep the latency target
     - default
     - written
   * - ``posted_after_completion``
     - A one-beat read answered by one completion, and a device write (its B held by host
       memory for 600 cycles) or an ERR_COR message received 1 to 4 cycles after the
       completion. The read must keep the latency target and, for the write, return before
       the write's B, because only posted requests received before a completion hold it
     - default, min
     - written
   * - ``spill_beside_one_beat_read``
     - A read of ID 1 behind a held read of ID 1, answered by one completion whose last row
       spills into a second cell row (8 DWs at offset 0x30 among five shapes), and a one-beat
       read of ID 2 whose completion beat follows in the next cycle. The one-beat read must
       keep the latency target, and the data of all three reads is checked
     - default, min, one port with 1024 tags
     - written
   * - ``expiry_beside_one_beat_read``
     - A read of ID 1 whose completion never comes expires behind an open read of ID 1 that
       was issued with a longer timeout, and the only completion of a one-beat read of ID 3 is
       placed from two cycles before to two cycles after the first cycle in which the expiry
       could take the reassembly engine's input slot, aimed from the timer wheel's hand and
       tick. The aim counts from the beat's offer on the receive stream, because the gap left
       for the expiry can hold it for a cycle. The open read is answered
       after the expiry, so no error beat takes R, and the one-beat read must keep the latency
       target in every trial
     - min
     - written
   * - ``spill_beside_read_buffer_nearly_full``
     - Reads of ID 1 fill the buffer behind an open read of ID 1 until 8 cells are left. A read
       of ID 1 of two 16-byte beats at offset 0x30 is answered by one CplD of 8 DWs whose last
       row spills into a second cell, and a one-beat read of ID 2 issued 0 to 2 cycles after
       it completes 1 or 2 cycles later, not counting the cycle that ``rx_ready_o`` leaves
       empty behind the spill. The one-beat read heads its ID and must keep the latency
       target. On builds of more than 256 tags it sets ``TEN_BIT_TAGS``, because 256 tags of
       1 KiB pieces cannot hold a 256 KiB buffer within 8 cells of full
     - default, min, and the one-port 256-bit 1024-tag build in ``make regress``
     - written
   * - ``expiry_among_completion_stream``
     - A read of ID 1 issued with a timeout of 2 ticks gets no completion and expires behind an
       open read of ID 1, while one-beat reads of every other ID, one outstanding per ID,
       complete in nearly every cycle (about every third cycle on the min build, which runs
       rounds until the expiry windows have held 1000 completions). Every read of the stream
       that the model's latency check binds must keep the target
     - default, min
     - written
   * - ``spill_with_two_banks_free``
     - Reads of ID 1 fill the buffer behind an open read of ID 1 until 3 or 4 cells are left
       unreserved, which ``CELLS`` must show. The banks then hold 4 or 5 free cells, so fewer
       than three of them can hold two, wherever the cells were placed. A read of ID 1 is
       answered by one CplD of 32 bytes at cell offset 0x30, 0x38 or 0x3C whose last row
       spills into a second cell, and the completion of a one-beat read of ID 2 is offered in
       the next cycle, which the receive parser may refuse once to leave the spilled row its
       slot. The one-beat read heads its ID and must keep the latency target from the cycle
       its completion is taken. ``TEN_BIT_TAGS`` is set on builds of more than 256 tags, as in
       ``spill_beside_read_buffer_nearly_full``
     - default, min, and the one-port 256-bit 1024-tag build in ``make regress``
     - written
   * - ``crs_reissue_among_completion_stream``
     - A configuration read of ID 1 meets CRS with ``CRS_RETRY.DELAY`` 0, and one-beat reads of
       other IDs complete in every cycle from two cycles before the CRS completion to 6, 8, 10
       or 12 cycles after it. Every read of the run must keep the latency target or start in
       the cycle after the R beats of the reads that completed before it. The re-issue is
       answered and the configuration read returns OKAY
     - default, min
     - written
   * - ``registers``
     - Reset values, access types, PSLVERR, counters and gauges of the global, port, peer and
       error blocks (the DMA and MSI windows, ``DMA_WEIGHT``, ``PEER_ENABLE`` and ``PEER_WEIGHT``
       included), writes of all-ones and zero to every empty word of each block followed by a
       read of every register, W1C of ``ERR_STATUS`` and ``ERR_FIRST`` after an unexpected completion, and the
       traffic counters after reads and writes on port 0, predicted by the model from the TLPs
       on the link. The effect of ``ORDER_WEIGHT`` needs peer traffic and is covered by the
       ordering unit test only
     - default
     - written
   * - ``register_holes``
     - The global holes from 0x080 to 0x0E0 read zero with PSLVERR and a write of zero there
       changes nothing, so device writes still reach host memory. Then every hole of the four
       blocks and a sample above them is written with ones, and every register still reads as
       the model has it
     - default
     - written
   * - ``r_busy_many_ids_one_port``, ``r_busy_many_ids_all_ports``,
       ``r_busy_one_id_one_port``, ``r_busy_one_id_all_ports``
     - R-busy target with many IDs and with one ID
     - default
     - written
   * - ``r_busy_one_id_one_port_64_bytes``
     - R busy with 64-byte reads of one ID on one port (one-beat pieces) under the target's
       other conditions, against the same 85%
     - default
     - written, fails (see Known issues)
   * - ``mrrs_throughput_128``, ``mrrs_throughput_256``, ``mrrs_throughput_512``,
       ``mrrs_throughput_1024``, ``mrrs_throughput_2048``, ``mrrs_throughput_4096``
     - Link throughput at 2 us device latency for every MRRS, each against 97% of the link
     - default
     - written, ``mrrs_throughput_128`` fails (see Known issues)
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
   * - ``completion_credits_ro``
     - Device reads answered while the link partner holds back completion credits, with a host
       write leaving meanwhile. Then a host write waits for posted credits, and the completion
       of a device read with RO passes it while completions without RO, or with IDO and the
       host writes' own ID, leave only after it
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
   * - ``decode_error_same_cycle``
     - An MRd outside the DMA window and an IORd sent 0 to 15 cycles apart, so that at some
       spacing the inbound engine and the parser report in one cycle. Every pair must add
       exactly 2 to ``DECODE_ERROR`` and to the ``UNSUPPORTED_REQ`` count, and the run fails
       if no spacing made the two reports meet
     - written, passing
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
     - Reset while devices read and write on every port and the host reads, with host memory
       holding AR so that device reads wait on the DMA master, then a host read and a device
       write
     - written
   * - ``dma_rx_overflow``
     - Posted writes beyond the advertised credits with AW held are a fatal RX_OVERFLOW
     - written
   * - ``dma_link_cycle_credits``
     - Device writes queued with AW held when the link goes down. After the release no release
       of them is reported, every write of the new link within the advertisement and the
       releases reported since link up is taken without a stall, and the next one is an
       RX_OVERFLOW (default and min builds)
     - written
   * - ``dma_link_cycle_uncontained``
     - The same with ``LINK_DOWN`` masked, so the old writes are still queued when the link
       comes up. The advertisement is the table less the old writes not reported before the
       fall, the new partner sends all of it at once without a stall on ``rx_ready_o``, and
       once host memory takes writes every old and new write is reported. The first write
       past the new link's credits is then an RX_OVERFLOW (default and min builds)
     - written
   * - ``dma_link_cycle_reads_held``
     - ``LINK_DOWN`` masked and AR held, 24 one-DW device reads wait in the port when the link
       goes down for 60 cycles. The new link advertises 32 non-posted headers less the old
       reads not reported before the fall, and its partner sends that many one-DW reads and
       then a one-DW write. None of them meets a low ``rx_ready_o``,
       the write reaches AW within 300 cycles while AR is still held, and every read returns
       memory's data once AR is taken (default and min builds)
     - written
   * - ``dma_link_cycle_writes_held``
     - The same for posted credits. 24 writes of 64 bytes wait with AW held, the new link
       advertises the table less the writes not reported before the fall, and its partner
       sends its whole advertisement and then a read without an overflow or a stall. Every write lands and the read returns
       memory's data once AW is taken (default and min builds)
     - written
   * - ``dma_link_cycle_credit_hold``
     - ``LINK_DOWN`` masked, MPS 512 and AW held, device writes of 128 bytes use every posted
       credit, so 64 are queued when the link goes down. The link comes up without a hold,
       advertising 1 posted header and 32 posted data credits, and a 512-byte write within them
       is taken with ``rx_ready_o`` high. After a second such link cycle with an 80-byte write,
       549 posted data credits are held, and at the next fall ``link_disable_o`` stays high for
       300 cycles without containment while the partner wants the link up. Once host memory
       takes AW the link comes up and every write lands (default and min builds)
     - written
   * - ``dma_link_cycle_credit_hold_reads``
     - ``LINK_DOWN`` masked and AR held, the device sends 4 KiB reads up to its non-posted
       credits on each link while the link goes down and up again. Each new link advertises 32
       non-posted headers less the held reads but at least one, until more than 35 are held.
       At the next fall ``link_disable_o`` must stay high for 20,000 cycles without
       containment while the partner wants the link up. The interface specification bounds
       neither the hold nor the wait for host memory, so the test then lets AR go, and the
       link must come up, every read must return memory's data and a new write and read must
       be served (default, small and min builds)
     - written
   * - ``rx_overflow_after_link_cycle``
     - Twelve device writes wait with AW held when the link drops. ``RELEASE`` is written, and
       the port must stay contained for two clean passes of the walk while host memory holds
       the write on AW. The writes then drain while the link is down, and the link comes back
       with AW held again. No posted credit of the old link is released
       after link up, and the TLP after the 64 credits of the new link and those released since
       is an RX_OVERFLOW, with ``link_disable_o`` five cycles after its sop beat
     - written
   * - ``dma_backpressure``
     - Device reads, writes and INTx on every port with random backpressure on every DMA
       master channel and on the record stream
     - written
   * - ``dma_throughput``
     - Completion stream busy for 512-byte and 4 KB device reads, W busy for device writes of
       MPS bytes, then reads and writes on every port at once. Also run on the small build
     - written
   * - ``dma_throughput_four_ports``
     - DR-25, four ports stream 48 reads of 4 KB each at once with equal DMA weights. Over the
       middle half of the R beats the master must carry at least 95% of 34.1 GB/s, and each
       port 8.5 GB/s within 10% (``make target-dma-throughput``)
     - written, passing (34.1 GB/s on the master and 8.53 GB/s on each port, ``regress``)
   * - ``device_read_after_own_write``
     - A device read behind its own write waits for the write's B, also with RO and with IDO
       from another function, and returns the new bytes while another port is served. A
       zero-length read behind a write is answered only after the write's B
     - written
   * - ``dma_completion_order``
     - Reads of several sizes, zero-length reads and I/O reads on one port with R throttled:
       every request is answered, the completions of each leave in address order, and those of
       different requests may pass one another
     - written
   * - ``dma_slow_slave``
     - DR-22 and DR-23 on host memory of two slaves (``TwoSlaveMemory``), one answering reads
       after 2,000 cycles and one after 100. Ports 0 and 1 stream 512-byte reads to the fast
       slave, alone and then while port 0 has a 4 KB read and port 2 three at the slow one.
       Each port's rate must stay within 5% of its rate alone, and every completion is
       checked against memory
     - written, passing (45.6% and 45.3% alone, 45.3% and 50.2% with the slow reads)
   * - ``dma_throughput_two_slaves``
     - DR-22, 4 KB reads alternating between two slaves at 100 cycles of latency fill the link
       (``make target-dma-throughput``)
     - written, passing (100.0%)
   * - ``dma_throughput_write_round_trip``
     - DR-26, device writes of MPS bytes at MPS 128, 256 and 512 to one slave whose B comes 533
       cycles after the last W beat fill the link (``make target-dma-throughput``)
     - written, passing (100.0% at each MPS, up to 269 writes waiting for B)
   * - ``dma_ordered_write_poll``
     - DR-21 on host memory that sends one ID's writes to two slaves at once, the data slave
       2,000 cycles slow. A reader polls a flag written after 512 bytes of data in the next
       granule. With ``WRITE_ORDER`` clear the flag must show first, which shows that the
       memory reorders, and with it set the flag must never show before its data
     - written, passing
   * - ``dma_throughput_write_order``
     - 512-byte writes to consecutive addresses over two slaves interleaved at 4 KB with a B
       round trip of 533 cycles, with ``WRITE_ORDER`` clear and set, printed beside the link
       rate and the cost of one round trip per granule (no stated target)
     - written
   * - ``intx_after_dma_write``, ``intx_levels``
     - DR-5, the INTx record after the write's B, and INTx levels ORed across ports and
       dropped by containment
     - written
   * - ``intx_overlap``
     - INTA to INTD from every port in random overlap, with the record stream free and then
       throttled: records alternate from assert and follow the OR of the port levels
     - written
   * - ``intx_held_stream``
     - DR-44 and DR-46. INTx changes behind a held INTx record, behind a pin's own held record
       and with nothing on offer, each pin's records as the INTx record model decides
     - written, passing
   * - ``event_records_held_stream``
     - DR-45 and DR-46. With ``STATE_IRQ`` set and an INTx record held, a port reaches contained
       and sends one containment record with the state the model gives, and an ERR_COR event
       record carries the severity written while it waited
     - written, passing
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
   * - ``posted_mix_backpressure``
     - Device writes of 64 and 128 bytes, MSI writes and ERR_COR messages in random order on
       two ports (one on the min build), each device sending whenever the posted credits it
       was advertised and released allow. AW, W and B of host memory and ``irq_ready_i`` are
       held in random runs, so that the posted queues fill, drain and refill. Every record
       must be taken after the B of every write its port received before it, the records of
       each port keep its order, every write lands, each posted TLP is reported on
       ``fc_release_o`` once, in arrival order and after its last beat, with one header and
       its data credits, and ``rx_ready_o`` never refuses a beat. The test fails unless some send
       waited for credits, the record stream was held and some record arrived before the B
       that it had to wait for. Also run on the min build
     - written
   * - ``err_messages``
     - ERR_COR, ERR_NONFATAL and ERR_FATAL from several functions below every port: records
       in port order, the error log, and containment on ERR_FATAL only with ``FATAL_MSG`` set.
       A message behind a device write is logged at once and recorded after the write's B
     - written
   * - ``err_message_behind_held_writes``
     - One port with AWREADY held low and five MWr ahead of each message. ERR_COR and
       ERR_NONFATAL are in the error block 60 cycles later with no record yet, and their
       records follow once AW is free. ERR_FATAL with ``FATAL_MSG`` set starts containment
       within 60 cycles, and its record still leaves. Default and min builds
     - written
   * - ``err_message_logged_behind_held_aw``
     - ERR_COR, ERR_NONFATAL and then ERR_FATAL from one device, each behind five device writes
       that host memory holds at AW. 24 cycles after the message's last beat its
       ``ERR_COUNT`` must have counted it, its ``ERR_STATUS`` bit must be set and ``ERR_FIRST``
       valid, and ERR_FATAL must have raised ``link_disable_o``, while no record of it has
       left. Once AW is free the record follows. Also run on the min build
     - written
   * - ``msg_withdraw_on_contain``
     - Three MSI writes, and then Assert_INTA, an MSI write and ERR_COR, each queued behind a
       held record stream when software contains their port. The block's assertions must allow
       the inbound engine to withdraw the records still waiting. The record on offer at the
       trigger must leave first and unchanged once ``irq_ready_i`` rises, the port's MSI and
       error records that leave must be the ones sent and in their order, the ERR_COR record
       must leave (checked by the model), and after the
       release a device write and an MSI write of the port must go through. Also run on the
       min build
     - written
   * - ``msg_offer_stable_on_contain``
     - ``irq_ready_i`` is high in a quarter of the cycles while the devices below ports 0 and 1
       send MSI writes, INTx messages and ERR_COR, and port 0 is contained 0 to 38 cycles after
       them, twenty episodes. A record on offer must stay on the stream unchanged until it is
       taken, no MSI record may be taken twice or be one no device sent, none of port 1's may be
       lost, and every ERR_COR whose first beat was taken with ``link_disable_o`` low must be
       forwarded (default and small builds)
     - written
   * - ``err_message_before_link_disable``
     - ERR_FATAL and then eight ERR_COR back to back from their own requester IDs, so that
       ``link_disable_o`` rises while the ERR_CORs arrive. Every ERR_COR taken before the rise,
       one of them in the cycle before it, must be counted in ``ERR_COUNT`` and forwarded as an
       ``IRQ_ERR_COR`` record, and every later one counted in ``LATE_DROPPED`` only. Min build
       only
     - written
   * - ``peer_write_basic``
     - MWr from a device below port 0 to the windows of ports 1, 2 and 3, MWr32 and MWr64, each
       leaving its egress port unchanged, the lowest port winning an overlap, and a write to the
       device's own port's window taken as no peer request
     - written
   * - ``peer_read_basic``
     - MRd of 4 to 4096 bytes to three ports, forwarded unchanged, and their completions back
       unchanged to the port whose bus range holds the requester, two requester IDs with one tag,
       and 36 slow reads of which at most the 32 of the table are outstanding at once
     - written
   * - ``peer_read_reserve``
     - DR-2, four 4 KiB peer reads from port 1 to port 2 while port 1's posted head has no
       credits, so its completions cannot leave. Port 2's host reads and device writes go on,
       and every completion arrives once port 1 moves
     - written
   * - ``crossed_peer_reads``
     - The devices below ports 0 and 1 each send 24 MRds of 4 KiB to the other port, within
       their credits, so each direction has one read forwarded at a time and its completions
       must pass the peer reads waiting on the same receive stream. Every read returns 4096
       bytes without a timeout within 20,000 cycles, and a host read and a device write of
       each port are answered while the reads wait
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
   * - ``peer_ro_ido``
     - Posted writes waiting for credits on three ports. Peer reads with IDO pass the host write
       on the target port, their completions with IDO or RO pass the host write on the
       requester port, and a device read's completion with IDO passes a waiting peer write. A
       plain peer read and its completion leave only after the writes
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
   * - ``peer_contain_sweep_write``, ``peer_contain_sweep_read``,
       ``peer_contain_sweep_completion``
     - Port 0 is triggered and released once per TLP, with the sop beat of a 256-byte peer
       write, a peer read or a 256-byte completion for a peer read of port 1 placed at every
       cycle from a few cycles before the whole TLP precedes the rise of ``link_disable_o`` to
       3 cycles after it (from 25 cycles before for reads). A TLP with a beat taken at or after
       the rise must never reach port 1, none may reach it twice or changed, and
       ``LATE_DROPPED`` of port 0 must rise by one exactly when the sop beat came at or after
       the rise. Each peer read of port 1 gets exactly one answer, the whole completion or
       the router's UR for its 256 bytes. A control write sent 400 cycles ahead must arrive.
       The tests print which offsets got through, on ``6922fcb`` writes and completions whose
       last beat came at least 5 cycles before the rise and reads at least 9 cycles before.
       Also run on the small build
     - written
   * - ``peer_unexpected_cpl``
     - Completions for a requester below port 0 with a wrong tag, Byte Count, Lower Address or
       requester, or for a bus no port claims, dropped and counted at port 2, and the entry
       they missed then completes
     - written
   * - ``peer_read_credit_behind_drops``
     - A device below port 0 sends a peer read to port 1 followed at once by 96 one-beat MRd
       with Length 1 and a Last BE, which the parser drops, and then the same with 96 such
       MWr. Each drop must show on ``fc_release_o`` two cycles after its beat, one release at
       most trailing, and the peer read's non-posted header credit must show there no later
       than the cycle after its MRd has left port 1 (default and small builds, fails, see Known
       issues)
     - written, fails
   * - ``peer_reads_both_ways``
     - DR-74, the devices below ports 0 and 1 each send 24 reads of 4 KiB to the other port
       within their credits while both ports carry host reads and device writes. Every read
       returns its 4 KiB with SC from its target, every host read is answered within 2000
       cycles, and ``rx_ready_o`` of neither port refuses a beat for more than 64 cycles in a
       row
     - written, passing
   * - ``read_taken_after_link_down``
     - On the small build, a device read waits on port 0's receive stream behind peer writes
       that port 1 has no posted credits for when port 0's link falls, and it is taken and
       dropped with the link down once the router drops the contained port's writes. No
       non-posted release may be reported for it, the release must take effect with the link
       down, and a read of the new link must then return one header credit
     - written
   * - ``peer_throughput``
     - Peer writes of 512 bytes from port 0 to port 1, and peer reads of 512, 256 and 128 bytes
       that port 1's device answers after 1066 cycles (2 us), against the link for writes and
       the figure of the peer read entries and the completion reservation for reads (``make
       target-peer-throughput``)
     - written
   * - ``peer_two_ports``
     - On the small build, the devices below ports 0 and 1 write and read each other's windows
       at once, with unaligned starts, completions split at random RCB boundaries and each
       port taking a transmit beat in about a third of the cycles, so that the router's beat
       buffers fill. Every write and read must leave the other port unchanged and in order,
       and every completion must come back to its requester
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
     - DR-10, every port loaded with 4 KB reads and each one contained in turn by software,
       with reads of 1 to 64 beats and one narrow read, a configuration write waiting for its
       completion, two writes waiting for W and a device read on the DMA master outstanding at
       the trigger. Reads of the other ports in flight meanwhile must return their data and
       their writes OKAY
     - written, passing
   * - ``contain_answer_time_fatal_error``, ``contain_answer_time_err_fatal``,
       ``contain_answer_time_link_down``
     - DR-35, the same on one port with the trigger its name gives, which is a completion with
       the reserved status 3 for a read that has taken its first completion (with
       ``MALFORMED_TLP`` made fatal), an ERR_FATAL message from the device, or the link going
       down. The ``_all_ports`` variants contain every port in turn (regress)
     - written, passing
   * - ``contain_answer_time_credit_stall``
     - The same with a credit stall. The port has one NP credit, which the configuration
       write takes, so the first read waits at the head of the NP queue until
       ``CREDIT_STALL`` (1000 cycles) contains the port
     - written, passing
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
   * - ``contain_write_refused_at_release``
     - A write that the front end answers SLVERR at the head of AW while the port is
       contained, fewer than 16 cycles before a release that finds the port idle, as on seed 11
       of ``contain_repeat_random``. Reads issued after its B leave after the release with no
       MWr of the write, and a later write and a read behind it leave in order
     - written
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
   * - ``contain_release_queued_read``
     - A read held in the front end's read queue by the per-ID target rule while its port is
       contained. Released before its hold ends, it reaches the running port and gets its MRd
       and data, while the read the port held at the trigger gets error beats. Handed to the
       contained port when its hold ends, it gets error beats and the release waits for it.
       Then every tag of the port times out and 24 reads wait in the port's list of the read
       queue when the port is contained with the link kept up. Each must borrow a quarantined
       tag and get error beats without an MRd, and a read after the release must return its
       data once a quarantine ends (DR-34, DR-87)
     - written
   * - ``contain_aw_head_credit_stall``
     - One port's device stops returning posted credits, its posted buffer fills and its next
       write waits at the head of AW with writes to every other port behind it. None of them is
       answered until the credit stall contains the port, then all get OKAY, the stalled
       port's head write gets SLVERR or OKAY, and every MWr to the other ports leaves. The AW
       channel must take a write again within ``CREDIT_STALL`` plus the rows of the posted
       buffer, the TLPs they hold and 32 cycles of the port's last posted TLP (2030 cycles
       measured against 2320 at ``CREDIT_STALL`` 2000 and MPS 512)
     - written
   * - ``contain_old_completions_after_release``
     - The data link layer keeps the link up through containment while one read per usable
       tag of the same 64 bytes waits. The flush answers them, the port is released, the host
       writes new data to the bytes and reads them as often again, and the device then sends
       the old completions inside their tags' deadline plus one timeout period. Every old
       completion must be dropped and counted as unexpected, and every new read must return
       the written data. Also run on the min build
     - written
   * - ``contain_answer_tag_limit_one``
     - One port with ``TAG_LIMIT`` 1, the shortest tick and ``TIMEOUT.TICKS`` 2 is triggered a
       few cycles after the first MRd of eight reads of two pieces each, whose device would
       answer after 20000 cycles. Every read must be answered within the timeout plus 64 cycles
       of the trigger, with R free. The reads are 1 KiB at MRRS 512, and 256 bytes at MRRS 128
       on the min build, whose R would need 256 cycles for 8 KiB against a limit of 192. Also
       run on the min build
     - written
   * - ``contain_release_after_late_hold_end``
     - A 1 KiB read of ID 11 to port B waits in the front end's read queue behind a read of ID
       11 at port A while B is triggered and reaches contained after a clean pass. The first
       read then returns RLAST, so the second reaches the contained port, and the release of B
       is written 20 cycles later. The second read must get error beats from the flush before
       the release, or its MRds and data after it, within a clean pass of the walk and 400
       cycles of the release write. On the min build the first read goes to the local
       responder with R held until B is contained, and the release follows 8 cycles after its
       RLAST
     - written
   * - ``contain_late_completion_after_release``
     - DR-75. The link stays up through containment while every usable tag holds a one-beat
       read of the same bytes. After the release the host writes new data there and reads it
       as many times, and the device sends the old completions inside their quarantine. Every
       new read must return the bytes the device holds, with OKAY, and the old completions are
       unexpected (default and min builds)
     - written
   * - ``contain_release_behind_issued_piece``
     - DR-76. A read held by the per-ID target rule reaches a contained port once the read of
       its ID at another port returns RLAST, and ``RELEASE`` is written 0 to 45 cycles after
       that RLAST, sixteen episodes in all. The held read must be flushed before the release
       or sent after it, and answered within 4000 cycles (default and small builds)
     - written
   * - ``contain_answer_time_tag_limit``, ``contain_answer_time_tag_limit_link_up``
     - DR-77. ``TAG_LIMIT`` 1, the shortest tick, ``TIMEOUT.TICKS`` 2 and eight reads of two
       pieces each queued at a trigger a few cycles after the first MRd, with the link taken
       down or kept up. Every piece must be answered within the timeout plus 64 cycles of the
       trigger (default and min builds)
     - written
   * - ``contain_read_without_tag_link_up``
     - DR-87. The link stays up through containment, every usable tag has a read outstanding at
       the trigger and four more reads wait in the port for a tag. Every read must be answered
       within its timeout plus 64 cycles of the trigger, so the four must borrow quarantined
       tags (default and min builds)
     - written
   * - ``contain_queued_reads_link_up``, ``contain_queued_reads_link_up_err_fatal``
     - The link stays up through containment, ``TIMEOUT.TICKS`` is 2 with ticks of 512 cycles,
       every usable tag holds a one-beat read that the device does not answer, and eight more
       reads of the same bytes wait in the port for a tag. 40 cycles after their ARs the port
       is triggered by software or by ERR_FATAL with ``FATAL_MSG`` set. Every read must be
       answered within the timeout plus 64 cycles of the trigger (DR-87). After the release the device sends the old completions, and reads of the
       same bytes must return what the host wrote after the release (default and min builds)
     - written
   * - ``contain_release_during_loan``
     - The link of port B stays up through containment and every usable tag holds a one-beat
       read that the device keeps, so the flush quarantines them all. A read of ID 11 waits in
       the front end behind a read of ID 11 at port A, and A's answer hands it to the contained
       port, whose piece must borrow a tag. ``RELEASE`` is written at every cycle from 6
       before to 23 after A's RLAST, one episode each. The held read must be answered once,
       either with error beats and no MRd by the fall of ``link_disable_o`` (plus 8 cycles for
       the R output buffer) or with OKAY, its own MRd after that fall and the device's bytes.
       The old completions are sent after each release and must never come back as data, and
       the sweep must see both outcomes (default and small builds)
     - written
   * - ``contain_release_with_reads_without_tag``
     - The link stays up, every usable tag has timed out into quarantine, and eight reads wait
       in the port for a tag when software writes ``TRIGGER`` and at once ``RELEASE``. Each
       must be answered with error beats and no MRd within its timeout plus 64 cycles of the
       trigger, and ``link_disable_o`` must not fall before the last of them (8 cycles of
       slack for the R output buffer). After the release a new read waits for a quarantine to
       end and returns the device's bytes (default, small and min builds)
     - written
   * - ``error_kinds``
     - Each completion error kind injected alone, with its status bit, count, header log, port
       counter and ``IRQ_EVENT`` record. The payload check fails on a completion one DW longer
       than the bytes still to come, and a completion whose T9 and T8 name a tag beyond the
       build is unexpected while the tag of its low eight bits waits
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
     - Masked kinds only counted, severity and the message enables deciding containment. Then
       every kind is raised once with its mask bit set at fatal severity, with both message
       enables and every record enabled: each is counted, and none sets a status bit, logs,
       sends an ``IRQ_EVENT`` record or contains the port. On the small build the credit stall
       (about 1700 cycles) outlasts the timeout (704 to 832 cycles), so two reads time out in
       the non-posted queue and are answered with SLVERR, their MRds still leave and their
       completions count as unexpected, as the model expects
     - written
   * - ``error_count_same_cycle``
     - Parser and reassembly unexpected completions back to back, each counted
     - written
   * - ``late_completion_after_reuse``, ``poisoned_mid_request``
     - A completion after its timeout and after its tag's reuse, and a poisoned completion in
       the middle of a 4 KB read, with their header logs
     - written

Tests on other builds
---------------------

Most tests run on the default build only. The tests below also run on one-port and 256-bit
builds in ``make test``. Those builds take other generate choices (one port, 256-bit beats, 32
tags, two rows per 64-byte cell), and Coverage counts the instances of each build apart, so a
path that the default build takes is not covered in them until a test takes it there. Each
test runs unchanged and is checked by the model as on the default build.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - Builds
     - Status
   * - ``dma_backpressure``, ``error_fatal_kinds``, ``registers``, ``register_holes``,
       ``rx_overflow_after_link_cycle``, ``posted_right_after_completion``,
       ``two_cell_completion_then_read``
     - min
     - written
   * - ``contain_old_completions_after_release``, ``contain_answer_tag_limit_one``,
       ``contain_release_after_late_hold_end``, ``err_message_logged_behind_held_aw``,
       ``msg_withdraw_on_contain``, ``tag_limit_with_quarantine``
     - min
     - written
   * - ``cpl_errors``
     - min
     - written, fails the latency check (see Known issues)
   * - ``err_message_before_link_disable``
     - min only
     - written
   * - ``read_taken_after_link_down``
     - small only
     - written
   * - ``dma_axi_error``
     - min, one-port
     - written
   * - ``cfg_read_ur_crs``, ``cfg_crs_retry``
     - min, small
     - written
   * - ``dma_reset_traffic``, ``write_mps_cuts``
     - one-port
     - written
   * - ``cfg_write_status``
     - one-port, small
     - written
   * - ``posted_mixed_reads``
     - one-port
     - written
   * - ``posted_mixed_reads``
     - small
     - written, fails the latency check (see Known issues)
   * - ``completion_credits_ro``, ``reset_write_traffic``, ``error_mask_severity``
     - small
     - written
   * - ``posted_mix_backpressure``
     - min
     - written
   * - ``peer_contain_sweep_write``, ``peer_contain_sweep_read``,
       ``peer_contain_sweep_completion``
     - small
     - written

Other tests stay on the default build. Of those tried on these builds, most name ports that
the builds lack or count on 256 tags (``timeout_burst_under_load`` expires 128 at once).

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

Peer traffic near a trigger follows the same window. A peer read whose source port is
triggered within it may or may not reach its target, and its entry ends without an answer
either way. A completion that ended its entry within 16 cycles before its completing port was
triggered may still have been in the router, so the requester may get either that completion
or the router's UR answer for the bytes it carried. A peer completion for an entry that is no
longer waiting is dropped without a count while its requester port is contained.

The trigger is the cycle the APB write completes, the last beat of the fatal TLP on the receive
stream, or the fall of ``link_up_i``, and ``link_disable_o`` must rise within 16 cycles of it.
A ``RELEASE`` write counts only once ``link_disable_o`` is high, and one that completes within
16 cycles of the trigger, before the rise, may be taken or ignored. A release that the rule
allows must take effect, and a finished flush must show in ``CONTAIN_STATUS``, within
2 * tags + 24 cycles, which is one clean pass of the tag walk and some slack. The count starts
at the last of the release write, the last answer of the flush and the last DMA response of the
port. A device read or write counts as outstanding from its first cycle of ARVALID or AWVALID
until its RLAST or B, because the port cannot take back a request it has offered (interface
specification, sections DMA master and Release). A request that waits inside the DMA master
behind another one that host memory holds cannot be seen at the ports, so while AR or AW shows
valid without ready the count for a late release starts again in the cycle after the channel
moves. The flush has finished once every host read the port held at the trigger, or took while
contained, has had its last R beat. A read that finds every tag quarantined is no exception,
because its piece borrows a quarantined tag and is answered with error beats before the release.

A tag that the flush answered is free again after the release when the link went down during
the episode, because the device then lost every completion it held. For the same reason a new
piece may then take a tag that a timeout or a failed check had quarantined, from the release
on. When the data link layer
kept the link up from the trigger to the release, the device can still send those completions,
so the model keeps each such tag quarantined until its deadline plus one timeout period (by
the earliest end the tracker allows). A new piece that takes the tag earlier is an error, and a
completion for it in that time must be dropped and counted as unexpected. While the port is
contained with its link up, ``TAGS_OUT`` of the idle port must count those tags, between the
earliest and the latest quarantine end. A flushed piece whose MRd the model never saw may
still have taken a tag before the trigger and lost its MRd in the non-posted queue, so up to
two timeouts and two ticks after the trigger ``TAGS_OUT`` may count it too, and the idle check
at the end of a test waits that long.

The inbound engine may withdraw an MSI or INTx record that still waits when its port is
contained, while the record of an error message that arrived before the trigger must still
leave. An error message that arrives within 16 cycles after a trigger may have met the
contained port, so it may be neither logged nor forwarded.

The model tracks the per-ID target rule, so it knows which reads still wait in the front end's
read queue. A read whose ID has an earlier read open at another target, or an earlier read that
is held, is held until those have returned RLAST. A read that the front end answers because the
port is contained has the local responder as its target, so a read of its ID to the port after
the release is held until that answer has returned RLAST. A read accepted within 16 cycles of a
trigger or a release may have gone to either target, so a later read of its ID may have been
held or not. The model then takes the read as held for certain only until the first RLAST that
may end its hold, and as possibly held until the RLAST that ends it for certain. A read still
held at the trigger is not the port's yet, and neither the flush nor the release waits for it.
When its hold ends while the port is flushing or contained, the port takes it and must answer it
with error beats, and the release waits for it unless the hold ended within 16 cycles of the
release. A read still held at the release, or whose hold ends more than 16 cycles after it, must
leave as an MRd and return its own data. The testbench's data link layer drops the link 8 cycles
after ``link_disable_o`` rises, takes no transmit beat while the link is down, resets the device
model, and trains again with fresh InitFC 32 cycles after ``link_disable_o`` falls.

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
       ``r_busy_one_id_all_ports``, ``r_busy_one_id_one_port_64_bytes``
   * - R busy of the other ports while one is contained
     - Cycles with an R beat of another port over 6000 cycles of containment, against the same
       figure with the port idle and running (``make target-r-busy``)
     - ``contain_r_busy_other_ports``
   * - Completion-to-R latency
     - Receive handshake of the final completion beat to the first R handshake of the piece
     - ``cpl_to_r_latency``, ``cfg_write_beside_one_beat_reads``,
       ``barrier_release_beside_commit``, ``posted_after_completion``,
       ``spill_beside_one_beat_read``, and the model's latency check in every top-level test
   * - Timeout accuracy
     - Issue of the MRd to the error answer on R
     - ``timeout_window``, ``timeout_burst_under_load``
   * - Containment answer time
     - Trigger to the last R beat of each read and to the B of each write outstanding at the
       trigger, against the request's timeout plus 64 cycles, worst case for each trigger
       (software, a fatal malformed completion, ERR_FATAL, link down and a credit stall) with
       every port loaded (``make target-containment``). The unit test measures trigger to
       the last waiting tag leaving WAITING against 4·``tags`` + 16 cycles
     - ``contain_answer_time`` and its variants by trigger, unit ``flush_walk``
   * - Host write throughput
     - MWr payload bytes per cycle on the link, over the middle half of the bytes of 160
       full-strobe 4 KB writes, at MPS 128, 256 and 512
     - ``write_throughput_mps128``, ``write_throughput_mps256``, ``write_throughput_mps512``
       (``make target-write-throughput``)
   * - DMA throughput over two slaves and with a slow B
     - Completion beats per cycle over the middle half of 48 reads of 4 KB alternating between
       two slaves at 100 cycles, and W beats per cycle over the middle half of 384 writes of MPS
       bytes at MPS 128, 256 and 512 with a B round trip of 533 cycles, against the 92.4% a
       full link needs. Write beats per cycle with ``WRITE_ORDER`` clear and set are printed
       beside it
     - ``dma_throughput_two_slaves``, ``dma_throughput_write_round_trip``,
       ``dma_throughput_write_order`` (``make target-dma-throughput``)
   * - DMA master shared by four ports
     - R beats per cycle on the master, and each port's R beats per cycle by the port field of
       RID, over the middle half of the R beats of four ports reading 4 KB at once, against
       34.1 GB/s for the master and 8.5 GB/s for each port
     - ``dma_throughput_four_ports`` (``make target-dma-throughput``)
   * - Peer throughput (no stated target)
     - Payload bytes per cycle at the egress port over the middle half of 600 peer writes of
       512 bytes, against the link, and completion payload bytes per cycle at the requester
       port for 160 peer reads each of 512 and 256 bytes and 320 of 128 bytes (whole rounds of
       the reads held) at 1066 cycles of target latency, against the interface
       specification's figure (N reads per 1066 + 50 cycles, with N the smaller of the 32
       entries and the reads the 8 KiB reservation holds), which a run must reach within 10%
     - ``peer_throughput`` (``make target-peer-throughput``)

The write throughput target is the link rate, because a steady write load must be able to fill
the link. At 533 MHz the 64-byte data path carries 34.1 GB/s and the link needs 31.5 GB/s, so
the MWr payload must reach 31.5 / 34.1, or 92.4%, of a full beat per cycle on the default
build. The header travels beside the data, so an MPS of 128 bytes costs no beat of its own.
``make target-write-throughput`` measured 100.0% of the data path (64 bytes per cycle) at MPS
128, 256 and 512.

The containment answer time is checked with ``TIMEOUT.TICKS`` at 8 and a 512-cycle wheel tick,
so the limit is 4160 cycles. The timeout stays above the device latency of 1500 to 1875 cycles,
so no read times out before its trigger. Every port carries 4 KB reads, and a port is
contained while it has reads of every size, two writes waiting for W, a configuration write
waiting for its completion and a device read on the DMA master outstanding. Host memory holds
that read's R until 200 cycles after the trigger, so the release also waits for the DMA
master. The fatal error that the block finds itself is a completion with the reserved status 3
for a read that has taken its first completion, with ``MALFORMED_TLP`` set to fatal. The credit
stall needs a port whose device returns no NP credits, so that run contains one port, which
carries no 4 KB reads, and its loaded reads never leave. ``make target-containment`` measured
on commit ``4900490``, the current RTL:

.. list-table::
   :header-rows: 1
   :widths: 22 38 20 20

   * - Trigger
     - Test
     - Requests outstanding (read pieces and writes)
     - Worst answer (cycles)
   * - ``TRIGGER`` write
     - ``contain_answer_time``, every port in turn
     - 534 (522 and 12)
     - 1119
   * - Malformed completion
     - ``contain_answer_time_fatal_error_all_ports``
     - 541 (529 and 12)
     - 1121
   * - ERR_FATAL
     - ``contain_answer_time_err_fatal_all_ports``
     - 534 (522 and 12)
     - 1123
   * - Link down
     - ``contain_answer_time_link_down_all_ports``
     - 534 (522 and 12)
     - 1125
   * - Credit stall
     - ``contain_answer_time_credit_stall``, port 0
     - 34 (31 and 3)
     - 203

The one-port runs, which are also in the CI set, gave 739 cycles for the malformed completion
on port 1, 765 for ERR_FATAL on port 2 and 743 for link down on port 3 in the same ``make
target-containment`` run.

The same share applies to the completions of device reads, because a device that reads host
memory must be able to fill its link. ``make target-dma-throughput`` measured 100.0% of the
cycles carrying a completion beat for 512-byte and for 4 KB reads, and for 4 KB reads at MPS
128, on the default and on the small build. Reads of one bus beat and device writes of MPS
bytes at MPS 128, 256 and 512, which have no stated target, kept their streams 100.0% busy on
both builds too.

The requirements give no peer-to-peer figure, so ``make target-peer-throughput`` prints what
the design gives beside the specification's own figure. On commit ``4900490`` it measured
peer writes at 100.0% of the data path at the egress port, and peer reads at 3.73, 3.76 and
3.77 bytes per cycle for reads of 512, 256 and 128 bytes, against about 3.67 for each from the
8, 16 and 32 reads that the 8 KiB reservation holds, each for the target latency and about 50
cycles.

On host memory of two slaves, ``make target-dma-throughput`` measured device writes of MPS
bytes at 100.0% of the W cycles at MPS 128, 256 and 512 with a B round trip of 533 cycles, and
512-byte writes that stream over both slaves at 100.0% with ``WRITE_ORDER`` clear and 10.6%
with it set, which is the one B round trip per 4 KiB granule that the interface specification
gives. 4 KB reads that alternate between the slaves at 100 cycles of latency fill 100.0% of the
cycles with completion beats, with up to 5 reads of the port on AXI under their own ARIDs
(``make targets`` on ``4900490``). With
one ARID per port, before reads took one ID per slot, the same run gave 38.8%.

Make targets
============

Lint and elaboration run on the common blocks and on three shipped builds of the top level:
default (4 ports, 512 bits, 256 tags, 64 KiB, 8 ID bits), min (1 port, 256 bits, 32 tags,
8 KiB, 4 ID bits) and max (8 ports, 512 bits, 1024 tags, 256 KiB, 12 ID bits). Lint also reads
the layout top of every unit (see the timing chapter, section Layout tops).

.. list-table::
   :header-rows: 1
   :widths: 15 60 25

   * - Target
     - What it runs
     - Where
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the common blocks and each shipped build, and slang on
       each unit's layout top, every waiver with its reason
     - CI
   * - ``make elab``
     - Yosys reads the same designs and reports no unintended latch, combinational loop,
       undriven or multiply driven net
     - CI
   * - ``make test``
     - pytest over ``dv``, every unit and top-level test not marked ``regress``, on fixed
       seeds, with line, branch and cover point data from the same runs
     - CI
   * - ``make coverage``
     - Merges the data of ``make test`` and checks it against the limits under Coverage
     - CI
   * - ``make formal``
     - SymbiYosys proofs at small sizes
     - CI
   * - ``make mutants``
     - The one-line faults of the mutant table, each against its named test
     - CI
   * - ``make regress``
     - Every test, the regress set included, on seeds 1, 7 and 11
     - Outside CI
   * - ``make model``
     - The Murphi models with rumur
     - Outside CI
   * - ``make targets``
     - The measured targets, each printed beside its limit
     - Outside CI
   * - ``make synth``, ``make pnr``
     - Synthesis and timing of the full design, and the OpenROAD flow on ASAP7 at 533 MHz
     - Release

The test command, which ``.ci/run`` calls, is ``make lint elab test coverage formal mutants``.
Given together these targets run in that order even under ``make -j``, because ``make
coverage`` reads the data of ``make test``. CI aims at half an hour on 8 cores. A target that
cannot run fails.


CI and regression
=================

Every simulation of ``make test`` is built with ``--coverage-line --coverage-user``, so the runs
that check the block also give the coverage data, one file per run under ``build/coverage``.
There is no second coverage pass. Each bench is built once per configuration and source state,
under a lock that the pytest-xdist workers share, and every test of that configuration runs on
the one model. The large build's C++ is compiled with ``-O0`` (``-CFLAGS -O0`` after the ``-Os``
of Verilator's makefile), because it runs two short tests and its compile was most of its cost.
While a top-level build compiles, every other test of that build waits on its lock.
``dv/conftest.py`` therefore puts the first test of each top-level build at the front of the
suite, each followed by one unit test, and ``make test`` hands tests to the pytest-xdist workers
in chunks of two (``--maxschedchunk 2``), so the builds start on workers of their own and
compile side by side. The other top-level tests go to the end, after the unit tests.

The CI set keeps at least one test of every feature in the README's feature table, every test
that a row of the design review names except those in the table below (the inbound bench's
throughput runs stay, through DR-24), and every test that carries a Murphi counterexample or
planted fault of the models chapter (MF-1 to MF-7 and M11). The other tests carry the pytest
marker ``regress`` and run only in ``make regress``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Tests
     - Why they are left out of CI
   * - ``write_throughput_mps128``, ``write_throughput_mps256``, ``write_throughput_mps512``,
       ``peer_throughput``, unit ``throughput`` of the write engine on both builds
     - Target measurements, the top-level ones also run by ``make targets``. DR-40 names only
       ``peer_throughput``. The write engine's own tests and ``write_mps_cuts`` stay in CI
   * - ``timeout_window``
     - A target measurement. Timeouts stay in CI through ``timeout_burst_under_load``,
       ``stale_tag_reuse``, ``early_fail_late_completion`` and ``late_completion_after_reuse``
   * - ``contain_repeat_random``, ``contain_r_busy_other_ports``, ``contain_link_down_traffic``,
       ``posted_stream_fairness``
     - Containment repeats and long soaks. Each trigger stays in CI through
       ``contain_trigger_basic``, ``error_fatal_kinds``, ``error_fatal_message_stall``,
       ``contain_credit_stall``, ``contain_answer_time`` and its one-port variants by trigger,
       and posted writes passing a stalled NP class through ``posted_not_blocked`` and
       ``posted_mixed_reads``
   * - ``contain_answer_time_fatal_error_all_ports``, ``contain_answer_time_err_fatal_all_ports``,
       ``contain_answer_time_link_down_all_ports``
     - Target measurements on every port in turn. Each trigger's answer time stays in CI
       through its one-port variant
   * - ``dma_throughput_two_slaves``, ``dma_throughput_write_round_trip``,
       ``dma_throughput_write_order``
     - Throughput measurements against host memory with two slaves. The unit tests that the
       design review names for the same cases (``ordered_writes_two_slaves``,
       ``write_depth_slow_b_128`` to ``_512``) stay in CI
   * - ``dma_throughput_four_ports``
     - A target measurement (DR-25) that took 161 seconds of simulation on seed 1. The master's
       weighted arbitration stays in CI through the unit test ``dma_weights``
   * - ``dma_read_sizes``, ``dma_write_sizes``, ``dma_throughput`` and ``msix_records`` on the
       small build, ``smoke_ten_bit_tags`` on the large build, ``spill_beside_one_beat_read`` on
       the one-port 1024-tag build. On the one-port 256-bit build of 1024 tags, 256 KiB and 8 ID
       bits: ``eight_bit_tags_exhausted``, ``smoke``, ``smoke_ten_bit_tags``, ``read_random``,
       ``timeout_burst_under_load``, ``cpl_errors``, ``stale_tag_reuse``,
       ``tag_limit_with_quarantine``, ``late_completion_after_reuse``,
       ``contain_read_without_tag_link_up``, ``contain_queued_reads_link_up``,
       ``contain_answer_time_tag_limit_link_up``, ``spill_beside_read_buffer_nearly_full``,
       ``spill_with_two_banks_free``, ``tag_limit_one_stream`` and ``tag_limit_two_stream``.
       On a two-port 256-bit build of 512 tags, 64 KiB and 8 ID bits: ``read_random`` and
       ``timeout_burst_under_load``
     - Extra builds of tests that run in CI on the default build. The small and large builds
       keep their ``smoke`` in CI, ``spill_beside_one_beat_read`` runs in CI on the default
       and min builds, and ``eight_bit_tags_exhausted`` on the large build
   * - The second seed of every host front end test
     - Extra seeds
   * - The tracker's 256- and 1024-tag builds, ``flush_walk`` on 256 tags
     - Extra builds, the 512-tag tracker build and the 32-tag containment build stay in CI

The split rests on the run times below, the slowest top-level tests, which are cocotb's
wall-clock figures (simulation only, the build not included) from the results files of runs on
the shared 8-core machine while it carried synthesis, routing and proof jobs as well. They are
longer than an idle machine would give, but their order is what the choice needs. A ``pytest
--durations=0`` run of the whole suite on four workers was started on the same machine and
stopped after 72 of its 364 tests, because the first top-level build alone had not finished
after 30 minutes. Unit tests are all below 75 seconds in those results files.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Test (build)
     - Run time (s)
     - Where it runs
   * - ``early_fail_late_completion``
     - 440
     - CI (MF-1)
   * - ``contain_repeat_random``
     - 364
     - regress
   * - ``contain_r_busy_other_ports``
     - 337
     - regress
   * - ``timeout_window``
     - 244
     - regress
   * - ``dma_throughput`` (small)
     - 220
     - regress
   * - ``cpl_errors``
     - 210
     - CI
   * - ``error_kinds``
     - 205
     - CI
   * - ``contain_link_down_traffic``
     - 199
     - regress
   * - ``peer_throughput``
     - 195
     - regress
   * - ``contain_answer_time``
     - 182
     - CI (DR-10)
   * - ``read_random``
     - 176
     - CI
   * - ``dma_read_sizes`` (small)
     - 157
     - regress
   * - ``write_throughput_mps256``
     - 144
     - regress
   * - ``cfg_read_offsets``
     - 144
     - CI (DR-1)
   * - ``r_busy_many_ids_all_ports``
     - 130
     - CI (DR-11)
   * - ``late_completion_after_reuse``
     - 123
     - CI
   * - ``timeout_burst_under_load``
     - 118
     - CI (DR-13)
   * - ``posted_stream_fairness``
     - 109
     - regress

In the runs for DR-34 and DR-35, on the same machine with two jobs, ``contain_answer_time``
took 67 seconds, its one-port variants 23 to 41 seconds, the ``_all_ports`` variants 41 to 67
seconds, ``timeout_burst_under_load`` 25 seconds and ``contain_release_queued_read`` 52 seconds.

When the split was made, the CI set held 97 top-level tests, and the 75 of them with a recorded
time add up to 57 minutes of such run time. The regress set's top-level tests that have one add
up to 41 minutes. The CI set now holds 229 top-level tests, and the regress set 40.

``make regress`` runs the whole suite once per seed with ``TCL_SEED`` set to 1, 7 and 11, which
replaces the seed that each test lists (the host bench's second seed stays one above it). Its
coverage data goes to ``build/regress`` and is not checked. It is not part of CI. Its last run
was on a clean clone of ``f404507`` with seven jobs on an otherwise idle machine, as
``make regress REGRESS_SEEDS=1 JOBS=7`` and then ``make regress REGRESS_SEEDS="7 11" JOBS=7``
(the first seed's time includes every build):

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Seed
     - Result
     - Expected failures
   * - 1
     - 705 passed and 5 expected failures, 23 min 38 s
     - ``r_busy_one_id_one_port_64_bytes`` and ``mrrs_throughput_128`` (default build),
       ``peer_read_credit_behind_drops`` (default and small builds) and ``cfg_write_timeout``
       (min build), each a listed known issue
   * - 7
     - 705 passed and 5 expected failures, 13 min 43 s
     - the same five
   * - 11
     - 705 passed and 5 expected failures, 13 min 58 s
     - the same five

The run before it, on a clean clone of ``6922fcb`` with five jobs beside a unit layout, gave
684 passed and the same five expected failures on each seed. The one before that,
``make regress JOBS=2`` on ``8306cb6``, gave 598 passed on each seed with
one failure on each, ``posted_after_completion`` (default build) on seeds 1 and 11, a fault of
the test since mended, and ``smoke`` (small build) on seed 7, a fault of the reference model
since mended.

The expected failures are ``mrrs_throughput_128``, ``r_busy_one_id_one_port_64_bytes``,
``contain_read_without_tag_link_up`` and, then, ``posted_after_completion`` on the min build.
The earlier runs below were on older RTL with fewer tests.

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Commit
     - Run
     - Result
   * - ``354c443``
     - ``make regress JOBS=8`` on a clean clone, before DR-71 and the model's latency check
     - 524 passed and 2 expected failures on each seed (11 min 1 s, 6 min 0 s and 6 min 3 s)
   * - ``3251bc8``
     - ``make regress JOBS=8`` on a clean clone, with no other large job on the machine
     - 438 passed and 2 expected failures on each seed (12 min 11 s, 11 min 32 s and
       11 min 10 s)
   * - ``e0b807f``
     - ``make regress JOBS=7`` on a clean clone, beside a layout
     - Seed 1 gave 462 passed, 4 expected failures and one failure,
       ``contain_link_down_traffic`` (27 min 1 s). Seeds 7 and 11 did not finish
   * - ``38a043d``
     - ``make regress JOBS=4`` on a clean clone, beside a synthesis, two layouts and other
       tests
     - Seed 1 gave 515 passed and 3 expected failures (31 min 30 s). Seeds 7 and 11 were
       stopped to give CI the machine
   * - ``902b843``
     - The three seeds as separate pytest commands
     - ``test_tcl_misc`` on both builds (``reset_sync``) and ``posted_mixed_reads`` failed on
       seed 7, and ``contain_repeat_random`` on seed 11

Every failure of those runs came from the testbench or the reference model, and each case now
has a test that makes it on seed 1:

.. list-table::
   :header-rows: 1
   :widths: 26 48 26

   * - Failure
     - Cause
     - Test of the case
   * - ``contain_repeat_random``
     - The write model finished only writes whose AW came at least 16 cycles before a release,
       and a write answered SLVERR at the head of AW 15 cycles before it was not among them.
       The model now treats every write whose B left by the release as finished
     - ``contain_write_refused_at_release``
   * - ``posted_mixed_reads``
     - The model gave an MRd to a read of another ID that asked for the same bytes but was
       still held by the per-ID target rule
     - ``held_read_same_bytes``
   * - ``contain_link_down_traffic``
     - The model took the decoded port as the per-ID target of a read that the front end
       answered because the port was contained. It now takes the local responder
     - ``test_containment_model.py``, without a simulator
   * - ``test_tcl_misc``
     - The testbench's assertion gate armed at the first clock edge in reset and checked the
       synchronizer's random start state. It now arms just after that edge
     - ``test_tcl_misc``, from every start state of the synchronizer

Coverage
========

``make coverage`` runs ``dv/coverage/check_coverage.py`` over the data files of ``make test``.
The unit benches name each source by its absolute path and the top-level benches by its path in
the repository, so the checker first makes every path relative to the repository. It then
merges two points only when every field of Verilator's record agrees: file, line, column, type,
comment, the lines the point spans, the module variant and the hierarchy. The merged points go
to ``build/coverage-report/merged.dat``, and ``verilator_coverage --write-info`` turns them into
``merged.info``, from which the checker prints a line per file. It counts the lines and branches
of every file in ``rtl/`` except the macro simulation models in ``rtl/asap7/``, over every unit
and top-level bench of the CI set. It fails below 90% of either, when a run of ``make test``
left no data file, on a line of a data file or of ``merged.info`` that it cannot parse, on a
file outside the repository, or when a cover point was never hit.

A line counts once, and it is hit when any point on it is hit, in a unit bench or in any
instance of a top-level build. A branch is a row of Verilator's lcov output, which is every
point on a line that holds more than one point. The arms of ``if``, ``case`` and ``?:`` are
branches, and so are the statement blocks and cover properties of separate instances that share
a line. A branch counts once for each set of instances that Verilator gives one counter.
Identical ports of one build share a counter, while a module built with other parameters (as in
another build), the one port of a one-port build and every instance in a unit bench have
counters of their own. A hit in a unit bench therefore counts for the unit bench's own branches
and never for a top-level instance.

The merge by fields was checked once on hand-written data files, outside the suite: a unit
bench's hit under an absolute path marked the same line under a relative path, one point written
both ways stayed one point, a unit bench's branch did not stand for a top-level instance, and a
hit in one file did not count for another. The same data gave 2 of 2 branches hit with the
earlier checker, which added the branch rows of two records of one file by position, where 2
of 4 is true. The suite holds no test of the checker, because tests of the build scripts are
out of the project's scope.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one row per line range with its reason.
A row applies to every instance of its file, so a range is excluded only where each arm on it
is, in every instance, either taken whenever its line runs or never taken or counted at all. The
rows are of four kinds:

* the clear arms of ``tcl_fifo`` and ``tcl_read_buffer``, because every instance in the shipped
  RTL ties ``clear_i`` low (the FIFO's own testbench still drives it),
* selects whose condition is fixed at elaboration, such as ``Pack > 1`` in ``tcl_ram_1r1w``,
  where each instance takes one arm and never the other,
* the macro sizing functions of ``tcl_common_pkg``, which only parameter expressions call,
* ``if`` arms in functions that end in a ``return``, which Verilator 5.052 never counts. In a
  small test such an arm counted zero although it ran every other cycle. The byte enable
  functions among them are checked through their results by ``read_byte_enables`` and
  ``timeout_byte_enables``.

A figure below its limit, or a point that the CI set does not hit yet, can be listed in
``dv/coverage/known_misses.tsv`` with its reason. Such a miss is a known issue and does not fail
``make coverage``, which prints it as one, but a listed figure may not fall below the floor
written beside it, a listed point must still exist, and every miss that is not listed fails.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``make test coverage`` in ``.ci/run`` (8 jobs)
     - Measured
     - Limit
     - Result
   * - Lines of the shipped RTL
     - 99.2%
     - 90%
     - met
   * - Branches of the shipped RTL
     - 95.0%
     - 90%
     - met
   * - Cover points
     - 159 of 160 hit
     - every point
     - met, with ``read_yields_to_write`` listed

The figures come from the ``make test coverage`` of the ``.ci/run`` of ``f404507`` (4,459 of
4,493 lines and 31,583 of 33,240 branches), with the exclusions above. One cover
point, ``read_yields_to_write``, was not hit and is listed in ``known_misses.tsv`` (see Known
issues). The checker before commit
``8870419`` read the same data as 99.2% of the lines and 95.5% of the branches (19,189 of
20,103), because it kept the unit benches' records apart from the top-level ones and added their
branch rows in order, so that a unit bench's hit could stand for an unrelated top-level
instance. Earlier figures were taken with that checker: 99.2% and 95.5% on commit ``db031b3``,
99.1% and 90.4% on commit ``83f42e9`` (before the tests of Tests on other builds,
``flush_slow_taker`` and ``peer_two_ports`` were added), and 97.1% and 86.7% in an earlier run
without the exclusions.

The run misses 1,657 branches. In the run of ``b80d91d``, the last one sorted, 346 of the 1,562
then missed sat in the large build only, which runs only ``smoke``, and 671 in the one-port
builds only. Of those 671, 232 are in the peer router, which can never
carry a peer TLP in a one-port build. A further 292 are in the unit benches. No exclusion covers
those, because a row excludes a line in every instance.

Cover points are SVA cover properties in the RTL and in bind modules under ``dv/tb``
(``tcl_cover_*.sv``), which look into the units and are compiled into the top-level bench. Their
counts are read from the merged data file and summed over instances, because a covergroup's
``get_coverage()`` returns 0 in Verilator. The list below is the test plan's, and the table after
it names each point and the CI test that hit it.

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
#. A completion after its timeout, and one after its tag's reuse
#. 128 expiries in one wheel tick
#. Poisoned data in the middle of a request
#. Containment from each trigger (a kind of fatal severity, ERR_FATAL, link down, credit stall
   and software) with reads, writes, configuration writes and DMA outstanding
#. A release with a read waiting in the front end's read queue
#. An R beat of one ID passing an ID whose head is still waiting
#. RO and IDO passing at each queue that looks up a posted barrier
#. A posted TLP leaving while an NP head has no credits
#. MPS cuts and 4 KB ends on the write path, MRRS cuts and 4 KB ends on the read path, and MPS
   cuts of device read completions
#. A zero-length read from the host and from a device
#. Each error kind logged and masked, and a kind logged at each severity
#. A refused peer read reservation
#. A reset under host reads, host writes, DMA and link traffic

The table gives every point with one test of the CI set that hit it and the number of CI runs
that did, taken from the per-run coverage data of one ``make test`` on 8 cores (326 tests passed,
one expected failure). The 44 points closed after that run were read from the runs of the tests
that close them (the tests of DR-34 and DR-35 among them). The three points of DR-60 replace
``direct_queued_behind_head``, whose path is gone, and were read from one run of the
reassembly bench's CI tests, without ``make coverage``. The two points of a configuration
write's answer (``complete_to_free`` and ``failed_to_free``) were read from one run each of the
two tests named, without ``make coverage``, so the table gives no run count for them. The last
whole ``make test`` of the CI set (363 tests passed, 2 expected failures, in ``.ci/run``) hit
all 153 points it had. Since DR-71 none of the 38 top-level runs taken after the change hits
``read_yields_to_write``, so ``dv/coverage/known_misses.tsv`` lists it. A point that no CI run hits must be listed there
with its reason and in the known issues, and ``make coverage`` fails on any other point that
stays at zero.

A completion whose payload is longer than the bytes still to come, or whose T9 and T8 bits name
a tag beyond the build, passes the receive parser, because the parser checks only the shape of
the TLP against its own Length (interface specification, section Completion checks). Both
therefore reach the reassembly engine's checks, and ``error_kinds`` sends one of each.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - File
     - Cover point
     - A CI test that hits it (CI runs that hit it)
   * - ``dv/tb/tcl_cover_completer.sv``
     - ``dma_mps_cut``
     - ``contain_dma_release`` (default) (8)
   * - ``dv/tb/tcl_cover_completer.sv``
     - ``dma_zero_length_read``
     - ``device_read_after_own_write`` (default) (3)
   * - ``dv/tb/tcl_cover_cpl_reasm.sv``
     - ``r_passes_blocked_id``
     - ``smoke`` (min) (33)
   * - ``dv/tb/tcl_cover_cpl_reasm.sv``
     - ``r_backpressure``
     - ``smoke`` (min) (21)
   * - ``dv/tb/tcl_cover_cpl_reasm.sv``
     - ``commit_meets_promotion``
     - ``smoke`` (small) (15)
   * - ``dv/tb/tcl_cover_cpl_reasm.sv``
     - ``read_yields_to_write``
     - none, a known miss since DR-71 (see Known issues)
   * - ``dv/tb/tcl_cover_cpl_reasm.sv``
     - ``free_fifo_refill``
     - ``smoke`` (min) (14)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``malformed_tlp_logged``
     - ``cpl_errors`` (default) (5)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``malformed_tlp_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``unexpected_cpl_logged``
     - ``stale_tag_reuse`` (small) (11)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``unexpected_cpl_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``poisoned_cpl_logged``
     - ``cpl_errors`` (default) (3)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``poisoned_cpl_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``poisoned_req_logged``
     - ``dma_poisoned_write`` (default) (2)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``poisoned_req_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``ur_cpl_logged``
     - ``ur_flood_32_tags`` (small) (8)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``ur_cpl_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``ca_cpl_logged``
     - ``cfg_read_ur_crs`` (default) (4)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``ca_cpl_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``crs_cpl_logged``
     - ``error_kinds`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``crs_cpl_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``timeout_logged``
     - ``stale_tag_reuse`` (small) (6)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``timeout_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``cpl_mismatch_logged``
     - ``stale_tag_reuse`` (small) (5)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``cpl_mismatch_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``rx_overflow_logged``
     - ``dma_rx_overflow`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``rx_overflow_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``credit_stall_logged``
     - ``contain_aw_head_credit_stall`` (default) (3)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``credit_stall_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``dma_axi_error_logged``
     - ``dma_axi_error`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``dma_axi_error_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``link_down_logged``
     - ``error_fatal_kinds`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``link_down_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``unsupported_req_logged``
     - ``dma_completion_order`` (default) (7)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``unsupported_req_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``msg_err_cor_logged``
     - ``err_messages`` (default) (3)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``msg_err_cor_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``msg_err_nonfatal_logged``
     - ``err_messages`` (default) (3)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``msg_err_nonfatal_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``msg_err_fatal_logged``
     - ``err_messages`` (default) (3)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``msg_err_fatal_masked``
     - ``error_mask_severity`` (default) (1)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``logged_correctable``
     - ``err_messages`` (default) (2)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``logged_nonfatal``
     - ``stale_tag_reuse`` (small) (30)
   * - ``dv/tb/tcl_cover_err_log.sv``
     - ``logged_fatal``
     - ``contain_aw_head_credit_stall`` (default) (7)
   * - ``dv/tb/tcl_cover_frontend.sv``
     - ``release_with_read_queued``
     - ``contain_release_during_loan`` (default and small) (2)
   * - ``dv/tb/tcl_cover_frontend.sv``
     - ``per_id_rule_holds_read``
     - ``smoke`` (small) (9)
   * - ``dv/tb/tcl_cover_ob_order.sv``
     - ``ido_passes_peer_np``
     - ``peer_ro_ido`` (default) (1)
   * - ``dv/tb/tcl_cover_ob_order.sv``
     - ``ro_passes_host_cpl``
     - ``completion_credits_ro`` (default) (1)
   * - ``dv/tb/tcl_cover_ob_order.sv``
     - ``ido_passes_host_cpl``
     - ``peer_ro_ido`` (default) (1)
   * - ``dv/tb/tcl_cover_ob_order.sv``
     - ``ro_passes_peer_cpl``
     - ``peer_ro_ido`` (default) (1)
   * - ``dv/tb/tcl_cover_ob_order.sv``
     - ``ido_passes_peer_cpl``
     - ``peer_ro_ido`` (default) (1)
   * - ``dv/tb/tcl_cover_ob_read.sv``
     - ``mrd32_header``
     - ``smoke`` (min) (9)
   * - ``dv/tb/tcl_cover_ob_read.sv``
     - ``mrd64_header``
     - ``smoke`` (min) (53)
   * - ``dv/tb/tcl_cover_ob_read.sv``
     - ``config_read_waits_behind_another``
     - ``cfg_endpoint`` (default) (4)
   * - ``dv/tb/tcl_cover_ob_read.sv``
     - ``tag_pool_empty``
     - ``smoke`` (min) (9)
   * - ``dv/tb/tcl_cover_ob_read.sv``
     - ``admission_holds_read``
     - ``contain_answer_time`` (default) (6)
   * - ``dv/tb/tcl_cover_ob_read.sv``
     - ``ten_bit_tag``
     - ``smoke`` (large) (1)
   * - ``dv/tb/tcl_cover_p2p_reads.sv``
     - ``peer_reservation_refused``
     - ``peer_read_basic`` (default) (2)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``software_with_reads``
     - ``contain_answer_time`` (default) (8)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``software_with_writes``
     - ``contain_answer_time`` (default) (2)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``software_with_cfg_writes``
     - ``contain_answer_time`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``software_with_dma``
     - ``contain_dma_release`` (default) (4)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``link_down_with_reads``
     - ``contain_answer_time_link_down`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``link_down_with_writes``
     - ``contain_answer_time_link_down`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``link_down_with_cfg_writes``
     - ``contain_answer_time_link_down`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``link_down_with_dma``
     - ``contain_answer_time_link_down`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``credit_stall_with_reads``
     - ``contain_credit_stall`` (default) (3)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``credit_stall_with_writes``
     - ``contain_aw_head_credit_stall`` (default) (2)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``credit_stall_with_cfg_writes``
     - ``contain_answer_time_credit_stall`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``credit_stall_with_dma``
     - ``contain_answer_time_credit_stall`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``err_fatal_with_reads``
     - ``contain_answer_time_err_fatal`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``err_fatal_with_writes``
     - ``contain_answer_time_err_fatal`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``err_fatal_with_cfg_writes``
     - ``contain_answer_time_err_fatal`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``err_fatal_with_dma``
     - ``contain_answer_time_err_fatal`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``fatal_error_with_reads``
     - ``contain_answer_time_fatal_error`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``fatal_error_with_writes``
     - ``contain_answer_time_fatal_error`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``fatal_error_with_cfg_writes``
     - ``contain_answer_time_fatal_error`` (default) (1)
   * - ``dv/tb/tcl_cover_port.sv``
     - ``fatal_error_with_dma``
     - ``dma_rx_overflow`` (default) (2)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``mrrs_cut``
     - ``smoke`` (min) (21)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``piece_ends_at_page``
     - ``smoke`` (min) (25)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``mrrs_128``
     - ``mrrs_throughput_128`` (default) (2)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``mrrs_256``
     - ``smoke`` (min) (8)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``mrrs_512``
     - ``contain_answer_time`` (default) (13)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``mrrs_1024``
     - ``read_pieces`` (default) (1)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``mrrs_2048``
     - ``read_pieces`` (default) (1)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``mrrs_4096``
     - ``read_pieces`` (default) (1)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``zero_length_read``
     - ``smoke`` (min) (5)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``wrap_two_pieces``
     - ``smoke`` (min) (6)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``wrap_one_piece``
     - ``read_pieces`` (default) (2)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``fixed_several_beats``
     - ``read_pieces`` (default) (2)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``narrow_beats``
     - ``smoke`` (min) (8)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``unaligned_start``
     - ``read_pieces`` (default) (2)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``config_type0``
     - ``smoke`` (min) (11)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``config_type1``
     - ``cfg_endpoint`` (default) (3)
   * - ``dv/tb/tcl_cover_read_cut.sv``
     - ``piece_backpressure``
     - ``smoke`` (min) (20)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``unexpected_tag``
     - ``error_kinds`` (default) (1)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``unexpected_state``
     - ``stale_tag_reuse`` (small) (10)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``unexpected_tc``
     - ``cpl_errors`` (default) (2)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``status_ur``
     - ``ur_flood_32_tags`` (small) (8)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``status_ca``
     - ``cfg_read_ur_crs`` (default) (4)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``byte_count_mismatch``
     - ``stale_tag_reuse`` (small) (5)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``lower_address_mismatch``
     - ``cpl_errors`` (default) (2)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``payload_mismatch``
     - ``error_kinds`` (default) (1)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``nonfinal_ends_mid_rcb``
     - ``cpl_errors`` (default) (1)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``poisoned_completion``
     - ``cpl_errors`` (default) (3)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``poisoned_mid_request``
     - ``cpl_errors`` (default) (3)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``rcb64_nonfinal_on_boundary``
     - ``smoke`` (min) (48)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``rcb128_nonfinal_on_boundary``
     - ``read_pieces`` (default) (1)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``rcb64_final_off_boundary``
     - ``smoke`` (min) (18)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``rcb128_final_off_boundary``
     - ``read_pieces`` (default) (1)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``completion_after_timeout``
     - ``cpl_errors`` (default) (3)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``completion_after_reuse``
     - ``stale_tag_reuse`` (small) (2)
   * - ``dv/tb/tcl_cover_rmw.sv``
     - ``event_between_completions``
     - ``expiry_among_completion_stream`` (min) (11)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``free_to_waiting``
     - ``smoke`` (min) (61)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``waiting_to_complete``
     - ``smoke`` (min) (59)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``waiting_to_failed``
     - ``stale_tag_reuse`` (small) (21)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``waiting_to_retry``
     - ``cfg_crs_retry`` (default) (3)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``retry_to_waiting``
     - ``cfg_crs_retry`` (default) (3)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``retry_to_failed``
     - ``cfg_read_ur_crs`` (default) (1)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``complete_to_streaming``
     - ``smoke`` (min) (59)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``failed_to_streaming``
     - ``stale_tag_reuse`` (small) (21)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``streaming_to_free``
     - ``smoke`` (min) (61)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``streaming_to_quarantined``
     - ``stale_tag_reuse`` (small) (6)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``complete_to_free``
     - ``cfg_write_offsets`` (default)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``failed_to_free``
     - ``cfg_write_status`` (default)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``quarantined_to_free``
     - ``stale_tag_reuse`` (small) (6)
   * - ``dv/tb/tcl_cover_tag_tracker.sv``
     - ``quarantined_to_waiting``
     - ``contain_read_without_tag_link_up`` (default)
   * - ``dv/tb/tcl_cover_timer.sv``
     - ``expiries_128_in_one_tick``
     - ``timeout_burst_under_load`` (default) (2)
   * - ``dv/tb/tcl_cover_timer.sv``
     - ``expiry_waits_for_slot``
     - ``timeout_burst_under_load`` (default) (2)
   * - ``dv/tb/tcl_cover_top.sv``
     - ``reset_with_host_reads``
     - ``reset_traffic`` (default) (1)
   * - ``dv/tb/tcl_cover_top.sv``
     - ``reset_with_host_writes``
     - ``reset_write_traffic`` (default) (1)
   * - ``dv/tb/tcl_cover_top.sv``
     - ``reset_with_dma``
     - ``dma_reset_traffic`` (default) (1)
   * - ``dv/tb/tcl_cover_top.sv``
     - ``reset_with_link_traffic``
     - ``reset_write_traffic`` (default) (1)
   * - ``dv/tb/tcl_cover_tx_arb.sv``
     - ``posted_while_np_credits_out``
     - ``posted_not_blocked`` (default) (1)
   * - ``dv/tb/tcl_cover_tx_arb.sv``
     - ``posted_credits_out``
     - ``contain_aw_head_credit_stall`` (default) (3)
   * - ``dv/tb/tcl_cover_tx_arb.sv``
     - ``completion_credits_out``
     - ``completion_credits_ro`` (default) (1)
   * - ``dv/tb/tcl_cover_tx_arb.sv``
     - ``transmit_backpressure``
     - ``smoke`` (min) (11)
   * - ``dv/tb/tcl_cover_write_pack.sv``
     - ``mps_cut_128``
     - ``smoke_writes`` (min) (12)
   * - ``dv/tb/tcl_cover_write_pack.sv``
     - ``mps_cut_256``
     - ``posted_mixed_reads`` (default) (2)
   * - ``dv/tb/tcl_cover_write_pack.sv``
     - ``mps_cut_512``
     - ``contain_aw_head_credit_stall`` (default) (2)
   * - ``dv/tb/tcl_cover_write_pack.sv``
     - ``burst_ends_at_page``
     - ``contain_aw_head_credit_stall`` (default) (4)
   * - ``dv/tb/tcl_cover_write_seg.sv``
     - ``hole_at_row_end``
     - ``smoke_writes`` (min) (5)
   * - ``dv/tb/tcl_cover_write_seg.sv``
     - ``run_across_rows``
     - ``smoke_writes`` (min) (13)
   * - ``rtl/port/tcl_ob_write.sv``
     - ``aw_waits_for_rows``
     - ``contain_aw_head_credit_stall`` (default) (12)
   * - ``rtl/port/tcl_ob_write_pack.sv``
     - ``wrap_split``
     - ``smoke_writes`` (min) (11)
   * - ``rtl/port/tcl_ob_write_seg.sv``
     - ``pair_with_hole``
     - ``smoke_writes`` (min) (12)
   * - ``rtl/port/tcl_ob_write_seg.sv``
     - ``dw_split``
     - ``smoke_writes`` (min) (12)
   * - ``rtl/port/tcl_ob_write_seg.sv``
     - ``tlp_across_rows``
     - ``smoke_writes`` (min) (24)
   * - ``rtl/port/tcl_ob_write_seg.sv``
     - ``wide_address_tlp``
     - ``smoke_writes`` (min) (25)
   * - ``rtl/port/tcl_ob_write_seg.sv``
     - ``last_rows_empty``
     - ``random_traffic`` (write bench) (7)
   * - ``rtl/reasm/tcl_r_sequencer.sv``
     - ``write_answered``
     - ``smoke_writes`` (min) (13)
   * - ``rtl/reasm/tcl_reasm_barrier.sv``
     - ``held_while_other_passes``
     - ``barrier_passing`` (reasm bench) (1)
   * - ``rtl/reasm/tcl_reasm_barrier.sv``
     - ``release_beside_pass``
     - ``held_read_beside_direct_stream`` (reasm bench) (4)
   * - ``rtl/reasm/tcl_reasm_order.sv``
     - ``commit_release_and_promotion``
     - ``releases_beside_commits_and_promotions`` (reasm bench) (1)
   * - ``rtl/reasm/tcl_reasm_ready.sv``
     - ``three_spills``
     - ``releases_beside_commits_and_promotions`` (reasm bench) (1)
   * - ``rtl/reasm/tcl_reasm_rmw.sv``
     - ``crs_shown``
     - ``cfg_crs_retry`` (default) (4)
   * - ``rtl/reasm/tcl_reasm_rmw.sv``
     - ``crs_reissued``
     - ``cfg_crs_retry`` (default) (5)
   * - ``rtl/reasm/tcl_reasm_rmw.sv``
     - ``crs_past_limit``
     - ``cfg_crs_retry`` (default) (8)

Formal
======

``make formal`` runs SymbiYosys on one formal wrapper per unit under ``dv/formal``. Each wrapper
instantiates its unit at a small size, constrains the unit's inputs with assumptions taken from
the interface rules below, and keeps the ghost state a property needs, such as an owner bit per
cell or the issue order of two tags. Where k-induction needs more than the property itself, the
wrapper also states the invariant that makes it inductive, reading the unit's state through
hierarchical names (for example, every free cell sits exactly once behind the fill counter or in
its bank's free FIFO). Those invariants are proved with the rest. Yosys reads the sources
through ``read_slang`` with ``SYNTHESIS`` and ``FORMAL`` defined, so the simulation-only
assertion blocks of the RTL are left out. The RAMs take their flop paths, because at these sizes
every table of ``tcl_ram_1r1w`` is below 512 bits and every bank of ``tcl_ram_sp`` below 4096
bits (the cell buffer's banks hold 2048). There are two exceptions. The beat storage of the
completion queues in ``ob_order`` takes the register file macros, and the RAM wrapper's own
proof (``ram_1r1w``) takes every layout, the SRAM pair included. The macro wrappers in
``rtl/asap7`` are read as they are, but the behavioural cores they share are replaced by formal
stand-ins, because Yosys does not read the checks for unknown values of the simulation models.
A stand-in gives a free value wherever its model gives X. The register file one is in
``dv/formal/common``, and the fakeram7 one, which only ``ram_1r1w`` reads, sits beside that
wrapper.

Every property of the table below is written again as concurrent SVA at the end of the module
it covers, where Verilator checks it in every unit and top-level test, and the SVA versions keep
their own ghost state in the simulation-only block. Some were there before under other names
(``cell_not_owned`` for ``cell_taken_once``, ``issue_from_free`` for ``issue_only_free``,
``flush_only_when_walking`` for ``flush_only_waiting_tags``). Four kinds stay in the wrappers
only: the invariants that serve the induction (among them ``cell_in_one_place`` and
``free_tags_listed_once``, whose counting forms ``gauge_matches_owners`` and ``tags_conserved``
run in simulation), the order of entries through a FIFO (``entries_leave_in_order``), which
the FIFO's own test checks against a model queue, the RAM wrapper's read data
(``read_follows_rule``), which the RAM's unit test ``ram_random`` checks against a model array,
and the cover points that show what a bounded check reaches.

Properties
----------

Run times are wall-clock seconds of one ``make formal JOBS=2`` run on commit ``f9a9caf``, held
to two cores with ``taskset -c 6,7`` as on a 2-core CI machine. The shared 8-core machine was
busy with layouts and synthesis throughout. Its load average was 18.8 when the run started and
21.3 when it ended. Both cores were fully busy, and the run's own processes had about 1.6 of
them (``time`` counted 185 seconds of user and 11 of system time in 121 seconds of wall time).
Two files run at a time, and the tasks of one file run one after another.

Each file sets a time-out for its tasks: 420 seconds for ``tag_tracker``, 240 for ``contain``,
``np_queue`` and ``order_queue``, 120 for ``ram_1r1w`` and 300 for the others. We keep every
task in ``make formal`` below a third of its time-out in such a run, so that a slower machine
still has margin, and cut a task's size or depth rather than raise its time-out. In this run the
slowest tasks were the bounded check of ``cpl_reasm`` (31 of 300 seconds), ``tcl_tag_tracker``
(27 of 420) and the ``tcl_reasm_order`` task at 4 tags (19 of 300). A run made the same way on
``511a5ce``, before ``cell_alloc`` and ``ob_order`` had a time-out, took 115 seconds at a load
average of 15 to 24, and every task was within 4 seconds of its time in the table
(``tcl_tag_tracker`` took 31 seconds). The target has not been timed on an idle machine.

The engines were chosen by their run time on the same model and depth, in runs of single tasks with
``sby`` outside ``make formal``, two at a time, at a load average of 7 to 13. Yices found the
traces of the reach task and the planted fault of ``cpl_reasm`` in 8 and 3 seconds, where Bitwuzla
took 48 and 17 seconds. The bounded check of that file took 24 seconds on Bitwuzla, 93 on
Boolector, 146 on ABC's ``bmc3`` and 228 on Yices. The bounded check, the task at 4 tags and the
planted fault of ``tcl_reasm_order`` took 10, 15 and 6 seconds on Bitwuzla against 39, 25 and 10
seconds on ABC's ``bmc3``, and Yices did not finish that bounded check within the time-out. Every
run that finished reached its covers or failed at the same steps as on the other engines.

The second commit input of the per-ID order (DR-60) made every ``tcl_reasm_order`` task slower. On
commit ``88dc718``, just before it and at a load average of about 10, the four tasks took 81, 22, 3
and 11 seconds (then on ABC and Yices), against 126, 83, 9 and 44 seconds with it.

The cover task of ``tcl_reasm_order`` ran out of its 300 seconds twice at two AXI IDs once
configuration writes were answered beside the ready FIFO, because by our reading three
pushes in one cycle then need a write as the third tag, which no longer enters the FIFO.
At four AXI IDs it reaches every cover point in a few seconds.

A full proof closes by k-induction (smtbmc with Yices or Bitwuzla) or by ABC's PDR. A bounded
check gives its depth and the reason it is not a full proof.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 14 12

   * - Unit
     - Property
     - Engine
     - Result
     - Time
   * - ``tcl_cell_alloc``
     - ``cell_taken_once``: a cell handed out is not held by a tag or the drain.
       ``cell_in_one_place``: every cell is held, unused behind its bank's fill counter, or once
       in its bank's free FIFO. ``gauge_matches_owners``: the free cell gauge plus the held cells
       is the buffer size. ``cell_found_without_read``: a wanted cell is found in some bank
       whenever the sequencer reads none, so no cell is lost. ``pair_taken_once``: a second
       cell, wanted only in the cycle after the allocator promised one, is free and not the
       first cell. ``bank_free_agrees``: each bank's free count, which the promise reads, is its
       unused cells plus its free FIFO
     - k-induction, Yices, depth 3
     - full proof
     - 59 s on a loaded machine
   * - ``tcl_tag_tracker`` with its free list and timer wheel
     - ``issue_only_free``: a piece takes a FREE tag. ``quarantined_never_issued``: the offered
       tag is never QUARANTINED. ``steps_legal``: every state change is one of the tag states
       table. ``free_tags_listed_once``: a FREE tag sits exactly once in the free list and a busy
       tag not at all, a retired tag counting as listed from the cycle after its retire.
       ``outstanding_counts_busy_tags`` and ``idle_settled``: the outstanding count is the
       number of tags not FREE and the retired tag still on its way to the list, so when it
       equals the quarantined tags every tag is free or quarantined. ``free_tag_offered``: while
       a free list that may be used holds a tag and the limit allows another, a tag is offered
       within two cycles. The tracker's own copy of the property is checked in every
       simulation, which also reaches the list of tags from 256 up that the proof does not.
       The answer of a
       configuration write and the timer hand share a slot of the free list, so
       ``free_tags_listed_once`` also shows that neither free is lost
     - k-induction, Bitwuzla, depth 5
     - full proof
     - 25 s, in a run of this task alone and not in the run below
   * - ``tcl_order_queue``
     - ``first_beat_waits_for_barrier``: the first beat of an entry leaves only once both
       retired posted counts have reached the counts it recorded, compared modulo 2^32.
       ``entries_leave_in_order``: entries leave in push order and unchanged.
       ``nothing_leaves_while_contained``
     - k-induction, Yices, depth 4
     - full proof
     - 2 s
   * - ``tcl_np_queue`` (with its ``tcl_order_queue`` of 16 entries)
     - ``request_waits_for_barrier``: a request leaves only once both retired posted counts
       have reached the taken counts at its push
     - k-induction, Yices, depth 4
     - full proof
     - 8 s
   * - ``tcl_ob_seq``
     - ``ido_covers_own_peer_writes``: an IDO entry records a peer barrier no older than the last
       posted TLP of its own requester ID, unless that TLP has left. ``ido_covers_host_writes``:
       an IDO entry of the port's own ID waits for every host write. ``plain_waits_for_all``:
       an entry without RO or IDO waits for every posted TLP taken. ``barrier_reachable``: no
       barrier lies past the taken counts
     - k-induction, Bitwuzla, depth 2, with 4-bit and with 6-bit counts, fewer than half the
       count range outstanding
     - full proof
     - 2 s and 4 s
   * - ``tcl_ob_seq``, copy with the eviction before the fix
     - ``ido_covers_own_peer_writes`` must fail, with 4-bit counts
     - smtbmc, Bitwuzla, step 18 alone
     - fails at step 18, as expected
     - 3 s
   * - ``tcl_cpl_reasm`` (row write, allocator, cell buffer, barrier, per-ID order and
       sequencer)
     - ``take_with_want``: a cell is taken only with a want. ``free_only_held``: the sequencer
       frees only a cell that the row write took and nobody has freed since.
       ``cell_taken_once``: a cell handed out is not held. ``pair_taken_once``: the second cell
       of a spilled row is wanted, free and not the first cell
     - k-induction, Bitwuzla, depth 1 (``take_with_want``), smtbmc, Bitwuzla (the others)
     - full proof of ``take_with_want``, the others bounded, depth 12
     - 2 s and 25 s on a loaded machine
   * - ``tcl_cpl_reasm``, reach and planted fault
     - ``cell_freed`` and ``second_tag_freed`` are covered within depth 12. A copy whose
       sequencer frees a cell on every finished cell, even with none left in the list, must fail
       ``free_only_held``
     - smtbmc, Yices
     - covered at steps 8 and 9, the copy fails at step 8 as expected
     - 5 s and 3 s on a loaded machine
   * - ``tcl_ob_order``
     - ``peer_np_lookup_from_header``: a peer request looks up the table of recent peer IDs
       with the IDO attribute of its header and its Requester ID, and never takes the retired
       counts. ``cpl_lookup_from_header``: a completion of either source looks up with its RO
       and IDO attributes and its Completer ID. ``peer_np_plain_waits_for_all``,
       ``cpl_relaxed_takes_retired`` and ``cpl_plain_waits_for_all``: the barrier pushed with
       an entry is the taken counts without either attribute, and the retired counts for a
       completion with RO
     - k-induction, Bitwuzla, depth 1
     - full proof
     - 4 s
   * - ``tcl_ob_order``, copy that reads RO from the No Snoop bit
     - ``cpl_lookup_from_header`` must fail
     - smtbmc, Bitwuzla, depth 3
     - fails at step 2, as expected
     - 5 s
   * - ``tcl_reasm_order``
     - ``id_leaves_in_issue_order``: a tag issued on an ID while an earlier tag of that ID has
       not left the ready FIFO never leaves ahead of it. ``only_done_tags_leave``: a tag leaves
       only after its issue and its commit or its release from the barrier.
       ``promote_takes_successor``: the tag promoted at a pop is the one last linked behind the
       popped tag. ``write_not_queued``: a configuration write never enters the ready FIFO.
       ``write_done_at_once``: a write leaves toward its answer exactly in the cycle of its
       commit or release. The cover task, at four AXI IDs, reaches a release that meets the
       promotion of its tag (step 4) and three pushes in one cycle (step 6)
     - smtbmc, Bitwuzla, and Yices for the cover task
     - bounded, depth 10
     - 15 s, and 2 s for the cover task
   * - ``tcl_reasm_order`` at 4 tags
     - ``enter_once_commit``, ``enter_once_promote``, ``enter_once_release`` and
       ``one_push_per_tag``: from its issue to its next issue, and so in particular before its
       pop, a tag enters the ready FIFO at most once, whether it is pushed by its commit, its
       promotion or its release from the barrier
     - smtbmc, Bitwuzla
     - bounded, depth 10
     - 19 s
   * - ``tcl_reasm_order`` at 4 tags, copy whose issue keeps the successor bit
     - ``enter_once_promote`` must fail
     - smtbmc, Bitwuzla, depth 10
     - fails at step 9, as expected
     - 6 s
   * - ``tcl_reasm_rmw``, ``tcl_reasm_barrier`` and ``tcl_reasm_order`` at 4 tags
     - ``enters_ready_in_bound``: a tag whose final completion beat is taken enters the ready
       FIFO, or for a configuration write leaves toward its answer, no later than the second
       cycle after, and in every later cycle until then it is held by a named condition (an
       earlier read of its ID not yet popped from the ready FIFO, its commit held in the inbound
       posted barrier queue, or a CRS re-issue)
     - smtbmc, Bitwuzla
     - bounded, depth 9
     - 9 s
   * - The same path, reach and planted faults
     - ``pushed_in_bound``, ``pushed_at_predecessor_pop``, ``pushed_at_barrier_release``,
       ``pushed_as_commit_meets_promotion``, ``pushed_beside_release`` and
       ``write_left_toward_answer`` are covered within depth 9. A copy of the per-ID order whose pop marks a successor as head only when it is
       already done, and a copy of the barrier whose release sends a commit that passes in its
       cycle into the queue, must each fail ``enters_ready_in_bound``
     - smtbmc, Bitwuzla
     - covered at steps 4 and 5, the copies fail at steps 6 and 5 as expected
     - 7 s, 5 s and 3 s
   * - ``tcl_r_sequencer``
     - ``ready_tag_reaches_r``: a tag at the head of the ready FIFO while the sequencer is empty
       is popped in that cycle and shows its first R beat no later than the fourth cycle after
       the pop, as long as R is ready and no cell read yields, whatever the configuration write
       answer does. With the pop in cycle 4 of the completion-to-R budget, that is the R beat in
       cycle 8. ``write_answered_next``: a write that is done is offered on ``cfg_wr_done`` in
       the next cycle with its own AXI ID, SLVERR if the port was contained when it was done
       (``write_contained_slverr``), and only then (``write_answer_only_when_passed``).
       ``write_answer_held``: the answer holds still until taken. ``write_tag_freed``: the
       handshake frees the write's own tag and pulses ``cfg_retire``
     - ABC PDR
     - full proof
     - 1 s
   * - ``tcl_contain``
     - ``waiting_tag_flushed_in_bound``: every tag waiting or in RETRY at the trigger has its
       flush taken by the reassembly engine within 4·tags + 8 cycles of the trigger, or stops
       waiting first. ``flush_ends_in_two_passes``: once every tag is free or quarantined, no
       piece issues and the queues are empty, the port is contained within 2·tags cycles.
       ``flush_only_waiting_tags``
     - ABC PDR
     - full proof
     - 7 s
   * - ``tcl_ram_1r1w`` on a flop array, register files of one, two and four words a row and
       the SRAM pair, each with ``RdwOldData``, ``RdwNewData`` and ``RdwUndefined``, and a
       register file whose word spans two macros with ``RdwOldData`` (16 tasks)
     - ``read_follows_rule``: a read of the tracked address returns, in the next cycle, the word
       that the read-during-write rule gives. ``held_word_kept``, ``array_word_kept`` and
       ``held_lane_from_address`` place the tracked word in the held write or in the array
     - k-induction, Yices, depth 2
     - full proof
     - under 1 s each
   * - ``tcl_ram_1r1w``, reach and planted faults
     - ``read_while_held``, ``read_beside_row_write`` and ``read_during_write`` are covered
       within depth 6 on the 256 x 24 register file with ``RdwOldData``. A copy of that build
       whose bypass ignores the held word, and a copy of the SRAM pair that writes into the bank
       being read, must each fail ``read_follows_rule``
     - smtbmc, Yices
     - covered at steps 4, 5 and 4, the copies fail at step 4 as expected
     - under 1 s each

``tcl_reasm_order`` is bounded because PDR found no invariant within five minutes at 4 or 8 tags
(the chain flags, the tail, successor and ID tables and the ready FIFO together), and the
bounded check grows steeply with depth (its tenth step alone took about 10 seconds on Bitwuzla in
the run of the table, and 35 to 132 seconds on ABC's ``bmc3`` in earlier runs). With the pick at
the pop, PDR again found no invariant within ten minutes at 8 tags and two IDs (``abc pdr``,
stopped by its time-out).
At depth 10 the check covers two and three tags of one ID issued, linked, committed in either
order and popped, because the shortest order fault needs six cycles after reset. Since the pick
moved to the pop, a done successor can be popped in the cycle after its predecessor. A cover
task in the same file (``smtbmc`` with Yices, depth 10) shows that the check reaches a promoted
tag popped in the cycle after its predecessor (step 6), a commit that meets the promotion of its
tag (step 4), a link made in the cycle its tail is popped (step 4), and that same tail issued
again and pushed by its commit in its next life (step 8), and it fails if any of these is not
reached.

The four properties that a tag enters the ready FIFO once per life run as a task of their own
at 4 tags and two IDs, with the other properties removed, because together with the order
properties at 8 tags the tenth step had not finished after about three minutes, when it was
stopped. They are immediate
assertions in the wrapper, so they are checked in the cycle of the push, including the last
step, where the pop of a reused tag falls. The wrapper's other properties are concurrent and
are decided one cycle later, so at depth 10 they cover the first nine cycles. The copy whose
issue keeps the successor bit of the tag's previous life fails ``enter_once_promote`` at step
9. In its trace a tag gets a successor, is picked, is issued again as the head of the other ID
and is popped again, and that pop promotes the old successor, which is already done, a second
time. A later tag of the ID the reused tag now belongs to lies beyond the depth, and the unit
tests of the reassembly engine cover it.

Writing ``ido_covers_own_peer_writes`` found a fault in the table of recent peer IDs. An entry whose
ID stopped writing kept its count while up to three other IDs wrote. After 2^31 more peer posted
TLPs, which take about four seconds at one a cycle, that count looked newer than a live evicted
count in the modulo 2^32 compare, so a miss that picked it as victim replaced the live count and
marked it retired. An IDO entry of the ID whose count was lost then passed that ID's own posted
write. The eviction now compares only counts that are both outstanding. The count width of
``tcl_ob_seq`` is a parameter (32 in the block), so the wrapper proves the property with 4-bit and
6-bit counts, where the same wrap takes 8 or 32 peer writes. ``make formal`` also builds a copy of
the unit with the eviction as it was before the fix and expects ``ido_covers_own_peer_writes`` to
fail on it with 4-bit counts. It fails at step 18. In that trace the evicted count covers a waiting
write of the tracked ID, and a later miss picks an entry whose retired count is ten peer writes
older. The stale count looks newer in the 4-bit compare and replaces the evicted count, and the next
lookup for the tracked ID returns the retired count while its write waits.

The proof rests on the rule that fewer than half the count range is outstanding, which is what every
modulo compare of the block relies on. The wrapper counts the outstanding TLPs from the retired
count of two cycles before. The table marks a count retired one cycle after the retired count passes
it, and an evicted copy one cycle later. With the plain bound, PDR found ``barrier_reachable``
failing on an evicted count that had retired but was not yet marked, whose barrier lay eight behind
the taken count of 4-bit counts. That barrier had been passed already, so the case is harmless, but
the proof needs the margin. With 32-bit counts the margin is six numbers of 2^31. The induction
needs four invariants, which the wrapper proves with the properties: a live count lies between the
retired count the table last saw and the taken count, the table holds an ID at most once, the
retired counts of the last two cycles are ordered, and the tracked ID's last count, while it has not
left, sits in its entry or is covered by the evicted count. The wrapper marks that count as left
once the retired count reaches it, so that a count that left long ago cannot look outstanding again
after a wrap.

The reassembly engine's wrapper checks across units the two interface rules that the allocator proof
assumes. It takes issues, completions, expiries and flushes from free inputs under the rules of the
assumptions table, through a model of the engine's inputs that it shares with the wrapper of the
path to the ready FIFO below (``tcl_fv_reasm_inputs`` in ``dv/formal/common``). The model also
holds the tag tracker (tag states, the issue table and its registered read), which the engine's
three state writes update. The wrapper itself adds only the admission control rule, for which it
counts the cells reserved at issue and given back by the sequencer.
``take_with_want`` holds by construction in the row write stage, so it closes by induction at depth
1. ``free_only_held`` has no inductive form yet. It would need every tag's list (head, second cell,
tail and the link table, which points two cells ahead) to hold only held cells and no cell of
another list, and the same of the records, the ready FIFO and the sequencer's walk. The check is
therefore bounded. Its depth of 12 reaches the first free at step 8 and frees of a second tag from
step 9, so it covers a few tags with one or two cells each through the whole path. Every free within
that depth is the first of its cell, because a freed cell needs several more cycles to be taken,
committed and freed again, so the reuse of a cell is not covered. The twelfth step alone took about
19 seconds in the run of the table. In an earlier run it took about 35 seconds, and the thirteenth
about 100.

While the wrapper was written, the check found that a completion with beats past its Length that is
not flagged malformed at eop commits its tag without writing the tag's record, so the sequencer
frees the cells of a stale record. The receive parser flags every such completion at eop, and the
input model now states that rule as an assumption.

Together the containment and sequencer properties give the progress of a flush with a silent
device: every waiting tag is handed its flush within 4·tags + 8 cycles, and once the failed tags
have streamed their error beats the flush ends within two passes. The time the reassembly engine
takes from a taken flush to the tag's pick is not proved, so the whole flush has no proved bound
yet, and ``make target-containment`` measures it instead. In the same way the sequencer's bound
covers a read from the ready FIFO to R, and the check below covers the stages before it, from
the final completion beat to the ready FIFO, to a bounded depth.

The path to the ready FIFO has a wrapper of its own (``reasm_latency``). It instantiates the row
write stage, the barrier and the per-ID order, wired as in the engine, and takes its inputs and
the tag tracker from the same model as ``cpl_reasm``, with every read issued as one last piece of
whole beats. The cells and the sequencer are left out, because the row write takes its cell
without waiting and the sequencer only pops, so the pops and the retire writes come from free
inputs, as does the allocator's promise of a second cell for a spilled row. The wrapper hands them to the tracker model as the sequencer's pick and retire writes.
One tag is watched, an arbitrary constant. Its final completion beat is
the eop beat of a completion taken while the tag is WAITING, with the request's TC, whose sop
header ends the request: an error status, no data, or data that covers the Byte Count. A
completion that then fails its checks also ends the tag, so it counts as well.

The bound comes from the completion-to-R budget of the architecture chapter. The beat is taken
in cycle 1, and the tag commits in cycle 3, where it is pushed into the ready FIFO if it heads
its chain and its barrier has passed. So the bound is two cycles after the beat is taken. A
counter in the wrapper counts the cycles since then, and from the second on, the tag must be
pushed in that cycle or held by one of three conditions:

* An earlier read of its ID has not yet been popped from the ready FIFO. At the watched tag's
  issue the wrapper records which reads of its ID are issued and not yet popped, and it drops
  each one at its pop. A predecessor need only be popped, not finished on R, because its pop
  promotes the next tag.
* Its commit is held in the inbound posted barrier queue, from the commit that the barrier
  holds to the cycle that releases it. The queue releases in completion order, so this wait has
  no bound of its own (interface specification, section Host read completions). A commit that
  passes the barrier is never excused, even in a cycle in which the queue releases another tag.
* Its completion carries CRS for a configuration request that goes back for a re-issue. That
  ends the wait, and the completion of the re-issued request starts a new one.

The push must come in the very cycle a condition ends, which is what the design gives. A done
tag is promoted and pushed in the pop cycle of its predecessor, and a released tag that heads
its chain is pushed in the cycle of its release. A full ready FIFO is not a condition, because
the FIFO holds one entry per tag.

The check is bounded. k-induction fails on states where the wrapper and the row write disagree
about the packet in flight, and the per-ID order has no invariant that PDR finds (see above).
ABC's PDR ran for 15 minutes on this wrapper at 4 tags without a result. Alone on a loaded
machine, depth 9 took about 20 seconds, the tenth step alone about 40 seconds and the eleventh
almost four minutes, so ``make formal`` stops at depth 9. Within it the check reaches a push in
the bound cycle (step 4), a push at the pop of an earlier read of the ID, with the watched tag's
commit in that same cycle (step 5), and a push at a release from the barrier (step 5). A tag's
second life starts at step 7 at the earliest, so a reused tag's push, and a link behind a stale
tail, lie beyond the depth. The unit tests ``tail_pick_link_then_reuse`` and
``stale_tail_pick_meets_link`` cover those cases. A run at depth 12 outside ``make formal``, where
a reused tag can be pushed from step 10 on, passed in 29 minutes on a loaded machine (6.4
minutes of process time).

The copy whose pop marks a successor as head only when it is already done fails at step 6. In
its trace tags 1 and 0 are issued on ID 0 in cycles 1 and 2. Tag 1 commits in cycle 4, the cycle
in which tag 0's final beat is taken, and it is popped in cycle 5. That pop promotes tag 0
before it is done, the copy drops its head flag, and the commit of tag 0 in cycle 6 pushes
nothing.

The copy of the barrier whose release sends the passing commit of its cycle into the queue
behind it, as the queue did before DR-60, fails at step 5. In its trace tag 0 is held at its
barrier in cycle 4. The port is contained in cycle 5, so the queue releases tag 0, and the
watched tag 2, whose final beat was taken in cycle 3, commits past the barrier in that cycle
and is queued instead of going on to the chains. At 4 tags the queue is a flop FIFO, so the
queued tag would follow a cycle later, but the check already fails in cycle 5.

In simulation the property is split in two. ``final_reaches_order`` at the end of
``tcl_cpl_reasm`` asks that a tag whose final beat was taken reaches the per-ID order by the
second cycle after, unless the barrier queue holds it or CRS sends it back, and
``done_enters_ready`` at the end of ``tcl_reasm_order`` asks that a tag is pushed in the cycle
it reaches the order, on either of its two inputs, or in the pop cycle of the last earlier read
of its ID. Both check every tag. Each was run once
in the unit test ``random_one_id`` against a copy with a planted fault, and each fired, the
second on the promotion dropped as above and the first on a barrier that queues every commit
and so hands it on a cycle late. After DR-60 ``final_reaches_order`` was run again against two
copies of the barrier, and it fired on both: in ``random_one_id`` on a barrier that queues every
commit, and in ``held_read_beside_direct_stream`` on a barrier whose release sends the passing
commit of its cycle into the queue.

Eight planted faults run in every ``make formal`` (the old eviction, the unguarded free, the
RO bit, the successor bit kept at issue, the promotion dropped, the commit queued beside a
release above, and the held word's bypass dropped and the write into the bank being read
below), and ``make formal`` fails if any of them passes. The attributes in the
``tcl_ob_order`` properties are read through the header structs of the package, not through the
bit positions the unit uses. Together with the ``tcl_ob_seq`` and ``tcl_order_queue`` proofs they
show that every peer request and completion entry waits for the posted TLPs that the RO, IDO and
ID of its header call for.

Three of the proofs were also run once against a planted fault on a copy of their unit. An order
queue that let a first beat leave without its barrier failed ``first_beat_waits_for_barrier`` at
step 3, a containment walk that stalled while a flush was pending failed
``flush_ends_in_two_passes`` at step 29, and a cell allocator that dropped the odd freed cells of
one bank left ``cell_in_one_place`` undecided (its induction failed), which fails ``make formal``.

The RAM wrapper has a formal wrapper of its own (``ram_1r1w``), which proves the rule of the
common blocks document (section Read during write) on every layout that ``tcl_ram_1r1w`` builds. We track
one address, an arbitrary constant, and a ghost register keeps the last word written there,
with a flag that says whether it has been written since reset. For a read of that address the
wrapper works out the word the rule gives and compares it with the read data of the next cycle
(``read_follows_rule``):

* A read without a write of the address in its cycle must return the ghost word. The cycle
  after a write, while a register file holds it, falls under this case, so the hold must not be
  visible there.
* A read in the cycle of a write must return the ghost word with ``RdwOldData`` and the word
  being written with ``RdwNewData``. With ``RdwUndefined`` it is not checked.
* A read of a word not written since reset is not checked.

Each task is one layout and one rule, picked by the sizes below, and its name ends in the rule
(``old``, ``new`` or ``undefined``). ``RamAuto`` never picks the SRAM pair, because for every
size the register files cost less than twice the SRAM area, so the SRAM tasks set
``Impl = RamSramPair``. The other tasks leave the pick to ``RamAuto``.

.. list-table::
   :header-rows: 1
   :widths: 22 40 14 24

   * - Tasks
     - Layout
     - Words x bits
     - Macros
   * - ``flops_*``
     - flop array
     - 8 x 4
     - none
   * - ``regfile_*``
     - register file with one word a row, two banks
     - 64 x 24
     - two fakeregfile_32x46, stacked
   * - ``split_old``
     - register file with one word a row, the word across two macros
     - 32 x 50
     - two fakeregfile_32x46, side by side
   * - ``pack2_*``
     - register file with two words a row, as in the barrier queue
     - 256 x 24
     - one fakeregfile_128x64
   * - ``pack4_*``
     - register file with four words a row
     - 64 x 9
     - one fakeregfile_32x46
   * - ``sram_*``
     - SRAM pair
     - 128 x 33
     - two fakeram7_128x64, one a bank

The proofs close by k-induction at depth 2 because the wrapper also states where the tracked word
is kept, reading the macro models' arrays through hierarchical names. A held write of the
tracked address holds the ghost word, and otherwise the array does (in the SRAM pair, the bank
that the live value table names). In a packed register file the held lane register is the
one-hot decode of the held address. A read needs nothing more, because its result depends only
on the cycle before.

A reset clears the ghost flag, so no word written before a reset is checked after it. That is
the rule of the common blocks document (section Contents after a reset): a RAM's contents are
undefined after a reset, and every owner listed there, checked by reading the RTL, uses only
words written since. The layouts do differ across a reset. A register file that holds its
writes drops the write held at the reset, and the SRAM pair clears its live value table, which
loses every word kept in the second bank. In a bounded check of depth 7 with the ghost kept
across the reset and no access during it, run once outside ``make formal``, the flop array and a
register file without the hold kept their words, while the held register files and the SRAM
pair failed. No test or proof checks the owners against the rule.

The reach task shows that the check sees the cases the hold brings. On the 256 x 24 build with
``RdwOldData`` it reaches a checked read of the tracked word in the cycle its write is held
(step 4), beside a held write to the other word of its row (step 5), and in the cycle of a new
write to it (step 4).

The two planted faults are copies of ``tcl_ram_1r1w`` that each task makes with ``sed`` on its
own copy of the source, and a copy that comes out unchanged stops the task with an error. Only
``read_follows_rule`` is kept in them, so they fail on the property and not on an invariant. In
``held_hit_dropped`` the bypass of the 256 x 24 register file ignores the held word. The tracked
address 128 is written in cycle 1 and read in cycle 2, while the write is held, and the read
returns the macro's old word. In ``write_to_read_bank`` the SRAM pair writes into the bank it
reads. The tracked address 64 is written in cycle 1, and in cycle 2 a write of address 0 meets a
read of address 64. Both go to the bank that holds address 64, which has one port, so the write
lands on address 64 and the read returns an unspecified word.

Further faults were run once outside ``make formal``, as bounded checks of depth 7 on copies with
``read_follows_rule`` alone, and each failed: the flop array without its new data path
(``flops_new``) or with it used for old data (``flops_old``), the direct register file and the
SRAM pair without the new data bypass (``regfile_new``, ``sram_new``), a lane register decoded
from address bit 0 alone (the three ``pack4`` tasks), the new data hit taken for old data
(``pack2_old``, ``regfile_old``), a hold flag never set (``pack2_undefined``), a held address
stuck at zero (``pack4_new``, ``regfile_old``), the upper macro of a split word written with the
lower half (``split_old``), a read bank register stuck at zero (``regfile_new``) and a live value
table never written (``sram_old``). Without the new data bypass, ``regfile_undefined`` passed, as
it should.

The stand-ins give a free value where the simulation models give X, so the proof does not cover
the models' other checks for unknown values (an unknown enable or address corrupts the array) or
the read data that simulation poisons outside the cycle after a read. An SRAM pair of more than
one macro a bank and the fakeregfile_64x64 are in no task. Addresses at or above ``Words`` are
excluded by an assumption, and no task has such an address, because every ``Words`` is a power of
two.

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Wrapper
     - Size
   * - ``cell_alloc``
     - 16 cells (1 KiB), four banks of four
   * - ``tag_tracker``
     - 8 tags in one free list, two AXI IDs, every control field free
   * - ``order_queue``
     - Four entries of 4 bits, two posted sources with 32-bit counts
   * - ``np_queue``
     - The host queue as built (16 entries), 256-bit beats
   * - ``ob_seq``
     - One lookup, eight requester IDs (twice the table), 4-bit and 6-bit counts (32 in the block)
   * - ``cpl_reasm``
     - 8 tags, 16 cells (1 KiB) in four banks, 256-bit data, two AXI IDs, completion payload
       tied to zero because no property reads it
   * - ``ob_order``
     - One port of the min build (256-bit beats, 32 tags, 8 KiB), every stream free, payloads
       tied to zero
   * - ``reasm_order``
     - 8 tags, two AXI IDs, 4 tags for the properties of entering the ready FIFO once, and
       four AXI IDs for the cover task, because three pushes in one cycle need three chains
   * - ``reasm_latency``
     - 4 tags, two AXI IDs, 256-bit beats with the payload tied to zero, 16 cells
   * - ``r_sequencer``
     - 8 tags, 16 cells, 256-bit data, two AXI IDs
   * - ``contain``
     - 8 tags
   * - ``ram_1r1w``
     - Six sizes from 8 x 4 to 256 x 24 bits, one for each layout (see Properties)

The build range of the block starts at 32 tags and 8 KiB, so these sizes exist only in the
wrappers. Nothing in the proved logic depends on the tag or cell count beyond the widths of its
indices. The same holds for the posted count width of ``tcl_ob_seq``, whose compares all take
the top bit of a difference.

Assumptions
-----------

Every run starts in reset, and reset may be asserted again at any cycle. The other assumptions
follow the rules of the interfaces between units.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Wrapper
     - Assumption
     - Rule it follows
   * - ``cell_alloc``
     - A cell is wanted only while fewer than all cells are held
     - Admission control: a read is issued only when its cells are reserved, so a completion
       never needs a cell beyond the buffer
   * - ``cell_alloc``
     - The sequencer frees only a held cell, and a take comes only with a want
     - The R sequencer walks and frees the cells of one tag's list. The row write announces its
       cell in the cycle it is taken. Both are checked in ``cpl_reasm``, the first to depth 12
   * - ``tag_tracker``
     - A piece takes a tag only while one is offered, and takes the offered one
     - Tracker to outbound read: ``free_valid`` and ``free_tag`` are the head of the free list
   * - ``tag_tracker``
     - The read-modify-write stage, the pick, the retire and the answer write only out of their
       own states (WAITING to COMPLETE, FAILED or RETRY, RETRY to WAITING or FAILED, COMPLETE or
       FAILED to STREAMING, STREAMING to FREE or QUARANTINED, and for a configuration write
       COMPLETE or FAILED to FREE or QUARANTINED), a configuration write is never picked, and a
       CRS wait comes with the RETRY write
     - Tag states: each state is left only by its owner, and a configuration write is answered
       beside the ready FIFO
   * - ``order_queue``
     - None beyond reset. Retired counts and barriers are free
     - None needed
   * - ``np_queue``
     - The read engine pushes only while the queue is ready
     - Outbound read to NP queue: valid/ready, and the read engine takes a queue slot in the
       cycle it issues a piece
   * - ``ob_seq``
     - A source retires only numbers it has taken, fewer than half the count range are taken
       since the retired count of two cycles before, and the port's requester ID holds still
     - Outbound ordering: a source retires a number when the TLP that ends it is sent, and the
       credit-stall limit contains the port long before 2^31 posted TLPs wait
   * - ``reasm_order``
     - A tag is issued only after its pick, or a configuration write after the cycle it is done,
       committed once, not before two cycles after its issue, and popped only while the ready
       FIFO shows it. A configuration write is issued only while no other one is live
     - Tag states: a tag is issued only from FREE, which it reaches after STREAMING or, for a
       write, after its answer. A commit needs a completion, which needs a round trip on the
       link. One configuration request is outstanding per port
   * - ``r_sequencer``
     - A record is written once per pick or answer with a non-zero beat count, a cell count
       within its reservation and a write as one beat without cells, the ready FIFO shows only
       tags with a record and never a write, and holds its head until popped. A write's record
       comes only while no other write is in flight, and the write is done once, in its
       record's cycle or later
     - The done record is written once when a tag is done, the ready FIFO is a FIFO of reads,
       and one configuration request is outstanding per port
   * - ``cpl_reasm``
     - An issue takes a FREE tag, reserves its cells within the buffer and carries the record
       the read engine builds (a memory read of 1 to 4096 bytes with the cells its bytes span,
       a flush read, a configuration read, or a configuration write without cells)
     - Outbound read to tracker and admission control: a read is issued only when its cells are
       reserved, and the sequencer gives them back
   * - ``cpl_reasm``
     - The tracker's states follow the issue and the four state writes, its issue table is
       read one cycle after the tag is named, and a QUARANTINED tag may become FREE at any time.
       A configuration request is issued only after the retire of the one before
     - Tag states, the tracker's timer that ends a quarantine, and the outbound read engine's
       one configuration request per port
   * - ``cpl_reasm``
     - A completion beat, an expiry and a flush are held until taken. A packet starts with sop
       and ends with eop on the beat its Length gives, unless it is flagged malformed at eop
     - Receive parser: a sop beat of the wrong shape is dropped, and a wrong beat count is
       flagged at eop. Expiries come from the timer wheel and flushes from containment
   * - ``cpl_reasm``
     - Port controls hold still. Containment, the inbound posted numbers, R and the write
       answers are otherwise free
     - None needed
   * - ``reasm_latency``
     - The issue, completion, expiry, flush and port control rules of ``cpl_reasm``, without
       the cell reservation
     - As for ``cpl_reasm``. The row write takes the allocator's cell without a handshake, so
       the cell number is a free input
   * - ``reasm_latency``
     - The sequencer pops only while the ready FIFO shows a tag, and each pop moves the tag to
       STREAMING. A retire write comes only for a STREAMING tag or for a configuration write
       that is done, and a configuration write is issued only while no other one is open
     - R sequencer: ``ready_pop`` needs ``ready_valid``, the pick write is made at the pop and
       the retire write when the tag's last beat leaves, and the answer frees a write. One
       configuration request is outstanding per port
   * - ``ram_1r1w``
     - Read and write addresses are below ``Words``
     - Common blocks document, section RAM wrappers
   * - ``ram_1r1w``
     - A word written before a reset is not checked after it
     - Common blocks document, section Contents after a reset: no owner uses a word that it has
       not written since the reset
   * - ``ob_order``
     - None beyond reset. Headers, streams, credits and containment are free
     - None needed
   * - ``contain``
     - The reassembly engine takes a waiting flush at least every fourth cycle
     - Containment flush: the engine takes an event at most every other cycle and alternates
       between expiries and flushes
   * - ``contain``
     - Tag states, issues and queue levels are otherwise free
     - None needed

Not yet proved
--------------

Cell ownership across the whole reassembly engine is checked only to depth 12, so a cell that is
freed, taken again and freed a second time is not covered. The free list of tags from 256 up is
not covered by a proof either. The host NP queue's property is checked in simulation by the SVA
of the ``tcl_order_queue`` inside it. The bound from a read's final completion beat to the ready
FIFO is checked in ``make formal`` only to depth 9 at 4 tags, which reaches no second life of a
tag (one run at depth 12 outside it passed), and the wait at the inbound posted barrier has no
bound (see above).

Mutants
=======

``make mutants`` applies the one-line faults of the mutant table, drawn with ``shuf`` from lines
across the units, about half of them in control logic. The script ``dv/mutants/draw_mutants.py``
draws the lines from a fixed seed and gives each one a fault from a fixed list of operators:
swap ``==`` and ``!=``, ``&&`` and ``||``, ``&`` and ``|``, ``+`` and ``-``, ``>`` and ``>=``,
or ``'0`` and ``'1``, flip ``1'b0`` and ``1'b1``, turn ``<`` into ``<=``, or drop a ``!`` or
``~``. Lines in reset branches and in the simulation-only assertion blocks are not drawn. The table
``dv/mutants/mutants.tsv`` holds each fault's unit, class, file, line, old text, new text and the
one test that must catch it, named by its pytest node. It is committed before any run, a row leaves it only when it does not
build or its line is gone, and later draws only add rows. Each fault is applied to a copy of the
RTL and run against its tests. When an edit moves a drawn line within its file,
``draw_mutants.py --follow`` moves the row to the line that now holds its old text, and a row
whose text is gone from the file leaves the table. A survivor gets a new test or is shown equivalent with eqy or mcy,
and at most two are waived, each with its reason. A unit's share joins CI when its own tests
first pass.

Each row runs on its own copy of ``rtl``, ``dv``, ``syn`` and ``sw``: Verilator lint of the mutated
block first, so that a fault that does not build fails the row instead of counting as a kill,
then the row's named test alone, which builds only that test's bench and configuration. The
copies build without coverage and share one compiler cache, with paths taken relative to each
copy, so the Verilator runtime and the unchanged modules compile once. ``make mutants`` runs the
rows in parallel, one per pytest-xdist worker, within ``JOBS``.

One ``make mutants`` run with named tests, on two workers of the shared machine and on the tree
before the DMA read path moved to one AXI ID per read slot, took 62.5 minutes: 44 rows killed or
proved equivalent, ``m40`` waived, and ``m14`` failed because its eqy proof was stopped after
ten minutes, before it was waived. The kill of ``m15`` in that run came from the missing
register header, and a repeat with the header in place was killed by ``test_registers`` itself.
The inbound rows, ``m41`` to ``m44``, were first run against the per-slot read path in the
``.ci/run`` of ``a9e54a4`` (see Known issues, CI time), where every row then in the table was
killed, proved equivalent or waived. In the ``.ci/run`` of ``f404507`` every
row was killed or proved equivalent, and ``m14`` and ``m40`` were waived. Seven rows in the
reassembly engine moved to new line numbers with DR-71, their text unchanged.

The first draw gave 31 rows across the read path's units. Two have left the table because
their lines are gone (``m09`` from the rewritten NP queue and ``m12`` from the reworked front
end), and a second draw added 16 rows for the write engine, the ordering queues, containment,
the message unit, the inbound path and the router once their own tests passed. Of those,
``m39`` has left with the message unit's old output skid, whose event ready line is gone, and
``m19`` with the old condition for holding writes in ``tcl_ram_1r1w``, which now holds the
writes of packed register files as well (DR-64). ``m26`` has left with the allocator's old
single-cell pop, which the second cell of a spilled row replaced (DR-73), and ``m42`` with the
execute-stage test for ERR_FATAL, which moved to the posted queue's input (DR-78). The table
holds 41 rows, 20 of them in control logic, and every unit's share runs in CI.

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
     - 4
     - ``m14``, waived (``dv/mutants/waived.tsv``)
   * - Common blocks
     - 3
     - 3
     - none
   * - Reassembly engine
     - 9
     - 8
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
     - 1
     - 0
     - ``m40``, waived (``dv/mutants/waived.tsv``)
   * - Inbound path and DMA master
     - 3
     - 3
     - none
   * - Peer-to-peer router
     - 3
     - 3
     - none

``m27`` lets a loop in the payload realigner run one pass too far, and ``m36`` does the same in
the ordering queues' table of recent peer IDs. The extra pass writes an element that does not
exist, so the write is dropped and no output changes. ``make mutants`` runs eqy on them every
time instead of the tests, with the package read beside the mutated file.

``m40`` lets the message unit's loop that picks the winner's message record run one pass too
far. That pass matches only the INTx requester's grant index, whose record is built from the pin
levels instead, so no offered record changes, but eqy's partitions leave the grant index free
and cannot prove it, so it is waived.

``m14`` turns the register block's MPS clamp from ``>`` into ``>=``. The clamp then also fires
for a code equal to ``MpsMax`` and writes back the value the field already holds, so no
register changes. It used to count as killed only because the mutant copies lacked the register
header that ``test_registers`` reads, so that test failed on every copy. With the header copied,
its named test passes on the mutant, as an equivalent fault must. eqy splits
``tcl_regs`` into about 11,000 partitions and had proved about 1,600 of them after ten minutes,
which puts the whole proof past the run limit, so ``m14`` is the second waived row.

Known issues
============

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - A peer read's credit behind dropped TLPs
     - ``peer_read_credit_behind_drops`` fails on both builds. On the default build a peer read
       from port 0 was taken at cycle 414 and its MRd left port 1 at 426, but its non-posted
       header credit showed on ``fc_release_o`` only at 513, after the 96 posted TLPs dropped
       behind it had released one per cycle (87 cycles after the MRd on the small build too).
       The interface specification releases the credit when the router takes the read, and a
       dropped TLP in the cycle after its beat, with one TLP per cycle on ``fc_release_o``. It
       says neither which goes first when they meet nor how long the other may wait, so a
       device that keeps sending dropped TLPs holds the credit for as long as it does
   * - No bound on the credit hold or on host memory
     - A port whose old links' TLPs hold more than the spare room keeps ``link_disable_o``
       high for as long as host memory holds them, and no error or containment ends it.
       ``dma_link_cycle_credit_hold_reads`` holds the link down for 20,000 cycles with AR
       held. The interface specification gives no time limit for the hold, nor for a device
       read or write that host memory never answers, so a data link layer may wait forever
   * - Peer-bound writes at an egress port without posted credits
     - A peer write keeps its posted credits until it enters its egress port's ordering queues,
       and waits in the receive parser's peer write queue of four beats and the router's buffer.
       When the egress port has no posted credits those fill, and ``rx_ready_o`` of the source
       port falls although its device keeps to its credits (DR-84). Only requests with RO or IDO
       behind the write could have passed it, so no ordering rule is broken
   * - Inbound posted data FIFO size
     - 200 beats of 64 bytes (12.5 KiB) on a 512-bit build for 8 KiB of posted data credits,
       because a short posted TLP still takes a whole beat
   * - 128 expiries in one tick of the shortest length
     - ``timeout_burst_under_load`` makes the case with a tick of 1024 cycles, twice the
       shortest. Its 128 reads take about 130 cycles to issue, and its probe read places the
       ticks only to within about 320 cycles, so at a tick of 512 cycles the burst could meet
       a tick and expire over two. The unit test ``mass_expiry_under_full_rate`` covers the
       shortest tick
   * - Per-ID order in the reassembly engine (``make formal``)
     - A bounded check of depth 10, not a full proof, and the rule that a tag enters the ready
       FIFO once per life only at 4 tags, see Formal
   * - Cell ownership across the whole reassembly engine (``make formal``)
     - A bounded check of depth 12 that frees only held cells, not a full proof, see Formal
   * - ``make formal`` on a loaded machine
     - Held to two cores with ``taskset`` at a load average of 15 to 24, the target took about two
       minutes in each of two runs (``511a5ce`` and ``f9a9caf``), and no task took more than 31
       seconds, against time-outs of 300 and 420 seconds (see Formal). On one core
       (``taskset -c 7``) on ``ed61ade`` at a load average of 17 to 22, with both jobs sharing it,
       the target took 2 minutes 54 seconds and gave every task its expected result. Its slowest
       tasks were the bounded check of ``cpl_reasm`` (47 seconds) and ``tcl_tag_tracker`` (45
       seconds). Earlier runs at similar loads were slower. On ``ac9f392``, without ``taskset`` at a
       load average of about 20, the bounded check of ``cpl_reasm`` took 114 seconds and
       ``tcl_tag_tracker`` 106. At a load average of about 26, on the engines used then (Bitwuzla
       for every ``cpl_reasm`` task and ABC for ``reasm_order``), the reach task and the planted
       fault of ``cpl_reasm`` ran past their time-outs in one run, and the reach task and the
       bounded tasks of ``cpl_reasm`` and ``reasm_order`` in another. No run at that load has been
       made on the current wrappers, and a real 2-core machine has not been timed
   * - Final completion beat to the ready FIFO (``make formal``)
     - A bounded check of depth 9 at 4 tags, not a full proof, and no push of a reused tag lies
       within it (one run at depth 12 outside ``make formal`` passed), see Formal
   * - 533 MHz on the default build (``make synth``)
     - Met before placement only, with +99.1 ps of setup at WC in the default build and
       +147.6 ps in the min build (``make synth``, commit ``4898663``, the current RTL). The whole
       block has not been placed. A unit layout bounds its own logic, wires and clock tree
       against the port budgets, and the wires between units only by the allowance of 100 ps at
       each boundary. No run bounds the skew between the clock trees of different units or hold
       between units, and the logic that belongs to no unit (the inbound completer, the credit
       manager, admission control and the port's own logic) is timed only in the whole-block
       synthesis (see the timing chapter, section Port budgets)
   * - Flop stores of whole beats
     - After generic synthesis (``make synth-size``, commit ``511a5ce``) one default port holds
       70,502 flops and the shared units 58,467, mostly 512-bit beats in skid buffers, FIFO read buffers, FIFOs
       under the 4096-bit RAM limit and realigners (see the timing chapter). None could move
       into a RAM without adding cycles, so none has moved
   * - Gate-level check on larger builds
     - ``make gate`` simulates the netlist of the min build only, which passes (netlist of
       ``4898663``). The default build's netlist has not been simulated
   * - ``make pnr``
     - Misses with the port budgets. On the current RTL of each unit, the message unit, the
       DMA master, the error log, the host front end, the receive parser and the peer router
       pass (the receive parser with +19.3 ps of setup at WC and +0.8 ps of hold at BC on
       ``b0bae93``, the peer router with +12.6 ps and +10.8 ps on ``fd4195d``). The others
       have no final report, because their detailed routers (10 GB to more than 19 GB, on a machine
       of 24 GB) were stopped for memory, and after global routing the read engine misses by
       47.4 ps (its tag
       state outputs, whose budget is the floor), the inbound engine by 108.0 ps
       (``msg_ready_i`` into the posted execute stage's load), the ordering queues by 205.4 ps
       (the completion reservation from ``ib_cpl_i``) and the registers by 801.7 ps (a port
       block's answer to the APB answer, whose two port delays exceed the period in the
       budgets of ``c47ee46``). The write engine's detailed router was stopped by the kernel
       on its current RTL after it met setup and hold after global routing, and the reassembly
       engine has not been laid out on its current RTL (timing chapter, section Results)
   * - A TLP on the link when containment starts
     - It is cut after the beat in the transmit register, and the data link layer that
       containment disables must discard it
   * - Completion queue lines
     - Every line keeps a header sideband and a barrier, though only first beats need them. A
       separate header FIFO would save about a fifth of the completion RAM
   * - The barrier test at a queue head
     - A 32-bit compare behind the FIFO read mux. Its worst path has 672.6 ps to spare in the
       min build (``make synth``, commit ``e4be544``) and 463.6 ps in the default build
       (``make synth``, commit ``e17ecb3``)
   * - A port out of tags, cells or NP queue space
     - Reads for it wait in the front end's 32-entry read queue, and AR stalls for every port
       once all 32 entries wait
   * - Back-to-back one-beat host writes to one port
     - The write engine's AW ready comes from flops (DR-61), so an AW offered for the first
       time is taken at once only when the port's posted buffer is empty. On a busy port every
       AW is taken in its second cycle, and back-to-back one-beat bursts reach one AW and one
       beat every two cycles. A probe on the write engine's unit bench, outside the suite,
       measured 0.500 AW per cycle for 64-byte writes at 512 bits (1.000 before DR-61) and
       1.000 W beats per cycle for two-beat bursts. Bursts of two beats or more, and the 4 KB
       writes of ``make target-write-throughput``, are not slowed
   * - A write that waits at the head of AW (per-ID rule, no posted space, an ECAM write
       waiting for its W)
     - It holds every write behind it, because W arrives in AW order and the front end does
       not buffer a waiting burst's W. Reads are not held. For a port whose device stops
       returning posted credits, the wait ends when the credit-stall error has contained the
       port and its posted buffer has drained, ``CREDIT_STALL`` cycles (2^20 at reset) plus
       one cycle per buffered row and TLP (interface specification, section Host writes)
   * - Peer reads at 2 us of target latency
     - Far below the link. A requester port's 8 KiB peer completion reservation holds at most
       4 KiB of read data, so reads of 128 bytes or more reach about 6% of the link, and its 32
       peer read entries keep 64-byte reads near 3% (interface specification, section Peer
       throughput). The link would need a peer completion buffer of about 128 KiB per
       requester port, which the specification decides not to build
   * - Held reads in the read queue
     - The oldest held read of each ID is checked once per rotation over all held IDs, so a
       held read can wait up to one cycle per held ID (at most 32) after its ID has drained
   * - A configuration write that moves from FAILED to QUARANTINED
     - The tag states table has the step for a write that times out or fails an early check,
       but no top-level test makes it, so it has no cover point. The reassembly unit tests
       ``cfg_writes`` and ``cfg_writes_all_ones`` make it and check the state write, and the
       tracker's proof allows it
   * - The answer of a lent configuration write whose request turned void
     - The architecture sends such a tag to FREE, as the tag states table gives for the answer
       of a configuration write, but the tracker writes QUARANTINED for the answer of every
       lent tag, void or not. The tag then leaves quarantine at the hand's next visit, because
       its request is void, so it is freed late but never lost. Found by reading, no test makes
       the case
   * - Inbound posted barrier with IDO
     - A completion with IDO and without RO waits for the full barrier, because the
       reassembly engine sees no posted number per requester ID. It never passes wrongly
   * - IDs wider than 8 bits in the per-ID target rule
     - Tracked by their low 8 bits, which can hold a read longer than needed but never lets
       one pass wrongly
   * - Per-ID chains in the reassembly Murphi model
     - The pipeline model has no successor bit, no open flag per ID, no read-ahead of the
       successor and ID RAMs, no forward register and no split of issue and link, so it does not
       check the chains as built (see the models document, section Left out of the pipeline
       model). ``make formal`` and the reassembly unit tests cover them instead
   * - The reassembly Murphi model's run time
     - 191 and 297 s in two ``make model`` runs on the shared machine, close to the
       five-minute limit. With the promotion in the pick cycle it took 158 s in one run on a
       loaded machine
   * - Builds with 1024 tags and 12-bit IDs
     - At the top level only ``smoke`` and ``eight_bit_tags_exhausted`` run them in CI. The
       first has 280 reads outstanding on one port so that tags above 255 are used, and the
       second uses up tags 0 to 255 with ``TEN_BIT_TAGS`` clear. ``smoke_ten_bit_tags``, the
       one-port 1024-tag run of ``spill_beside_one_beat_read`` and the tests of the one-port
       256-bit 1024-tag build (see CI and regression) run in ``make regress``. The host
       front end's unit tests also run in CI on an 8-port build with 1024 tags and 12-bit IDs
   * - CI time
     - 27 min 26 s on a clean clone of ``f404507`` with 8 cores of an otherwise idle machine.
       ``make test`` ran 608 tests in 16 min 40 s (603 passed and 5 expected failures), and
       ``make mutants`` took 6 min 36 s (40 of the 42 rows it ran killed or proved equivalent,
       2 waived). ``time`` counted 150 minutes of user and 8 of system time, so a 2-core
       machine needs about an hour and a half. A 2-core machine has not been timed
   * - ``mrrs_throughput_128`` below the full link
     - At MRRS 128 the 256 tags of the default build hold 32.8 KB, about half of the 64 KB
       that 2 us of device latency needs, and a piece may not exceed MRRS. The test measures
       50.9% of the link against 97% (``make target-link-throughput``), as the architecture's
       budget predicts. MRRS 256 and above pass
   * - ``r_busy_one_id_one_port_64_bytes`` below 85%
     - A 64-byte read holds one tag for the whole round trip, so the 256 tags of the default
       build keep at most about 256 reads in 800 cycles in flight, about a third of R. The test
       measures 32.3% (``make target-r-busy``), and 32.0% with the promotion one cycle after
       the pick. R sits idle in 24 gaps of about 557 cycles, one per round trip of the tags,
       and between them streams each round's pieces one per cycle, as the unit test
       ``one_id_one_beat_stream`` also shows. Reaching 85% would take about 720 tags
   * - Device writes and host memory with several slaves
     - With ``WRITE_ORDER`` clear, posted order across slaves rests on host memory making a
       port's writes visible in issue order (DR-21). ``dma_ordered_write_poll`` shows the flag
       passing its data on host memory that does not, and never with the mode set (``make
       target-dma-throughput`` measures 10.6% of the link with the mode set for writes that
       stream over two slaves with a B round trip of 533 cycles)
   * - A port's own slow reads
     - A port's reads to a slow slave delay its later reads once they hold every read slot or
       most of the 256-beat read buffer (DR-31), and a slave that stops accepting ARs holds
       the master's AR slice for every port (DR-33, shown by the unit test
       ``ar_refused_holds_ports``). Both are stated limits of the DMA master
   * - Device writes that move between slaves
     - Writes to another slave wait for a B round trip, in the block with ``WRITE_ORDER`` set or
       in an interconnect that keeps one ID at one slave, so streaming writes across 4 KiB
       granules do not fill the link when the round trip is long (DR-32,
       ``ordered_write_throughput_4k_granule`` measures 52% at a 60-cycle B in ``make test``)
   * - Device reads behind posted writes with RO or IDO
     - A device read waits for every earlier posted write of its port even when RO is set, or
       IDO with another requester ID, where PCIe would let it pass. This is stricter than needed
       and costs latency, but it never reorders wrongly
   * - Read requests in the reference model
     - The model knows when a held read reaches its port only to within a window around the
       RLAST that ends its hold, because the specification bounds the cycle in which the read
       queue's rotation moves a released read but does not give it (see the models document,
       section Read order in the transaction model). Inside the window the order of the held
       read and reads of other IDs is not checked. An MRd identical to one of another ID in a
       free order is checked against posted writes from the earlier arrival of the two. Pieces
       that containment may have dropped bind no order. A read behind one of its ID that
       containment may have sent to either target gets a window that opens at its AR, or 1 cycle
       before the first RLAST that may end its hold, and closes after the RLAST that ends it for
       certain. A read accepted while released reads of its ID may still wait aside gets a
       window from its AR to one rotation past the window of the last of them. The wait of a
       read whose ID already has 2·tags − 1 reads outstanding is not modelled
   * - Timing of the peer decode
     - The router's window decode result reaches the inbound engine's inputs through logic in
       the receive parser. In the min build every path from the receive parser through the
       router has at least 789.8 ps to spare (``make synth``, commit ``e4be544``), and in the
       default build at least 437.6 ps (``make synth``, commit ``e17ecb3``)
   * - A first cell read that yields when one bank holds the only free cells
     - A cell write picks a bank that the R sequencer is not reading. When every free cell of
       the port is in the bank being read, the read yields for one cycle instead. If that read
       is the first read of a piece that is due, its first R beat is one cycle later than the
       interface specification allows (section R data and order). All free cells can sit in
       one bank only when the buffer is nearly full. No test leaves every free cell in the bank
       being read, so the cover point ``read_yields_to_write`` is listed as a known miss
   * - Configuration write timeouts in the reference model
     - The model does not time out a configuration write whose completion never comes. It
       keeps the write waiting, reports its SLVERR B as a B while the write waits and as
       OKAY expected, counts no timeout and does not wait for the tag's quarantine before the
       idle check. The block answers SLVERR as the interface specification requires (section
       Configuration writes). ``cfg_write_timeout`` (min build) makes the case
   * - Pieces that the model's latency check leaves out
     - The check binds only the pieces that the conditions of the latency target cover and
       that the model can see meet them (see the models document, section Latency check in
       the transaction model). In tests that throttle R most pieces are left out because
       RREADY is low before their deadline, and pieces behind an open read of their ID are
       left out in every test. A barrier behind a message, an MSI write or a dropped write
       stays unknown until a later write of the port returns B. No bound is checked for the
       pieces left out, because the specification gives none
   * - Mutants ``m40`` and ``m14``
     - Waived, see Mutants. Both are equivalent faults whose eqy proofs do not finish, and two
       is the limit
