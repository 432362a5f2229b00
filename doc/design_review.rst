=============
Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had only the
requirements and the plan. Each finding below comes with the case that breaks the plan, and the
architecture and interface specifications already contain its fix. A second reading of the
plan against the requirements found six more cases, DR-15 to DR-20.

The last column names the tests and runs that cover the case, from the test plan in the
verification document. Unit tests, formal tasks, assertions, cover points and make targets are
marked as such, and the other names are top-level tests.

Review of the architecture
==========================

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A 4-byte ECAM read at offset 0x10 expects Lower Address 0x10, but the device answers with
       Byte Count 4 and Lower Address 0, so every such read returns SLVERR and enumeration fails.
     - high
     - A configuration tag expects Byte Count 4 and Lower Address 0, and its DW is placed by the
       request address.
     - ``cfg_read_offsets``, ``cfg_write_offsets``
   * - DR-2
     - Peer reads of 16 KiB from port 1 to a device on port 2 fill port 1's completion buffer
       while port 1 waits for posted credits. Port 2's receive stream stops, and its DMA writes
       and host reads stall with it.
     - high
     - A peer read is forwarded only once its whole completion size is reserved in the
       requester port's completion buffer.
     - ``peer_read_reserve``, unit ``peer_read_reserve`` of the router, unit ``random_traffic``
       and ``containment_discard`` of the ordering queues (the reservation rule)
   * - DR-3
     - An ID writes a configuration register and then a BAR on one port. The posted write's
       early B overtakes the configuration write's late B.
     - high
     - For writes, each port's ECAM range is a target of its own under the per-ID target rule.
     - ``cfg_write_then_mem_write``, unit ``test_write_cfg_then_mem``
   * - DR-4
     - A sparse-strobe 4 KB write becomes 512 MWr TLPs. Its B returns after 64 cycles and a
       read issued then passes most of them.
     - medium
     - The burst holds one posted number that retires only when its last TLP leaves. The number
       is taken when the last W beat is buffered (DR-20).
     - ``write_sparse_then_read``, unit ``random_traffic`` of the ordering queues (bursts of
       several TLPs under one number), unit ``sparse_strobes`` of the write engine
       (``seq_last`` on the last TLP of each burst)
   * - DR-5
     - A device writes a descriptor and asserts INTA, and the interrupt record leaves before the
       write's B.
     - medium
     - INTx and error messages take numbers in the inbound posted sequence and act only after
       their barrier.
     - ``intx_after_dma_write``, unit ``messages_in_posted_order``
   * - DR-6
     - A fatal error after 4 beats of a 16-beat write burst to one port loses the B and can stop
       the shared W channel.
     - high
     - An accepted burst always takes all its W beats, and its B is SLVERR unless it was already
       sent.
     - ``contain_mid_write_burst``, unit ``test_contained`` (front end), unit
       ``containment_mid_burst`` (write engine)
   * - DR-7
     - A complete read held at its posted barrier is never answered after containment, because
       discarded inbound writes never retire their numbers. The per-ID rule then blocks the ID
       at every port.
     - high
     - The flush fails every tag not already streaming, and discarded inbound posted numbers
       retire at once. Containment does not reset the tag tables or the sequencer.
     - ``contain_read_at_barrier``, unit ``flush_walk``
   * - DR-8
     - DMA AXI IDs are reused after release while old transactions are still on AXI, so old R
       data reaches a new device read.
     - high
     - DMA slots and posted numbering survive containment, and release waits until the port has
       no DMA transaction outstanding. Every read carries the ID of its read slot, and the slot
       is free again only after the read's RLAST, so a result that returns after containment
       meets its own read and is dropped (DR-22, DR-30).
     - ``contain_dma_release``, unit ``containment_with_dma_in_flight``
   * - DR-9
     - UR completions quarantine their tags for a whole timeout, so 32 UR reads empty a 32-tag
       port and stall the shared AR channel.
     - medium
     - Only timed-out tags and tags that fail before their final completion are quarantined.
     - ``ur_flood_32_tags``
   * - DR-10
     - Containment answers wait behind the round-robin R merge. 1024 error beats interleaved
       with three ports of 4 KB reads take about 94 us, past the shortest timeout of 50 us.
     - high
     - A flushing port has strict priority at the R merge, and its error beats read no cells.
     - ``contain_answer_time``, unit ``test_merge_urgent`` of the front end, unit ``flush_walk``
   * - DR-11
     - Tags of one ID are promoted only after the head finishes, so one-ID traffic of 256-byte
       reads keeps R at most 44% busy. A commit racing the promotion of the same tag can hang
       the ID.
     - high
     - The next tag is promoted when the head is picked, and a commit and a promotion of the
       same tag in one cycle are compared directly.
     - ``r_busy_one_id_one_port``, ``r_busy_one_id_all_ports``, ``r_busy_many_ids_one_port``,
       ``r_busy_many_ids_all_ports``, unit ``same_cycle_commit_and_promotion``
   * - DR-12
     - The tag state needs three writes and four reads per cycle, more than any split table
       gives.
     - medium
     - The state is held in flops with one write enable per owner. The head cell and cell
       count reach the sequencer with the finished tag (in its done record), so the sequencer
       never reads the list tables.
     - unit ``all_owners_every_cycle`` and the owner assertion in the tracker
   * - DR-13
     - The timer hand has no slack and waits behind completions, so 128 tags expiring in one
       tick under full-rate traffic fire up to two ticks late.
     - medium
     - Expiries and flushes take the slot ahead of the next received packet, and the tick is at
       least twice the tag count in cycles.
     - ``timeout_burst_under_load``, unit ``mass_expiry_under_full_rate``
   * - DR-14
     - At 2 us of device latency a 4 KB read holds its cells about 2.22 us, so 64 KiB keeps the
       link only about 94% busy when MRRS is 1 KB or more.
     - medium
     - MRRS resets to 512 bytes, which fits, and the budget is stated in the architecture.
       Reads are now also cut at a piece limit below MRRS (DR-28), so larger MRRS values fit too.
     - ``mrrs_throughput_256`` to ``mrrs_throughput_4096``. ``mrrs_throughput_128`` runs as
       well and stays below the link for lack of tags (Known issues in the verification
       document)

Second review of the plan
=========================

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Decision
     - Test or run
   * - DR-15
     - Comparing the completer ID drops valid configuration completions. A device answers with
       bus 0 device 0 before its first configuration write, and a switch reports UR with its
       own ID.
     - high
     - The completer ID comparison is removed. Completions are matched by requester ID, tag and
       TC.
     - ``cfg_read_completer_id``
   * - DR-16
     - A forwarded peer read has no entry and no timer, so a failed target port blocks the
       requester port's DMA reads forever.
     - high
     - Each forwarded peer read keeps an entry (requester ID, tag, remaining bytes, deadline)
       that its completions are checked against. On a timeout the requester gets a CA
       completion for the remaining bytes and on containment of the target a UR completion,
       and what the entry has not used of its reservation goes back to the requester port's
       completion buffer. On containment of the requester no completion is sent. The entry is
       then quarantined for one more timeout.
     - ``peer_read_target_dies``, unit ``peer_read_target_dies`` and ``completer_error_status``
       of the router
   * - DR-17
     - A completion for a host read passes an earlier peer-bound posted write from the same
       device.
     - high
     - Peer-bound posted requests join the source port's inbound numbering. They retire when
       their first beat enters the egress port's ordering queues, where they take their
       outbound number, or when they are dropped.
       Peer writes are numbered apart from host writes at the egress, and the router gives one
       retire pulse per write and source port, which retires the write's entry in the source
       port's inbound posted queue.
     - ``peer_write_then_host_read``, unit ``random_traffic`` of the ordering queues,
       unit ``forward_every_pair`` and ``containment_source_and_target`` of the router (one
       pulse per write)
   * - DR-18
     - During containment, a complete read waiting at its barrier can return OKAY after the
       write before it was discarded, or be answered twice when a flush meets a pick.
     - high
     - A containment flag is set before discarded numbers retire, and the sequencer answers
       every pick with an error while it is set. Injected flushes change only waiting tags.
       Built in the reassembly engine.
     - ``contain_read_at_barrier`` and ``contain_read_at_barrier_b_held``, unit
       ``contained_and_flush``
   * - DR-19
     - One unanswered read on a bad port stops host reads to every port, through the per-ID
       target rule and the single AR channel.
     - high
     - Decoded reads wait in a 32-entry read queue with one list per target. A read held by
       the per-ID rule waits aside with the later reads of its ID, and other reads pass it. AR
       stalls only when 32 reads wait. Writes keep one AW queue, because W arrives in AW order,
       and that limit is listed among the known issues.
     - ``hol_blocked_port``, unit ``test_read_side_buffer`` and ``test_read_queue_full``
   * - DR-20
     - Reads wait for write data that has not arrived, which deadlocks a legal AXI master that
       issues the read before sending W.
     - high
     - A write burst takes its posted number when its last W beat is in the posted buffer,
       before B, so reads issued before that do not wait for it. Built in the write engine.
     - ``read_before_write_data``, unit ``early_b`` (number and B with the posted stream held)

Review of the DMA master's ID scheme
====================================

The inbound path first moved from one AXI ID per device read to one read ID and one write ID
per port, so that host memory returned a port's R data and B responses in request order and
the completer needed no reorder storage. That change was reviewed in the same way, by a
reviewer who had only the requirements and the specification of the DMA master, the device
requests and the inbound path, and its findings are DR-21 to DR-27. Their fixes (one read ID
per slot with a read buffer in the completer, 512 writes per port waiting for B, and the
ordered-write mode) change the architecture again, so their specification went to the same
review before the RTL was written. Its findings are DR-30 to DR-33.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-21
     - Host memory has two controllers interleaved at 4 KB behind an interconnect that passes
       same-ID writes to different slaves and puts their B responses back in order. A device
       writes 512 bytes of data to the first controller and then a 16-byte queue entry to the
       second. The second controller is idle and the first is busy, so a CPU polling the entry
       sees it about 280 cycles before the data and reads stale data.
     - high
     - ``DMA_CTRL.WRITE_ORDER`` holds a write to another interleave granule (``GRANULE``)
       until the B responses of the port's waiting writes have returned. With the mode off,
       its reset value, the DMA master section states that host memory must make one ID's
       writes visible in issue order.
     - unit ``ordered_writes_two_slaves`` (the flag never passes its data with the mode on),
       ``unordered_writes_two_slaves`` (it does with the mode off), ``ordered_write_throughput``
       and its ``_one_granule`` and ``_4k_granule`` runs, ``dma_ordered_write_poll`` at the
       top level, and ``dma_throughput_write_order`` in ``make target-dma-throughput``
   * - DR-22
     - An interconnect that stalls a same-ID transaction to a different slave serializes a
       port's reads across two controllers. With 100 cycles of read latency, 4 KB reads that
       alternate controllers deliver 64 beats every 164 cycles (39%, 13.3 GB/s against the
       31.5 GB/s the link needs).
     - high
     - One ARID per read slot. Each R beat is written into the read buffer lines of its own
       read, a completion leaves once whole after reserving its outbound space, and
       completions of different reads may pass each other.
     - unit ``slot_reads_alternating_512`` and ``_4096`` (two slaves 100 cycles away behind
       an interconnect that keeps one ID at one slave), ``dma_throughput_two_slaves`` in
       ``make target-dma-throughput``
   * - DR-23
     - With the same interconnect, port 0's read to a slow slave parks in the single AR slice
       behind its earlier reads to another slave, and port 1's reads wait behind it at about
       one AR every 250 cycles. Containing port 0 does not help, because an AR cannot be
       withdrawn.
     - high
     - Removed for reads by the DR-22 fix, because a port's later reads carry other ARIDs. For
       writes the specification states that such an interconnect lets one port's slow write
       target delay the AW of every port.
     - unit ``slot_reads_two_slaves`` (one slave 2,000 cycles late, both ports' fast reads
       finish first), ``dma_slow_slave`` at the top level
   * - DR-24
     - The completion-stream table of the architecture gives 92.4% as the need of a 256-bit
       build, but 32 bytes per cycle at 533 MHz carry 17.1 GB/s, 54% of a 31.5 GB/s link.
     - medium
     - The table and the DMA master section now say that a 256-bit build fits links up to
       about 15.75 GB/s (Gen5 x4 or Gen4 x8).
     - unit ``throughput_4096`` of the inbound bench on the 256-bit build (completion stream at
       least 92.4% busy, about 15.8 GB/s at 32 bytes per cycle)
   * - DR-25
     - Four ports reading host memory at once share one 512-bit master, so each gets about
       8.5 GB/s with equal weights.
     - medium
     - Stated in the DMA master section. One master at 533 MHz carries 34.1 GB/s in each
       direction for all ports together.
     - ``dma_throughput_four_ports`` (four ports read 4 KB at once, the master at least 95%
       busy and each port within 10% of 8.5 GB/s, ``make target-dma-throughput``)
   * - DR-26
     - Sixteen writes per port waiting for B keep 2 KB in flight at MPS 128, so the B round
       trip must stay under about 41 cycles for the port's writes to fill the link (76 cycles
       at MPS 256, 145 at MPS 512).
     - medium
     - The posted numbers of writes waiting for B sit in a FIFO of 512 entries in RAM, which
       covers a B round trip of 533 cycles at MPS 128, 256 and 512.
     - unit ``write_depth_slow_b_128``, ``_256`` and ``_512`` (W 100% busy with B 533 cycles
       after the last W beat), ``dma_throughput_write_round_trip`` in
       ``make target-dma-throughput``
   * - DR-27
     - R is held while one port's completer has no room, and RREADY is shared, so a full port
       would stall R for every port.
     - medium
     - A read is sent to AXI only once its slot and its read buffer lines are taken, so the
       completer has room for every R beat and R is never held for a port. The DMA master
       section says so.
     - ``dma_backpressure`` (R taken while the completion side is throttled)
   * - DR-30
     - Containment starts while a 4 KB device read waits 600 cycles for a slow slave, and
       software writes RELEASE at once. The master's busy count falls at RLAST, the release
       takes effect, and the last completion, whole two cycles later, finds the port running
       and is sent to a device that was reset by the link going down. A fifth read that waited
       in the completer's record FIFO for lines goes to AXI after the release in the same way.
     - high
     - The completer drops every request and completion while the port is contained, and its
       ``busy`` (any slot, line, request or completion held) joins ``dma_busy``, so the
       release waits until the completer is empty.
     - unit ``contain_slow_read_release``
   * - DR-31
     - A port reads 4 KB alternately from a slave 100 cycles away and one 2,000 cycles away.
       Four slow reads hold all 256 lines, and the fast reads behind them wait in arrival
       order, so the port's fast reads fall to about 25% of the link.
     - medium
     - No change to the design. The DMA master section states the bound (a port's slow reads
       delay its later reads once they hold every slot or more than about 256 - (L + 42)
       lines), and the throughput claim of DR-22 and DR-23 is for reads of other ports.
     - unit ``slot_reads_two_slaves`` (another port untouched, own fast reads with one slow
       read outstanding)
   * - DR-32
     - With two slaves interleaved at 4 KB and a B round trip of 533 cycles, a port streaming
       512-byte writes waits a round trip at every granule change, with the mode on or with an
       interconnect that keeps one ID at one slave, so W carries about 11% of the link.
     - medium
     - No change to the design. The DMA master section gives the figure for streams that move
       between slaves, and states that the 512 writes fill the link while a port's writes stay
       at one slave.
     - unit ``ordered_write_throughput_4k_granule`` (granule changes cost throughput)
   * - DR-33
     - The slow slave accepts 16 reads at most. Port 0 sends 17 reads to it, and the 17th AR
       holds the master's one AR slice for about 125 cycles per accepted AR, so port 1's reads
       wait behind it.
     - low
     - No change to the design. The DMA master section states that host memory must accept
       every AR it is offered, or at least the slots of every port.
     - unit ``ar_refused_holds_ports`` (port 0's 17th AR held until the slow slave returns a
       read, and port 1's reads get no AR and no completion before it is taken)

Review of the read piece size
=============================

Read pieces are cut at the smaller of MRRS and a piece limit of the port, so that a 4 KB MRRS
no longer leaves the link waiting for whole 4 KB reservations. That change was reviewed before
its RTL by a reviewer who had no part in it, with the specification of the change and the rest
of the interface specification. The reviewer recomputed the piece limits, the examples and the
hold times and found the two cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-28
     - With the limit taken from the build's tag count, software sets ``TAG_LIMIT`` to 32 on the
       default build and keeps MRRS 4096. Every 4 KB read becomes eight 512-byte pieces, 32 of
       them hold 16 KiB, and the port carries 7.9 GB/s, a quarter of the link, where 4 KB pieces
       gave about 91%.
     - medium
     - The limit is taken from the usable tags (``TAG_LIMIT``, and 256 while ``TEN_BIT_TAGS``
       is clear) rounded down to a power of two, sampled with MRRS when the AR is cut. With 32
       tags the limit is 2048 bytes.
     - unit ``piece_limit_follows_tags`` of the read engine
   * - DR-29
     - The text said that the cut keeps the link full at large MRRS, but in a legal build of
       64 KiB and 32 tags at MRRS 4096 the best piece, 2048 bytes, carries about 96.5% of the
       link, and no cut does better.
     - low
     - The architecture's budget says that the cut fills the link in the default build and
       gives the figure for a build with few tags.
     - ``make target-link-throughput`` for the default build (MRRS 256 to 4096). The
       figure for 32 tags is arithmetic, and no test runs that build at MRRS 4096

Review of the timer and containment tests
=========================================

The per-run cover point data of the CI set showed three tests that pass without making the
case they are written for, and the containment target had been measured with the software
trigger alone. The two findings below were traced against the interface specification, and
in both the design was right and the tests were changed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-34
     - ``timeout_burst_under_load`` counted 128 timeouts, but its background reads held every
       cell of the port, so the 128 doomed reads were issued one by one as cells came free,
       over more than one tick, and their expiries fell into several ticks
       (``expiries_128_in_one_tick`` stayed at zero). ``contain_release_queued_read`` released
       its port while the waiting read sat in the held set of the per-ID rule, which is not the
       port's list, and ``dma_reset_traffic`` reset the block 150 cycles after its device
       requests, when the DMA master had nothing open.
     - medium
     - The background leaves room for the burst, a probe read that times out places the ticks,
       and the burst starts just after the latest tick it allows. The release test adds an
       episode in which every tag is quarantined, so reads wait in the port's own list through
       the release, and the model excuses them from the flush. Host memory holds AR until the
       reset.
     - ``timeout_burst_under_load``, ``contain_release_queued_read``, ``dma_reset_traffic``,
       with the cover points ``expiries_128_in_one_tick``, ``release_with_read_queued`` and
       ``reset_with_dma`` hit in their runs
   * - DR-35
     - The answers after a fatal error were measured only after a ``TRIGGER`` write, with no
       device read outstanding. A fatal error that the block finds itself, an ERR_FATAL
       message and a link down reach the flush through other paths (the error log, the message
       unit, the link state), and none of them was measured, nor were their cover points with
       reads, writes, configuration writes and DMA outstanding hit in CI.
     - medium
     - Each trigger is measured with reads of every size, two writes waiting for W, a
       configuration write and a device read on the DMA master outstanding, while the other
       ports carry reads and writes that must not be touched. No design change was needed.
     - ``contain_answer_time_fatal_error``, ``contain_answer_time_err_fatal``,
       ``contain_answer_time_link_down``, ``contain_answer_time_credit_stall``, the
       ``_all_ports`` variants (``make target-containment``)

Faults found by the formal proofs
=================================

Writing the formal proofs found the two cases below. The first needs 2^31 peer writes in the
full build and nine with 4-bit counts, which is why the count width of the unit became a
parameter.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-36
     - Peer ID A writes and is evicted from the table of recent peer IDs while its write waits,
       so the evicted count is A's. Another ID's entry has retired, and after 2^31 more peer
       writes its stale count looks newer than A's in the modulo 2^32 compare. A miss that picks
       it as victim replaces A's count and marks it retired, and an IDO entry with A's ID then
       passes A's own write.
     - high
     - A victim whose count has retired never replaces an evicted count that has not.
     - ``make formal``, ``ob_seq`` (k-induction at 4 and 6 bits, and the old eviction failing at
       step 18)
   * - DR-37
     - A completion with more beats than its Length reaches the reassembly engine without the
       malformed flag. Its tag commits at eop but its record is never written, because the
       extra row that would write it is not taken for a beat past the Length, and the sequencer
       frees the cells of the tag's stale record, which another tag may hold.
     - low
     - No change to the design. The receive parser drops a sop beat of the wrong shape and flags
       a wrong beat count at eop, so the case cannot reach the engine. The formal wrapper of the
       engine assumes that rule.
     - ``make formal``, ``cpl_reasm`` (``free_only_held`` to depth 12), unit ``random_tlps``
       and ``random_tlps_wide`` of the receive parser (completions with too many or too few
       payload DWs flagged at eop)

Review of the peer read table size
==================================

The peer read table grew from 8 to 32 entries per requester port, so that the 8 KiB peer
completion reservation and not the table limits peer reads of 128 and 256 bytes. Before its RTL
was written, concrete cases were worked through the sized design: a full table whose
entries all get completions at once, a target that dies with every entry outstanding,
containment of the requester or the target port in the middle of a read, a reset, a refused
reservation, and a tag or an entry used again right after a timeout. The budgets recomputed
were the reservation per read size, the owed counts, the hand period against the wheel tick and
the answer time. A reset clears every entry, the registered lookups and the owed counts, and a
refused reservation is asked for only while an entry is free, so neither showed a fault. The
owed counts are bounded by the buffer (2048 DWs and 256 completions), not by the entry count.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-38
     - A device below port 0 reads 128 bytes at offset 0x40 with tag 20 from port 1. The read
       times out and gets CA, and the device uses tag 20 again for 128 bytes at 0x1040 on
       port 1, which takes a new entry. Port 1's late completion of the first read (Byte Count
       128, Lower Address 0x40) matches the new waiting entry and passes every check, so the
       device takes the old data as the new read's. The quarantined entry did not stop it,
       because only waiting entries were compared. The fault was already in the table of 8.
     - high
     - A quarantined entry catches every completion of its requester ID and tag from its
       target, even when a newer entry with the same key waits, as the interface specification
       states. The new read gets none of its completions and times out in turn.
     - unit ``tag_reuse_after_timeout``
   * - DR-39
     - A completion head is compared with the 32 entries of its requester port, priority
       encoded, its entry's fields selected, checked and arbitrated at the egress port, and the
       entry updated, all in one cycle. By a count of logic levels (not synthesized) the
       compare, priority encoder and field multiplexer of 32 entries alone take about 17 of the
       roughly 30 cell levels that fit in 1876 ps at the slow corner (the min build's worst
       path is 30 cells deep), ahead of the checks, the egress arbiter and the entry update.
     - high
     - The lookup ends in a register, and the completion is checked in the next cycle against
       the registered entry. Only completions of the same completing port change an entry's
       fields, and the hand can only move it out of waiting, which a one-bit check of the entry
       state catches. What an ended entry gives back is registered before the owed adders.
     - unit ``table_full``, ``random_traffic`` and the assertions ``update_within_reservation``
       and ``lookup_of_head``. In ``make synth`` of the default build with the registered
       lookup (commit ``56b3b29``) none of the 400 worst endpoints starts at the port settings
   * - DR-40
     - With the registered lookup, a first beat waits one cycle at the head of its source. A
       port returning 64-byte completions on a 512-bit build forwards at most one every two
       cycles, 32 bytes per cycle, which limits peer reads from one target when its latency is
       below about 80 cycles for one requester port, or about 330 cycles for three.
     - low
     - No change. At 2 us the reservations keep every requester port near 3.7 bytes per cycle,
       far below it. The interface specification states the rate.
     - ``peer_throughput`` (reads at 2 us reach the reservation's figure)
   * - DR-41
     - The hand visits one entry per cycle, so with 32 entries a deadline is seen up to 31
       cycles after its tick. The tick is at least twice the tags, 64 cycles in a 32-tag build,
       so a timeout still fires within one tick, but a table of more than 64 entries in that
       build would not.
     - low
     - The table refuses at elaboration more entries than twice the build's tags.
     - ``peer_read_target_dies`` (answer inside its window), unit ``test_read_table_guard``
       (Verilator and slang refuse 65 entries in a 32-tag build with the guard's message and
       take 64)
   * - DR-42
     - A target port is contained while all 32 entries of port 0 wait for it. The hand finds
       them within 32 cycles and each UR answer leaves the cycle after, so the last answer
       leaves the router 33 cycles after the containment in the unit test. Other completions to
       port 0 can come between the answers, but only within port 0's reservations.
     - low
     - No change. The answer time stays far under the 256 cycles that the top-level test
       allows a single answer.
     - unit ``table_target_dies``

Pick of one ID's tags
=====================

The fault DR-43 was found after the RTL was written, by reasoning over the per-ID order, and
was first listed among the known issues. Its fix changes when the chains promote a tag. The fix
was then reviewed by reviewers who had no part in it, working cases through the specification,
and DR-47 to DR-53 are what they found (DR-44 to DR-46 had by then been given to the record
stream, below). In DR-47 to DR-50 the RTL already followed the safe
rule and only the specification left it open, so the fix is the rule now written in the
architecture specification, section Host read path.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-43
     - One ID reads 64-byte lines (one-beat pieces, as from a core's cache line reads or a
       FIXED burst). The successor of a popped tag was read from its RAM at the pop and promoted
       one cycle later, so it reached the ready FIFO output two cycles after its predecessor. A
       run of done tags of one ID left R at most every other cycle (32 one-beat pieces took 63
       cycles).
     - medium
     - The successor and the ID of the tag that reaches the ready FIFO output are read in the
       cycle before, so the pop picks the head and promotes its successor in the same cycle.
       The FIFO forms its next state with and without the pop, and the pop only selects.
     - ``r_busy_one_id_one_port_64_bytes`` (below 85% for lack of tags, see Known issues in
       the verification document), ``cpl_to_r_latency`` (still 8 cycles), unit
       ``one_id_one_beat_stream`` (32 pieces in 32 cycles), ``make formal``
       (``promote_takes_successor``)
   * - DR-47
     - A tag is linked to its ID in the cycle that ID's only tag is picked. If the link still
       wrote the successor RAM and set the old tail's successor bit, the old tail, issued again
       on another ID and popped there, would promote that stale successor: a second answer, an
       order break, or a later read of its new ID linked behind a picked tag and never
       promoted. A done flag kept from a tag's previous life would likewise push the reused
       tag at its promotion, before its completion.
     - high
     - The issue of a tag clears its successor bit and done flag, the head flag is cleared at
       the pick, and a link whose old tail is picked in that cycle writes neither the
       successor RAM nor the bit.
     - unit ``tail_pick_link_then_reuse``, ``make formal`` (``enter_once_promote``, which a
       copy whose issue keeps the successor bit fails at step 9, and cover
       ``met_tail_enters_again``)
   * - DR-48
     - The pick of an ID's tail closes the ID in the cycle a new tag of that ID is linked and
       opens it. If the close won, the new head would sit in a closed ID, and the next tag of
       the ID would become a second head and could leave ahead of it.
     - high
     - The link's open wins, so the ID stays open with the new tag as its unpicked tail.
     - unit ``tail_pick_link_keeps_id_open``
   * - DR-49
     - An ID's last tag is picked, which closes the ID, and is issued again on a second ID. A
       new tag of the first ID reads it as its old tail, and is linked in the cycle that tag is
       picked on the second ID. If that pick were taken as the end of the first ID's chain, or
       closed the link's ID instead of its own, the second ID would stay open behind a picked
       tag and its next read would never be promoted.
     - high
     - The compare with the picked tag counts only while the link's ID is open, and a link to a
       closed ID makes the new tag the head. The pick closes the ID read for the picked tag from
       the ID RAM, and the link opens its own ID in the same cycle.
     - unit ``stale_tail_pick_meets_link``
   * - DR-50
     - A tag issues on an ID in the cycle the ID's tail is picked. With the open flag sampled
       at the issue, the link in the next cycle would find the ID open and put the new tag
       behind the picked tail, where it is never promoted, and the ID would hang.
     - high
     - The open flag is read in the link cycle, after the pick has closed the ID, so the new tag
       becomes the head.
     - unit ``tail_pick_meets_issue``, ``issue_meets_pick``
   * - DR-51
     - No proof checked that a tag enters the ready FIFO once per life with the pick at the pop.
       The Murphi pipeline model checks that rule, but it has no successor bit, no open flags,
       no read-ahead of the successor and ID RAMs, no forward register and no split of issue
       and link, so it does not see the cases of DR-47 to DR-50.
     - medium
     - ``make formal`` checks ``enter_once_commit``, ``enter_once_promote`` and
       ``one_push_per_tag`` on ``tcl_reasm_order`` at 4 tags, bounded at depth 10, and the
       same assertions run in every simulation. The models document says what the pipeline model
       leaves out, and the verification document lists it as a known issue. The model is not
       rebuilt.
     - ``make formal`` (``reasm_order``, depth 10, with a tail picked at a link and pushed again
       in its next life reached at step 8, and the planted fault of DR-47)
   * - DR-52
     - The RAM table of the architecture listed 256 ready FIFO entries in flops, but the build
       keeps all but the two oldest in two RAM banks, and the text did not say how a pushed tag
       reaches the output when the output of the next cycle must be known a cycle ahead to read
       the successor and ID RAMs.
     - low
     - The RAM table lists the front register and the two banks. The architecture states that a
       push goes straight to the front while the banks are empty, and that one bank read per
       cycle otherwise keeps two tags in the front and in flight. The fix of DR-60 later made
       them four banks.
     - unit ``ready_fifo_banks_stream`` (34 tags in the banks, then 48 one-beat pieces in 48
       cycles), assertions ``front_primed`` and ``in_flight_has_room`` in every test
   * - DR-53
     - The completion-to-R budget had the pop in cycle 5 and the R beat in cycle 8, but the
       sequencer takes four cycles from the pop to the first R beat, as its proof checks, so a
       pop in cycle 5 would give 9 cycles where ``cpl_to_r_latency`` measures 8. The interface
       specification said that reads whose barrier has passed go ahead of a held read, which
       would include later reads of its own ID.
     - low
     - The budget now has the push with the commit in cycle 3 and the pop in cycle 4, four
       cycles ahead of the R beat. The interface specification says that reads of other IDs
       whose barrier has passed go ahead of a held read and later reads of its ID stay behind
       it, as the RTL does.
     - ``cpl_to_r_latency``, unit ``latency``, ``make formal`` (``ready_tag_reaches_r``), unit
       ``barrier_passing``

Reading of the record stream
============================

After the message unit and the error log had passed their tests, their record stream was read
against the interface specification, and the two cases DR-44 and DR-45 were found. Working
them through showed that the rule as written could not hold for a record that is already on
offer, which is DR-46.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-44
     - With ``irq_ready_i`` low and an MSI record on offer, Assert_INTA and then Deassert_INTA
       reach the message unit. The INTx record was built, and the level sent last updated, when
       it entered the unit's two-entry output skid, so after the stream frees it carries 1 and
       then 0, where the specification asks for no record.
     - medium
     - An INTx grant that meets a held output waits as a token and is built from the pin levels
       of the cycle it moves to the output register. It is dropped when no pin differs from the
       level sent last any more.
     - ``intx_held_stream``, unit ``intx_held_stream`` of the message unit
   * - DR-45
     - With ``STATE_IRQ`` set and an INTx record held on the stream, a port is triggered and
       reaches contained before ``irq_ready_i`` rises. The error log took ``STATE``, and an
       error record its severity bits, when it loaded its event register, and the record then
       waited in the message unit's skid, so the stream carries state 1 and then 2, and a
       severity rewritten meanwhile is lost.
     - medium
     - The error log keeps only the kind of the record it offers and reads ``STATE`` and the
       severity bits from its registers until the message unit takes the record, which it does
       in the cycle it moves the record to its output register. A change of ``STATE`` in that
       cycle is in the record and makes no second one.
     - ``event_records_held_stream``, unit ``event_fields_at_offer`` of the message unit
   * - DR-46
     - With ``irq_ready_i`` low and nothing on offer, Assert_INTA is offered at once, because a
       source never waits for ready, and the valid/ready rule then holds the record unchanged
       until it is taken. A Deassert_INTA that follows cannot merge into it, so the rule that a
       record carries the level at the time it leaves cannot hold for a record on offer. The
       same applies to ``STATE`` after a trigger with the stream free.
     - low
     - The specification now says that a record leaves when it is offered and carries the
       level, ``STATE`` or severity of that moment. A change after that leaves in the next
       record, so this case sends 1 and then 0, and the trigger sends states 1 and 2.
     - ``intx_held_stream`` (its third step), unit ``intx_held_stream``, and unit
       ``event_records`` of the error log (states 1, 2 and 0 with the stream free)

Review of the timing of the default build
=========================================

The first synthesis of the default build that finished showed paths that miss 533 MHz at WC
before placement. The cases below are the ones in the ordering queues, the register block and
the containment flag. Each was worked through the interface specification's rules on
containment and on requests that meet before the RTL changed, to see whether a registered copy
would change an answer, a discard or a release in its first cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-54
     - The router's completion, read and write outputs ran straight into the ordering queues'
       barrier lookups, the peer take and the posted merge (-895.1, -469.5, -260.9 and -5.2 ps),
       and ``peer_posted_ready`` followed the merge grant of the same valid, so one path ran
       from the router through the port and back into the router's pop.
     - high
     - Each peer input passes a three-entry slice whose ready comes from its count. One entry
       is kept spare while the port runs, so a contained port still takes a beat every cycle.
       A peer write takes its number as it enters the slice, and the numbering sees it one
       cycle later, which no request released by that write's retire pulse can reach in time
       to notice.
     - unit ``containment_discard`` and ``random_traffic`` of the ordering queues,
       ``make formal`` (``ob_order``, the lookups from the header),
       ``peer_write_then_host_read``, ``peer_ro_ido``, the
       ordering tests, the flow's synthesis of ``tcl_ob_order`` alone (``TCL_UNIT``, timing
       chapter)
   * - DR-55
     - The unexpected-completion pulse of the router, late in its cycle, went through the
       register block's event sum and saturating add into ``counter_q`` (-891.5 ps).
     - medium
     - The register block registers the event pulses before counting them. The one-cycle
       delay is stated in the register chapter.
     - ``registers``, ``error_kinds``, ``peer_unexpected_cpl``, the flow's synthesis of
       ``tcl_regs`` alone (``TCL_UNIT``, timing chapter)
   * - DR-56
     - The containment flag was decoded from the state register and fanned out from one
       inverter, 270 ps before it left the port, at the start of every path from containment.
     - low
     - A flop of its own, loaded from the next state, so every unit still sees the flag in the
       same cycle.
     - ``contain_trigger_basic``, ``contain_release_first_cycle`` (an AR and an APB read in the
       first cycle after ``link_disable_o`` falls), unit ``contain_triggers``, ``flush_walk``
       and ``release_rules`` (the flag against the state in every cycle, each with at least one
       rise and one fall), assertion ``contained_flag_of_state``
   * - DR-57
     - In the router a contained source or target decides the drop of a buffered write, the
       egress request, the grant and the pop in one cycle, and the pop drives 1,300 read-buffer
       enables (-683.3 ps, and by our estimate about -270 ps once the two fixes above remove their
       part).
     - medium
     - A registered flag would let a write of a source contained in that cycle leave, which the
       specification forbids, so the flag stays direct and leaves the request instead. The
       first beat of a write or completion whose source or egress port is contained still
       requests, but it is fenced. It is not offered, the arbiter does not count it as taken,
       and its source drops it in the same cycle. Each peer buffer now passes only sop, eop and
       the fields the router decides on through its read buffer, and the wide rest of a beat
       lands in two registers used in turn, so the pop enables no wide register.
     - ``peer_contained_source``, unit ``containment_fence_cycles`` (containment changed at
       random under traffic, every first beat that leaves checked against the flags of its
       cycle) and ``containment_source_and_target`` of the router, assertions
       ``no_posted_start_when_contained`` and ``no_cpl_start_when_contained``, the unit runs of
       ``tcl_p2p_router`` (the flag's worst path from -649.3 to -223.2 ps when the change was made), and ``make synth`` of the default build on ``e17ecb3``, with no failing
       path at WC before placement (timing chapter)

Reading of the port event counters
==================================

The path of the port's event pulses into the register block was read against the counting
rules of the register chapter and of Requests that meet, and the case below was found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-58
     - A device sends an MRd outside the DMA window and then an IORd. The inbound engine
       reports the MRd as unsupported in the same cycle as the parser drops the IORd. The port
       ORed both into one ``decode_error`` pulse, so ``DECODE_ERROR`` went up by 1 while
       ``ERR_COUNT`` of ``UNSUPPORTED_REQ`` went up by 2, where each unit must count once per
       cycle.
     - low
     - The inbound engine's pulse goes on the port's event vector beside the reassembly
       engine's, which never sets ``decode_error`` (an assertion checks it), and the parser's
       stays on the receive vector, so the register block adds both. Both vectors pass the same
       register, so an event still shows two cycles after its pulse.
     - ``decode_error_same_cycle`` (pairs 0 to 15 cycles apart, each adding 2 to both
       counters), assertion ``reasm_no_decode_error``

Fairness of the posted barrier
==============================

The barrier queue of the reassembly engine was read against the ordering rules of the
interface specification, for a read held at its barrier while reads of other IDs pass it, and
the case below was found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-59
     - A read waits in the barrier queue, and one-beat reads of other IDs commit past the
       barrier in every cycle. The queue released its head only in a cycle without a direct
       commit, so once the read's posted writes were visible it still waited for the stream to
       pause, with no bound. On the unit bench a stream of 80 such reads kept the read 62
       cycles past the cycle its barrier opened.
     - medium
     - A releasable head always takes the queue's output. A direct commit in that cycle joins
       the queue behind it, marked as passed, and leaves when it reaches the head. The chains
       order by issue, so per-ID order is kept, and the queue still holds each tag at most once.
       The bounds of ``final_reaches_order`` and of the ``reasm_latency`` proof now excuse a
       commit that waits in the queue for either reason. DR-60 later gave the release an input
       of its own, so a direct commit no longer joins the queue.
     - unit ``held_read_beside_direct_stream`` (released in the cycle its barrier opens),
       ``make formal`` (``reasm_latency``). The assertion ``released_at_once`` that also
       checked it was removed with the fix of DR-60

Latency beside a barrier release
================================

The fix of DR-59 left a known issue, commits that pass the barrier while the queue releases a
held read. It was worked through cycle by cycle against the completion-to-R budget of the
architecture, and the case below was found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-60
     - A held read is released while one-beat reads of other IDs commit past the barrier in
       every cycle. The commit of the release cycle joined the queue behind the head and
       reached the chains 3 cycles later. There it was a releasable head in turn, so the
       commit of that cycle was queued as well, and so on until the stream paused. On the unit
       bench 21 of the 60 commits after the release went through the queue, and a read among
       them that heads its ID reached R 3 cycles after the 8 of the latency target.
     - medium
     - The queue's release has an input of its own at the per-ID chains, beside the direct
       commit, and only held commits enter the queue. The ready FIFO takes three pushes per
       cycle (direct commit, promotion, release, in that order) into four banks. A flop beside
       the queue for the displaced commit was worked through on paper and not taken. Every
       later commit of the stream would then lose a cycle until a pause, and with a
       configuration write or a read behind an earlier one of its ID in the stream, R is free
       in that lost cycle. The checks ``final_reaches_order`` and ``reasm_latency`` no longer
       excuse a commit that passes the barrier, and ``released_at_once`` is gone, because the
       release now drives its output directly.
     - ``cpl_to_r_latency``, unit ``held_read_beside_direct_stream`` (every commit on in its own
       cycle, every first R beat within the budget or, where later, in the cycle after the R
       beats of the reads ahead of it in the ready FIFO), ``release_meets_direct_commit`` and
       ``releases_beside_commits_and_promotions``, ``make formal`` (``reasm_latency``,
       ``reasm_order``)

Boundary paths of the write engine
==================================

The layout of the write engine alone missed setup on its AW ready, and every output of the
unit and of its packer, segmenter and reader was then read for a path from an input. The
case below was found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-61
     - ``wr_req_ready_o`` compared the free rows with the length of the request on ``wr_req_i``
       in the same cycle, so its path ran from an input to an output. The layout gives such a
       path the period less both port delays and the clock tree's insertion delay (312 ps),
       and the unit's layout at the smallest sizes missed setup at WC by 77.6 ps after global
       routing (``make pnr UNIT=ob_write``). In the block the request comes through the front
       end's decode, which makes the path longer. ``cfg_wr_done_ready_o`` followed
       ``cfg_wr_done_valid_i`` and ``wr_resp_ready_i`` in the same way, through two gates.
     - medium
     - The intake keeps the kind and length of a request that it refused and checks that copy
       in the next cycle, because the request cannot change before its handshake. A request
       offered for the first time is taken at once only when the largest burst would fit. The
       answers to configuration writes wait in a two-entry FIFO whose count gives their ready.
       An AW on a busy port is now taken one cycle later, so back-to-back one-beat bursts run
       at half the beat rate (see Known issues in the verification document). The sub-blocks'
       own paths from input to output run between flops of the unit and were left as they are.
     - unit ``outputs_ignore_inputs`` (fails on the earlier RTL for both readies), assertions
       ``accept_fits``, ``waiting_copy_matches`` and ``cfg_done_has_room``, unit ``early_b``
       and ``throughput``, ``make target-write-throughput``, and the unit's synthesis in the
       flow, in which OpenSTA finds no path from an input to an output (see the timing
       chapter)

Review of the barrier release
=============================

The change of DR-60 was reviewed from the documents alone. The reviewer worked releases,
passing commits and promotions that meet in one cycle, containment, tag reuse and the ready
FIFO's banks through the text cycle by cycle. Most findings were places where the text said
less or more than the RTL does, and the architecture and interface now say what the RTL does
(the pick of a configuration write, the queue's output delay, the done flag, the stamp of a
relaxed completion and which configuration answers wait). One finding is a fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-62
     - A configuration write is released from the barrier in the cycle a one-beat read of
       another ID commits, and a second one-beat read commits in the next cycle. The write
       takes a pop of the ready FIFO and sends no R beat, so the second read is popped a cycle
       late while R is idle, and its first R beat comes 9 cycles after its final beat at the
       block's ports. The same holds for any configuration write ahead of a read that heads its
       ID, before DR-60 as well.
     - medium
     - A configuration write never enters the ready FIFO. The per-ID order hands a write that
       goes on from the barrier to an answer register in the sequencer, which keeps the write's
       done record and offers ``cfg_wr_done`` in the next cycle. The write takes no pop and no
       cycle of the stream stage. Its tag is freed on a tracker port of its own, straight from
       its done state, and the free takes the timer hand's slot of the free lists while the hand
       visits its tag again. The interface gives no order between a write's answer and reads,
       so none is kept, and a held write still leaves the barrier in completion order.
     - unit ``cfg_write_ahead_of_head_read`` (failed on the earlier RTL),
       ``cfg_writes_back_to_back``, ``cfg_write_beside_release``,
       ``cfg_write_behind_held_read``, ``cfg_write_held_at_containment``,
       ``cfg_write_beside_read_chain``, tracker unit ``answer_meets_hand_free``, ``make formal``
       (``r_sequencer``, ``reasm_order``, ``reasm_latency``, ``tag_tracker``, ``cpl_reasm``),
       and for the findings on the text unit ``release_after_short_hold``,
       ``release_meets_own_promotion`` and ``reused_tag_relaxed_completion``

Owed counts of the peer read table
==================================

The router's unit synthesis after its buffer change left the worst path between flops in a peer
read table. The logic that computes the owed counts was read against the reservation rules of
the interface specification (Peer reads), and the case below was found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-63
     - The worst path between flops in the router's unit run ran from an entry's state into
       the owed counts (-36.5 ps at WC). By our reading it passed the answer's priority encoder,
       the hand's check that the answer does not take its entry and the hand's decision into
       the adder in one cycle. The answer's share took the same encoder and a 32-to-1 select,
       behind a take that comes from the completion egress arbiter.
     - low
     - The answer's and the hand's shares are registered before the adder, as an ended entry's
       share already was, so their space reaches the owed counts one cycle later. Only failed
       reads and a contained requester port give back on these paths, so no rate or order of
       the interface specification changes.
     - unit ``requester_contained``, ``peer_read_target_dies``, ``timeout_byte_enables`` and
       ``table_target_dies`` (the whole reservation back after quarantine and answers),
       assertion ``owed_in_range``, a gate count of the read table alone, and ``make synth`` of the default build on ``e17ecb3``, in which no path into the owed counts is among the 400 worst endpoints (at least 303.8 ps at WC before placement, timing chapter). The router's unit run has not been
       repeated on this change

Reads accepted with a full read queue
=====================================

The front end's read queue was read against the interface specification (Address decode), and
the case below was found with the top-level test that shows it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-65
     - 32 held reads fill the read queue and the host offers a read of another ID for the same
       port. AR took it into the decode stages, where it waited for a free entry, and the read
       released next took the entry's place on the list, so the new read's MRd left after the
       released one's. The specification has AR stall while 32 reads wait. A decoded read was
       also stalled in every cycle in which a held read moved, so a run of moves could hold a
       read accepted well before an RLAST behind the read that the RLAST released.
     - medium
     - We kept the specification's rule, because it costs a 6-bit count and is what a host
       expects of a slave with a bounded queue. Each AR handshake reserves an entry, and AR is
       taken only while fewer than 32 are reserved, so a decoded read never waits. The per-ID
       table of reads gets a second take port, so a held read and the incoming read go in one
       cycle, the incoming one first when both join one list. The specification now counts
       reads in the decode stages as waiting and says which reads must reach the port ahead of
       a released one. A read offered with 32 waiting is now taken after the release, so the
       top-level test expects the released read's MRd first.
     - ``held_read_with_full_read_queue``, ``held_read_with_31_waiting``, unit
       ``test_held_release_meets_read`` (fails on the earlier RTL),
       ``test_contained_while_offered`` and ``test_read_queue_full``, assertions on the
       reservation and on the three-cycle path from AR into the queue

Write mask of packed register files
===================================

After DR-60 the only group that failed in ``make synth`` of the default build started at the
barrier queue's write pointer. The RAM wrapper's write path was read against the pins of the
register file macros and the FIFO's pointer logic, and the case below was found. Its fix holds
writes for a cycle, so the read-during-write rules of the common blocks document were worked
through it for each ``ReadDuringWrite``: a read of the word written one and two cycles before, a
read of the held word while a new write goes to the same row, and a read and a write of one
address in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-64
     - A register file that keeps several words in a row wrote one of them through a mask
       decoded from the low bits of the write address. In the barrier queue, with two words a
       row, bit 0 of the FIFO's write pointer drove 24 mask pins itself and 24 more through one
       inverter, beside its own next state. Before placement that path missed 533 MHz by 535.2
       ps in every port.
     - medium
     - Packed register files hold every write for one cycle, whatever ``ReadDuringWrite`` is,
       and decode the lane into a one-hot register as they hold it, so the mask pins are driven
       from flops. A read of the held address takes the held word, so every read returns what
       it did before, in the same cycle. The bypass word is copied every cycle, so the read
       address compare that the hold adds ends at one flag flop.
     - unit ``ram_read_after_write`` on every RAM build of the common blocks, among them
       ``1r1w_regfile_undefined_packed`` and ``1r1w_regfile_new_packed``, the FIFO build
       ``ram_d256_packed``, assertion ``held_lane_one_hot``, the reassembly unit tests, the
       formal tasks that read ``tcl_ram_1r1w``, the unit runs of ``tcl_cpl_reasm``,
       ``tcl_ob_read`` and ``tcl_ib_engine``, and ``make synth`` of the default build on
       ``e17ecb3``, where no path misses 533 MHz at WC before placement and none of the 400
       worst endpoints starts in the barrier queue (timing chapter)

Read queue reservation
======================

The reservation of the front end's read queue (DR-65) was read against the interface
specification (Address decode, R data and order, Release), with the RTL of the queue, the
decoder and the per-ID table, and the case below was found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-67
     - A reservation that is never given back trips no assertion. The check on the count asked
       only that it stay at or below 32 and at or above the entries in use, and a lost return
       keeps both. A copy of the queue that loses the return of a read going straight to its
       output register whenever another target's list pops in that cycle passed every unit
       test of the front end on the default build with seed 1. Each such cycle takes one entry
       for good, so AR stops after 32 of them.
     - low
     - The count must now equal, in every cycle, the entries in use plus the reads in the
       decode stages plus the returns of the cycle before, so a lost or doubled return fails
       in its own cycle. We also check the held counts of the incoming read's ID and of the
       candidate's ID against the held set, which covers the case of a read that joins while
       the only held read of its ID moves out.
     - Assertions in ``tcl_ar_queue``. The copy with the fault fails five unit tests with them
       (a run outside the suite), ``test_decode`` and ``test_random_traffic`` among them.
       The unit test ``test_release_meets_reads_random`` drives both same-cycle cases of the
       queue

PRESCALER write in the middle of a tick
=======================================

A top-level test on the small build found the case below. The timer wheel was worked through
writes of a shorter and a longer ``PRESCALER`` in the middle of a tick, with pieces and a CRS
delay waiting across the write and started after it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-69
     - The wheel loaded a new period only when the tick in progress ended. On the small build
       the first tick after reset (64 cycles) ended 3 cycles before ``cfg_read_ur_crs`` wrote
       ``PRESCALER`` 16, a tick of the reset value followed, and the CRS re-issue came 4642
       cycles after its CRS against 64 to 192. A write of a long period could likewise hold a
       short one off for up to 2^24 cycles, although the register map has every setting take
       effect in the cycle after its access.
     - medium
     - The prescaler counts the tick's length up and compares it every cycle with the period
       in force, so a write shortens or stretches the tick in progress and never holds it off.
       The compare is registered and sets the next cycle's tick pulse, so nothing after the
       pulse gains logic. Deadlines stay in ticks. Every tick lasts between the shorter and the
       longer of the two periods, so a waiting piece is never failed before (T-1) ticks of the
       shorter one, and a piece issued after the write has the range of the new period. The
       rule is in Field rules of the register map and in Timeouts of the interface
       specification, and assertion ``tick_ends_on_period`` checks it.
     - tracker unit ``prescaler_write_mid_tick`` (fails on the earlier wheel),
       ``cfg_read_ur_crs`` and ``cfg_crs_retry`` on the min and small builds,
       ``cfg_write_status`` on the small build, the tag tracker's formal task

Second-row writes on 256-bit builds
===================================

The model's latency check found R idle between two pieces of one port on the min and small
builds. The case was traced in the RTL and reproduced with the unit test below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-71
     - On a 256-bit build a cell has two rows, and its second row was written into the bank
       that its first row had picked. In ``posted_mixed_reads`` (small build, seed 1) AR 7 was
       next on R behind AR 6 when the second row of another read's cell was written into bank
       3, the bank of AR 7's head cell. The allocator raised ``read_yield_o`` for that second
       row, ``go`` of the sequencer stayed low for the first read of AR 7, and R was idle in
       cycle 292, one cycle after AR 6 and past AR 7's deadline. ``cpl_errors`` on the min
       build met the same conflict in bank 1 behind five pieces of its port. Every yield in both
       runs came from a second row, none from a shortage of cells (at least 98 of 128 free).
     - medium
     - Every cell is written whole into a new cell. The first row of a two-row cell is held in
       a register of the cell buffer, and the cell is taken and written once its second row or
       the completion's last row is there, so every write picks a bank away from the read. A
       bank word holds both rows, and a 2-to-1 row multiplexer follows the bank multiplexer on
       the read data. The fixed-bank yield is gone. The yield when one bank holds the only free
       cells stays (see Known issues in the verification document).
     - unit ``first_read_beside_second_row`` on the min build (39 of 128 first cell reads
       beside a second-row write, none late, and a first R beat one cycle late on the earlier
       RTL), ``cpl_errors`` (min) and ``posted_mixed_reads`` (small), assertions
       ``held_row_is_first`` and ``hold_without_write``, formal ``cell_alloc`` and
       ``cpl_reasm``, and ``make gate`` on ``e4be544``, whose synthesis of the min build meets
       1876 ps with +339.9 ps to spare. The min build's cell banks now take 32
       ``fakeram7_128x64`` macros instead of 16, because a bank word holds a whole cell

Completion arrival and spilled rows in the reassembly engine
============================================================

Two latency faults of the reassembly engine were reported with their failing cases. Each was
reproduced with a top-level test, traced in the RTL cycle by cycle against the completion-to-R
budget of the architecture, and then checked on the unit bench as well.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-72
     - One port, host memory holds the B of a device write for 600 cycles, and a one-beat host
       read is answered by one completion. The engine stamped the completion with the posted
       number of its check cycle, two cycles after the beat left the parser's FIFO, so a write
       or a message received one or two cycles after the completion was counted as earlier.
       The read waited for the write's B, and its first R beat came 609 cycles after the
       completion instead of at most 8. A message received one or two cycles after the
       completion held the read for 14 or 15 cycles.
     - high
     - The parser writes the posted number of the completion's arrival cycle into its FIFO
       entry, beside the beat, and the engine carries it through its stages to the barrier
       check. Device reads already took their number in the parser. The rule is stated in Host
       read completions of the interface specification.
     - ``posted_after_completion`` (default and min builds, a write and a message one to four
       cycles after the completion, 609 cycles worst on the earlier RTL and 8 now, the min
       build's run listed as a known issue because its first message trial can miss its aim),
       ``posted_right_after_completion`` (default and min), unit
       ``posted_after_arrival``, receive parser unit tests (the number carried by every
       completion beat)
   * - DR-73
     - One port, a read of ID 1 held behind an earlier read of ID 1, answered by one CplD of 8
       DWs at Lower Address 0x30, which fills two cells from one receive beat, and a one-beat
       read of ID 2 whose completion beat follows in the next cycle. The engine held its input
       for one cycle after every beat whose last row spills into a second cell row, so the
       one-beat read reached the check stage a cycle late and its first R beat came 9 cycles
       after its completion, with R free. 5- to 14-DW completions at unaligned Lower Addresses
       did the same in random traffic.
     - medium
     - The spilled row is written in the slot of its own beat. The allocator hands out a second
       cell from another bank in the same cycle, the cell buffer takes a second write and the
       link table is split into halves for even and odd places in a list, so both links of a
       spill are written at once. A 256-bit build writes a spill into the second row of the cell
       that its beat starts where it can. The input waits one cycle only when the allocator has
       not promised a second cell, which takes a nearly full buffer (see Known issues in the
       verification document).
     - ``spill_beside_one_beat_read`` (default, min and one-port 1024-tag builds, 9 cycles on
       the earlier RTL and 8 now), unit ``spill_beside_one_beat_read`` and
       ``spill_with_buffer_nearly_full`` (both data widths), assertions ``pair_apart``,
       ``spill_bank_conflict``, ``link_halves_apart`` and ``spill_only_final``, formal
       ``cell_alloc`` (``pair_taken_once``, full proof) and ``cpl_reasm``

Peer reads on the receive stream
================================

Peer reads sent both ways between two ports were worked through the parser's credit release and
the router's source queue, and the case was reproduced with the two tests below. We then
checked the mend against every build size, 4 KiB reservations, and reads between two and
between more ports, and looked for other peer traffic that can hold the receive stream.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-74
     - On the default build the devices below ports 0 and 1 each sent 24 MRds of 4 KiB to the
       other port's window within their non-posted credits and answered every read within 150
       cycles. A 4 KiB read fills its requester port's peer completion buffer, so one read per
       direction was forwarded. The parser released a peer read's header credit as the read
       entered its peer read FIFO of four, so the credits bounded neither that FIFO nor the
       router's source queue of two. Once both were full, ``rx_ready_o`` of both ports stayed
       low with a peer read on offer, and the CplDs that would have freed the other port's
       reservation waited behind it on the same stream. Only the router's timeouts moved the
       reads, and host reads and device writes of both ports stalled with them.
     - high
     - The parser's peer read queue holds 38 headers with their target port (a FIFO in
       ``tcl_ram_1r1w``, six ``fakeregfile_32x46``), the 32 advertised non-posted header
       credits, 4 spare headers and the two beats in flight, and a read's header credit is released when the
       router's source queue takes it. A device that keeps to its credits never fills the
       queue, and the router's source queue, table and reservation hold back only reads whose
       credit has returned, so waiting reads never stop the stream. Neither the credits nor the
       queue depend on ports, width or tags. A 4 KiB read reserves 128 of 128 lines on a
       512-bit build and 192 of 256 on a 256-bit build, so it is forwarded once the buffer has
       drained, and no port's reads wait for another port's receive stream, whatever the
       number of ports. The rule is in the interface specification, section Peer-to-peer
       (Decode), and in the architecture's Inbound path.
     - ``peer_reads_both_ways`` (default build), which fails on the earlier RTL with a host
       read of port 1 unanswered after 2000 cycles, and the parser's unit test
       ``peer_reads_hold_credits``, which fails on it after four reads. The peer tests of
       ``cocotb_p2p`` and ``peer_two_ports`` (small build), the parser's other unit tests,
       assertions ``peer_pushes_fit`` and ``peer_release_in_range``
   * - DR-84
     - A peer-bound write keeps its posted credits until it enters its egress port's ordering
       queues, but it waits in the parser's peer write queue of four beats and the router's
       buffer of two largest TLPs. When the egress port has no posted credits, those fill and
       ``rx_ready_o`` of the source port falls although its device keeps to its credits.
     - low
     - None. A non-posted request and a completion without RO or IDO must not pass the write
       anyway, and a later write of the same device stays behind it in the inbound numbering,
       so only requests with RO or IDO could have gone ahead. Holding every write for the
       advertised 64 headers and 512 data credits would need a second posted data buffer per
       port. The interface specification, section Peer-to-peer (Decode), states when
       ``rx_ready_o`` falls for peer traffic.
     - ``peer_write_then_host_read`` (a host read's completion behind a waiting peer write)

Flushed tags, stale clean passes and issue during containment
=============================================================

Three containment cases were reported against the flush walk and the tag tracker, each with a
top-level run that broke a rule of the requirements or of the interface specification. Each was
reproduced with a new top-level test and a unit test of the containment unit or the tracker,
which fail on the earlier RTL, and the rule chosen for the first is given under Flush in the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-75
     - The data link layer keeps the link up through containment. Port 0 has one one-beat
       read of the same 64 bytes outstanding on every usable tag when it is triggered, and the
       device holds the completions. After the release the host writes new data there and reads
       it again as many times, and the device then sends the old completions, still inside
       their tags' deadline plus one timeout period. A flush freed its tag at once, the new
       pieces took the flushed tags, and the old completions were checked against them, so
       every new read returned error beats (256 of 256 on the default build). An old
       completion whose Byte Count and Lower Address matched would have been taken as data.
     - high
     - A flushed tag is quarantined as an expired one is. Each tag has a void flag in the
       tracker, set at issue while the port is contained (the non-posted queue drops that
       request) and on every tag once ``link_up_i`` is low while the port is contained (the
       data link layer starts afresh). A void tag goes to FREE at retire and leaves quarantine
       at the hand's next visit. ``TAG_LIMIT`` counts quarantined tags and is not applied while
       the port is contained, so reads queued behind a quarantined tag are still answered in
       time. A released port whose link stayed up is without its flushed tags for up to two
       timeouts
     - ``contain_late_completion_after_release`` (default and min), unit
       ``void_tags_skip_quarantine``, formal ``tag_tracker``. On ``62f602e`` the new reads
       took the flushed tags about 1250 cycles after the trigger, 2500 cycles before their
       quarantine would have ended. ``contain_read_without_tag_link_up`` made the cost that
       remained, a read without a tag waiting for a quarantine to end, which DR-87 mends
   * - DR-76
     - Port B is contained after a clean pass while a read of ID 11 waits in the front end's
       queue behind a read of port A. A's read returns RLAST, the held read reaches B and its
       first piece takes a tag, and ``RELEASE`` lands 20 cycles after that RLAST. The release
       tested the clean mark of the last pass, which stayed set through the pass in which the
       piece took its tag, so it took effect with the piece waiting. Its MRd had been dropped,
       and one timeout later every beat of the read returned SLVERR on a running port.
     - high
     - An issue while the port is flushing or contained clears the clean mark of the last
       pass, and the release also waits out an issue in its own cycle and a flush still held
       for an issued tag
     - ``contain_release_behind_issued_piece`` (default and small), unit
       ``release_behind_issue``, formal ``contain`` (``release_not_behind_issue``). On
       ``62f602e`` the held read was still unanswered 4000 cycles after each release written 3
       to 45 cycles after the RLAST
   * - DR-77
     - One port with ``TAG_LIMIT`` 1, the shortest tick and ``TIMEOUT.TICKS`` 2 has eight reads
       of 1 KiB (two pieces each) queued when it is triggered a few cycles after the first MRd.
       Each piece that issued while the port was flushing took the tag only after the piece
       before had been answered, and nothing failed it until the walk came back to its tag,
       so pieces were answered one walk pass apart, the last 1301 cycles after the trigger
       against a bound of 1088 on the default build.
     - medium
     - The containment unit keeps the tag of the last issue while the port is flushing or
       contained and hands it to the reassembly engine as a flush in the first cycle in which
       the walk has no waiting tag. The walk keeps priority, so the bound of 4·``tags`` + 16
       cycles for tags waiting at the trigger holds. With ``TAG_LIMIT`` lifted while contained
       the queued pieces no longer wait for one another
     - ``contain_answer_time_tag_limit`` and ``contain_answer_time_tag_limit_link_up`` (default
       and min), unit ``issued_piece_flushed_at_once``, formal ``contain``. On the default build
       the last piece is now answered 139 cycles after the trigger against 1088 (3874 on
       ``62f602e``, pieces 257 cycles apart), and on the min build 75 against 192 (510)

Inbound error messages and the completion grant
===============================================

The error message and assertion cases were reported from top-level runs against the interface
specification, reproduced in the inbound unit bench and traced to the inbound engine. The grant
loop was found by comparing the unit layout budgets with the paths between the completer and the
ordering queues, and it was worked through against the device read throughput target.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-78
     - ERR_COR, ERR_NONFATAL and ERR_FATAL raised ``MSG_ERR_*`` only when the message entered
       the posted execute stage. With AWREADY held low and five MWr ahead of it, the message was
       not counted, logged or acted on, so ERR_FATAL did not start containment until host memory
       took the writes, and a containment that started first dropped the message uncounted.
     - high
     - The engine reports an error message when it enters the posted queue, two cycles after
       its last beat, and only the record waits for the posted barrier. A UR in the same cycle
       keeps the report's header. Logged this early, an ERR_FATAL contained its own idle port
       before its record could leave (``err_messages`` and ``error_fatal_message_stall`` lost
       the record), so containment no longer drops an error message record. An error message
       that arrives while contained is queued as dropped.
     - unit ``error_messages_on_arrival`` (512 and 256 bits, no report on the earlier RTL),
       top-level ``err_message_behind_held_writes`` (default and min), ``err_messages`` and
       ``error_fatal_message_stall``
   * - DR-79
     - The ``msg_held`` assertion allowed a withdrawal only in cycles where ``contained_i`` was
       already high, while ``msg_valid_o`` falls in the first cycle of containment. With
       ``irq_ready_i`` low, a record on offer and ``TRIGGER`` written, the assertion failed
       although the interface specification allows the withdrawal.
     - low
     - ``msg_held`` accepts a fall of ``msg_valid_o`` in any cycle in which ``contained_i`` is
       high and checks the hold otherwise, as ``read_held`` and ``reserve_held`` already did.
     - unit ``record_withdrawn_at_containment`` (MSI, MSI, MSI and Assert_INTA, MSI, ERR_COR,
       where the ERR_COR record must still leave; the assertion failed on the earlier RTL)
   * - DR-80
     - The completer's ``reserve_valid_q`` ran through ``granted_push_ready`` to
       ``cpl_reserve_valid_o``, through the ordering queues' reservation add, shift, add and
       compare to ``ib_cpl_grant_o``, and back through ``cpl_grant_i`` into ``granted_push``, so
       one register-to-register path crossed both units and the ordering queues carried a long
       feedthrough. Their unit layout missed it by 522.6 ps. The peer source had the same
       feedthrough from ``peer_cpl_reserve_*`` to ``peer_cpl_grant_o``.
     - medium
     - Both grants leave flops. The inbound engine's grant is set from the held bound of the
       cycle before, with room for two completions of 128 DWs, and a request is taken in the
       cycle it meets the grant, so one completion is still reserved every cycle and no cycle
       is added. A peer request is compared exactly and granted in the next cycle, and the
       request still shown then is not taken again. A Yosys fan-in search of the ordering
       queues' layout top finds no input in the cone of either grant (both reservation inputs
       were in it on the earlier RTL).
     - unit ``completion_grant_registered`` (both builds) and the per-cycle grant checks of the
       order bench, assertions ``host_reserves_one_completion`` and
       ``peer_request_held_at_grant``, top-level ``dma_throughput`` (default and small, every
       read case at 100%), ``peer_read_reserve`` and ``peer_throughput`` (default), formal
       ``ob_order``

Credits across a link cycle and register holes
==============================================

Both cases were found by working input through the specification and the RTL and were then
reproduced with the top-level tests below. For the credits we first chose the rule that the
partner of a new link sees only releases of its own TLPs, with the credits still held at the
fall kept as a debt that later releases paid off before any was reported. DR-89 replaced it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-81
     - Twelve device writes wait in a port with AW held when ``link_up_i`` falls, and the port
       is contained and released. The credit manager reset its allocation to the advertisement
       at the fall and then added every release, also those of the old link's writes, while
       the partner of the new link started from InitFC. In ``dma_link_cycle_credits`` (min
       build) 10 releases came while the link was down and 2 after it rose, and the write past
       the partner's 66 posted headers was taken without a receive overflow. With
       ``LINK_DOWN`` masked the 12 old releases were reported to the new link as well
       (``dma_link_cycle_uncontained``, min build).
     - high
     - The credit manager counts the credits held by every TLP that has not been released.
       At the fall they become a debt, paid first by every later release, header and data
       credits separately, and only the rest is reported on ``fc_release_o`` and added to the
       allocation. A sop taken while the link is down joins the debt. Release of a contained
       port waits until the debt is paid. A link down that does not contain the port can leave
       old TLPs queued at link up, and they hold the partner with ``rx_ready_o`` (see Credit
       exchange in the interface specification).
     - ``dma_link_cycle_credits`` and ``dma_link_cycle_uncontained`` (default and min), unit
       ``old_link_debt`` and ``debt_example``, assertions ``release_within_held``,
       ``owed_within_held`` and ``nothing_reported_while_down``
   * - DR-82
     - APB reads of 0x080 to 0x0A0 and 0x0C0 to 0x0E0 answered without PSLVERR with
       ``DMA_CTRL`` to ``MSI_LIMIT_HI``, and a write of 0 to 0x080 cleared ``DMA_CTRL``. The
       inbound word index was taken from the offset less 0x40 and cut to four bits, which
       dropped bit 4 of the word number, so both holes decoded as the inbound words again.
     - high
     - The inbound words are matched on offset bits 7 and 6 and indexed by bits 5 to 2. The
       port, peer and error blocks were checked for the same cut and index their words
       within their own group.
     - ``registers``, which now writes all-ones and zero to every empty word of the global,
       peer, port and error blocks and reads every register back, and the assertion on the
       inbound decode

Unit port budgets
=================

The constraint of the unit layouts was read against the requirement that ``make pnr`` meet
the clock unit by unit with separate minimum and maximum delays on all ports, and the case
below was found. Its fix is in the timing chapter (section Port budgets).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-83
     - Every port of every unit layout had a maximum delay of 562.8 ps, with no driving cell or
       load. A register-to-output path in one unit and the input-to-register path it feeds in
       the next each got 70% of the period and a feedthrough 40%, so a path across units could
       take about 140% of the period with no wire and pass both layouts. The reservation-grant
       loop of DR-80 is one, and the ordering queues' layout missed its feedthrough by
       522.6 ps.
     - high
     - Port budgets from the whole-block synthesis. The worst path through each boundary pin,
       with a wire allowance of 100 ps at every unit boundary, is stretched to the period and
       split in proportion to the logic on each side, so that the shares and the wire add up to
       the period. Block ports keep 562.8 ps. Inputs are driven by a ``BUFx2``, outputs load
       26.5 fF, and a unit's outputs count from its own flop clock as its inputs do. The error
       log and containment are kept whole in synthesis, so that they get a boundary too. On
       the RTL before DR-80 the loop took 1742.4 ps with both allowances in the min build. With
       the grant registered its worst pin takes 1083.3 ps.
     - ``make budgets`` on the syntheses of ``62f602e`` and of ``7698aec`` (no pin on a path past
       the period in either), ``make pnr UNIT=msg_unit`` and ``make pnr UNIT=dma_master`` with
       the budgets of ``7698aec`` (both pass, see the timing chapter)

Credits and messages at the edge of a link cycle
================================================

A reading of the credit debt (DR-81) and the error messages logged on arrival (DR-78) looked
at the cycles where a take and a release meet, and where a message meets the start of
containment. Both cases were made with top-level tests that fail on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-85
     - A TLP taken while the link is down and dropped at its first beat is taken and released
       in the same cycle. The credit manager paid its release from the debt before the take
       joined it, so the release showed on ``fc_release_o`` with the link down and left a debt
       of one header that no TLP held. A contained port was then never released, and on a link
       that did come up the first release of that class was swallowed.
     - high
     - A take of the old link joins the debt before a release of the same cycle pays it.
     - ``read_taken_after_link_down`` (small build), the credit manager's assertions
       ``nothing_reported_while_down`` and ``owed_within_held``
   * - DR-86
     - An error message whose first beat was received in the cycle before ``link_disable_o``
       rose reached the inbound engine a cycle later, when the port was contained, and the
       engine dropped it. It was neither logged, forwarded nor counted as late, although the
       interface specification (section Link state) handles such a TLP normally.
     - medium
     - The engine takes the parser's drop mark, which follows the containment flag of the
       first beat, and no longer tests containment itself for error messages.
     - ``err_message_before_link_disable`` (min build)
   * - DR-89
     - One port with ``LINK_DOWN`` masked has 24 one-DW device reads waiting for AR when the
       link goes down for 60 cycles. The new partner got the whole table in its InitFC, sent
       32 reads and then an MWr, and the inbound queues hold only 4 headers beyond the
       advertisement. ``rx_ready_o`` fell with a read at the head of the stream, and the MWr
       waited as long as host memory held AR (``rx_ready_o`` low for 2976 of 3000 cycles),
       although a posted request must never wait behind a non-posted one. A first fix held the
       link down while the table less the held credits was below the PCIe minimum, which hung
       a port whose 32 queued 4 KiB reads wait for read buffer room that only the link drains.
     - high
     - ``fc_advert_o`` is the table less the credits that TLPs of the old link still hold, but
       at least the PCIe minimum (1 header, 32 posted and 2 non-posted data credits), live
       while the link is down and fixed from the cycle it comes up. Every release while the
       link is up is reported, old TLPs included. The minimum comes from the queues' spare room
       (4 headers per queue, the peer read queue now 38 deep, and 68 posted data credits), so
       the queues hold at most the table plus the minimum after a link cycle. The link is held
       down only once the held credits leave less than the minimum in the spare room, which
       takes several link cycles with the queues stuck. The debt now only holds the release of
       a contained port.
     - unit ``reads_held_over_link_cycle``, ``link_held_while_short``, ``debt_example``,
       ``old_link_debt`` (all four fail on ``af51cba``) and ``queues_full_over_link_cycle``
       (fails on ``aef4f72``), assertions ``held_within_spare``, ``advert_fixed_while_up``,
       ``owed_is_held_while_down`` and ``advert_sound_at_link_up``

Reads without a tag at a contained port
=======================================

The quarantine of flushed tags (DR-75) was read against the answer bound of the requirements
for a port whose data link layer keeps the link up through containment. The case below was
made with a top-level test that fails on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-87
     - One port with ``TIMEOUT.TICKS`` 2, the shortest tick and no tag limit keeps its link up
       through containment. Every usable tag has a one-beat read that the device holds, and
       eight more reads wait in the port for a tag when ``CONTAIN_CTRL.TRIGGER`` is written (or
       an ERR_FATAL arrives with ``FATAL_MSG`` set). The flush quarantines every tag, so the
       waiting reads get one only when the first quarantine ends. On the default build the
       first of them was answered 1576 cycles after ``link_disable_o`` rose, against a bound
       of 1088 (7834 against 4160 on the 1024-tag build, 194 against 192 on the min build).
     - medium
     - A piece that finds no free tag while the port is contained borrows a quarantined one.
       The timer hand puts a quarantined tag that is neither void nor due into a one-entry
       loan register, and the tracker offers it only when both free lists are empty. The loan
       writes no deadline and adds no outstanding tag, the hand never expires a lent tag, and
       its retire writes QUARANTINED unless it is void, so the tag keeps the end of its first
       quarantine. Loans start four cycles after the contained port holds no completion
       received before ``link_disable_o`` rose, so none is checked against a lent piece. The
       issue path gains one 2-to-1 multiplexer on the free tag.
     - ``contain_read_without_tag_link_up`` (default and min), whose last of 260 answers now
       comes 530 cycles after the trigger against a bound of 2112 on the default build, unit ``lend_quarantined_tags``, which
       fails on ``af51cba`` with no tag lent, formal ``tag_tracker``.
       ``contain_release_queued_read`` now expects the reads that wait for a tag at the trigger
       to get error beats, and ``contain_release_during_loan`` hits its cover point
       ``release_with_read_queued`` with a release written as a held read joins the list

The input slot of the reassembly engine
=======================================

Two more cases of a completion beat made to wait at the reassembly engine's input were reported
with their failing cases. Both were traced against the completion-to-R budget of the
architecture and made on the unit bench, where each fails on the earlier RTL. DR-90 closes what
DR-88 left open, by moving the waits onto the receive stream.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-88
     - One port. Reads of ID 1 fill the buffer behind an unanswered read of ID 1 until eight
       cells are free, two or fewer in each bank. A read of ID 1 answered by one CplD of 8 DWs
       at Lower Address 0x30, whose last row spills into a second cell, is followed in the next
       cycle by the completion of a one-beat read of ID 2. The allocator promised a second cell
       only while three banks held three free cells, so the engine held its input after the
       spill and the one-beat read's first R beat came 9 cycles after its beat. In a second
       case an expiry of a read behind an open read of its ID took the input slot ahead of a
       one-beat completion of another ID, with the same result. A flush or a CRS re-issue that
       sends no R beat did the same.
     - medium
     - The promise is formed in its own cycle from the banks' free counts, so only that
       cycle's take lies before the write and it needs three banks with two free cells
       instead of three. The event case and a spill without the promise are mended by the
       receive gaps of DR-90, which replaced the rule that let a lone event give way to
       completion beats for up to four cycles.
     - unit ``spill_beside_read_with_buffer_nearly_full`` (both data widths), unit and
       top-level (min) ``expiry_beside_one_beat_read``, unit ``spill_with_buffer_nearly_full``
       and ``spills_with_buffer_near_full``, formal ``cell_alloc`` (full proof), ``cpl_reasm``
       and ``reasm_latency``, ``make target-latency`` (8 cycles)
   * - DR-90
     - With the rule of DR-88, an expiry that had waited four cycles beside a stream of
       one-beat completions, or that followed another event, still took the input slot ahead
       of a completion beat, and ``expiry_among_completion_stream`` measured a first R beat 9
       cycles after its final beat on both builds. A completion whose spilled row found no
       promised cell (fewer than three banks with two free cells) still held the beat behind
       it for a cycle, with the same result.
     - medium
     - The engine never makes a completion beat wait, and the receive parser leaves the input
       cycles that events and spilled rows need. The engine queues two events per source and
       reports every event it accepts. For each report the parser lowers ``rx_ready_o`` for
       one cycle at the next TLP boundary, never for two events in a row, and the event takes
       the empty input cycle that follows. The allocator registers a doubt flag, set while
       fewer than three banks hold five free cells, so it holds for the promise two cycles
       later. While it is set, the parser lowers ``rx_ready_o`` for the cycle after a final
       completion beat whose payload needs one more row than it has beats. A refused beat
       starts its 8 cycles when it is taken. Each event costs one receive cycle, and events
       keep their rate of one every other cycle, so the wheel's and the walk's rates, the
       timeout window and the containment bound stand. An event takes the slot anyway after
       eight completions have started ahead of it, which bounds its wait if gaps go missing. The
       parser's ready gains one AND term from the doubt flag and the spill flag of the beat,
       formed beside the existing completion route, and one from the owed-gap count and the
       TLP boundary. The engine's ready reads the events only for the forced slot, from flops,
       and the event tag reaches the tag read address through one more 2-to-1 multiplexer
       (the two-entry queue).
     - ``expiry_among_completion_stream``, ``spill_with_two_banks_free`` and
       ``crs_reissue_among_completion_stream`` (default and min, all failed before), unit
       ``events_among_completion_stream`` and ``spill_without_pair_beside_one_beat_read``
       (both data widths, both fail on the earlier RTL, where a beat waits at the input and
       its first R beat comes 8 cycles after its offer), ``spill_beside_read_buffer_nearly_full``
       and ``expiry_beside_one_beat_read`` (aimed from the beat's offer), unit
       ``gaps_for_reassembly`` and ``gaps_for_reassembly_wide`` of the receive parser,
       cover point ``event_between_completions``, assertions
       ``spill_gap_kept``, ``event_only_in_gap``, ``doubt_covers_promise``, ``owed_bounded``
       and ``event_gap_at_boundary``, formal ``cell_alloc``, ``cpl_reasm``, ``reasm_latency``
       and ``reasm_order``, ``make target-latency``
   * - DR-91
     - ``spills_with_buffer_near_full`` on the 512-bit unit bench, with the completion stream
       shaped by the receive gaps of DR-90. A bank counted two free cells while one of them had
       been freed into its RAM free FIFO in the cycle before, and such a cell reaches the FIFO's
       head only two cycles after the free. The pair promise held, the bank lost its only
       visible cell to the first take, and the spilled row found no second bank away from the
       read (assertion ``pair_apart``). The cell taken would have been a stale FIFO head. The
       8 KiB build keeps its free FIFOs in flops and cannot meet the case.
     - high
     - The promise and the doubt flag read a second count per bank, which takes a cell freed
       into a RAM FIFO two cycles after the free and every take at once. The gauge keeps the
       plain count. The count is a flop, so the promise gains no gate level.
     - unit ``spills_with_buffer_near_full`` (512-bit, failed with the gaps of DR-90 and the
       plain count, passes with seeds 1 to 6), assertions ``take_of_ready_cell`` and ``ready_within_free``, formal ``cell_alloc``
       (flop FIFOs only, where both counts agree)
