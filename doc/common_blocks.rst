Common blocks
=============

The blocks in ``rtl/common`` are shared by every unit. They take widths,
depths and element types as parameters instead of the configuration struct,
and their enums and macro tables are in ``tcl_common_pkg``. Every block has
the usual ``clk_i`` and ``rst_ni`` (asynchronous, active low, already
synchronized) unless it is purely combinational. Valid/ready handshakes
follow the AXI rule: a transfer takes place in a cycle where both are high,
and a valid output is never withdrawn before it is taken.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Module
     - Parameters
     - Ports
   * - ``tcl_fifo``
     - ``type T = logic``, ``Depth = 4``, ``bit FallThrough = 0``,
       ``bit UseRam`` (default: ``$bits(T) * Depth > 4096``), ``bit Prefetch = 0``,
       ``FrontBits = $bits(T)``
     - ``clear_i``, ``push_valid_i``, ``push_ready_o``, ``push_data_i`` (T),
       ``pop_valid_o``, ``pop_ready_i``, ``pop_data_o`` (T),
       ``count_o`` [``$clog2(Depth+1)``], ``full_o``, ``empty_o``
   * - ``tcl_read_buffer``
     - ``type T = logic``
     - ``clear_i``, ``available_i``, ``fetch_o``, ``rdata_i`` (T), ``valid_o``,
       ``data_o`` (T), ``pop_i``, ``buffered_o`` [2]
   * - ``tcl_prefetch_buffer``
     - ``type T = logic``, ``FrontBits = $bits(T)``
     - ``clear_i``, ``available_i``, ``fetch_o``, ``rdata_i`` (T), ``valid_o``, ``data_o`` (T),
       ``pop_i``, ``buffered_o`` [2]
   * - ``tcl_skid``
     - ``type T = logic``
     - ``in_valid_i``, ``in_ready_o``, ``in_data_i`` (T), ``out_valid_o``,
       ``out_ready_i``, ``out_data_o`` (T)
   * - ``tcl_ram_sp``
     - ``Words = 64``, ``Bits = 32``, ``Impl = RamAuto``
     - ``en_i``, ``we_i``, ``addr_i`` [``$clog2(Words)``],
       ``wdata_i`` [Bits], ``rdata_o`` [Bits]
   * - ``tcl_ram_1r1w``
     - ``Words = 64``, ``Bits = 32``, ``ReadDuringWrite = RdwOldData``,
       ``Impl = RamAuto``
     - ``we_i``, ``waddr_i``, ``wdata_i`` [Bits], ``re_i``, ``raddr_i``,
       ``rdata_o`` [Bits]
   * - ``tcl_realign``
     - ``DataBits = 512``, ``type SideT = logic``
     - ``in_valid_i``, ``in_ready_o``, ``in_data_i``, ``in_sop_i``,
       ``in_eop_i``, ``in_first_lane_i``, ``in_last_lane_i``,
       ``target_lane_i``, ``in_side_i`` (SideT), ``out_valid_o``,
       ``out_ready_i``, ``out_data_o``, ``out_sop_o``, ``out_eop_o``,
       ``out_last_lane_o``, ``out_side_o`` (SideT). Lane ports are
       ``$clog2(DataBits/32)`` bits.
   * - ``tcl_rr_arb``
     - ``Requesters = 4``
     - ``req_i`` [Requesters], ``lock_i``, ``ready_i``, ``valid_o``,
       ``grant_o`` [Requesters], ``index_o`` [``$clog2(Requesters)``]
   * - ``tcl_wrr_arb``
     - ``Requesters = 4``, ``WeightBits = 4``
     - as ``tcl_rr_arb``, plus ``weight_i`` [Requesters][WeightBits]
   * - ``tcl_reset_sync``
     - ``Stages = 2`` (2 or 3)
     - ``clk_i``, ``rst_ni`` (raw asynchronous reset), ``rst_no``
   * - ``tcl_lzc``
     - ``Bits = 8``, ``bit Trailing = 0``
     - ``in_i`` [Bits], ``count_o`` [``$clog2(Bits)``], ``empty_o``
       (no clock)
   * - ``tcl_popcount``
     - ``Bits = 8``
     - ``in_i`` [Bits], ``count_o`` [``$clog2(Bits+1)``] (no clock)

``tcl_sram_macro`` and ``tcl_regfile_macro`` pick one ASAP7 macro by kind and
are used only inside the RAM wrappers.

FIFO
----

A flop FIFO reads its head through a mux on the read pointer, so a push is
visible at the output one cycle later. With ``FallThrough`` set, a push into
an empty FIFO is offered at the output in the same cycle and is not stored if
it is taken at once. ``push_ready_o`` depends only on the occupancy, so a full
FIFO does not accept a push in the cycle of a pop. A FIFO of depth one
therefore passes at most one entry every two cycles, and depth two is the
least for full throughput.

With ``UseRam`` the entries are kept in a ``tcl_ram_1r1w`` and a
``tcl_read_buffer`` keeps the head in a register. A push is visible at the output
three cycles later, so depth four is the least for full throughput. ``FallThrough`` is not
available in this mode. ``clear_i`` empties either kind at the end of the
cycle and drops a push made in that cycle, while a pop in that cycle still
takes place.

``Prefetch`` puts a ``tcl_prefetch_buffer`` behind the RAM in place of the read buffer, for
owners whose pop arrives late in the cycle. The RAM read enable, its read pointer and the count
of entries left in the RAM then depend on flops only, and the latency and the least depth for
full throughput stay as above. ``FrontBits`` is passed on to the prefetch buffer, so an owner
that decides on a few fields of a wide entry puts them in the upper bits of ``T``. The peer
router's buffers are built this way. Flop storage ignores both parameters.

Read buffer
-----------

``tcl_read_buffer`` sits behind a RAM read of one cycle latency, in ``tcl_fifo`` and in the tag
free list. It raises ``fetch_o`` (the read enable) whenever ``available_i`` says the RAM holds a
word and fewer than two words are buffered or on their way, or two are and one is popped in
that cycle. ``rdata_i`` is taken in the cycle after ``fetch_o``. ``buffered_o`` counts the
words held and the one on its way, so the owner's count of entries is the words left in the RAM
plus ``buffered_o``. ``pop_i`` must only be raised with ``valid_o``.

``tcl_prefetch_buffer`` is the same buffer with three registers, for owners whose pop arrives
late in the cycle (``tcl_fifo`` with ``Prefetch``). It raises ``fetch_o`` whenever the RAM holds
a word and fewer than three words are held or on their way, so the read enable, the RAM's read
pointer and the owner's count of words left in the RAM depend on flops only, and a pop moves
nothing but the held words. The third register is what keeps pops at one per cycle under that
rule. A word read into an empty buffer is at the output two cycles after ``fetch_o``, as in
``tcl_read_buffer``, and ``clear_i`` drops the held words and the read on its way.

Only the upper ``FrontBits`` of each word shift toward the head. The rest of the word (the
body) is written, as it arrives, into the next of three body registers in turn, and
``data_o`` takes its body from the register that a take pointer selects, which a pop
advances. The write enables of the body registers therefore come from flops, and a pop reaches
only the front registers, the count of words held and the take pointer. The head's front comes straight from a
register, while its body passes a 3-to-1 select. In the peer router's buffers the front is sop,
eop and the fields the router decides on (a write's target port, or a completion's header and
payload size), and the body is the rest of the beat. For example a posted beat of a 512-bit
build has a front of 4 bits and a body of 645 (header, data and DW count).

RAM wrappers
------------

Both wrappers return read data in the cycle after the read. The data is valid
for that one cycle only, because a macro output changes at every clock edge.
Simulation makes it unknown on every other cycle (random values in
Verilator with ``--x-assign unique``), so a unit that relies on a held output
fails its tests. Addresses must be below ``Words``.

Implementation is picked by ``Impl``:

.. list-table::
   :header-rows: 1

   * - ``Impl``
     - ``tcl_ram_sp``
     - ``tcl_ram_1r1w``
   * - ``RamFlops``
     - flop array
     - flop array
   * - ``RamMacro``
     - tiles of one fakeram7 macro
     - tiles of one fakeregfile macro
   * - ``RamSramPair``
     - not used
     - two single-port banks and a live value table
   * - ``RamAuto``
     - flops up to 4096 bits, macros above
     - flops up to 512 bits, then whichever of register files or an SRAM
       pair has the smaller macro area

For macros the wrapper computes the total macro area of every candidate
(macro area from the Liberty times the number of tiles) and takes the
smallest. The width is padded to a whole number of macros and the depth is
stacked in banks. A read enables only the bank that holds the address, and
the bank of the registered read address picks the output. For example a
256 x 512 bit RAM becomes two fakeram7_256x256 side by side, and a 1024 x 10
bit register file becomes two fakeregfile_128x64 with four words in each
64-bit row, written through the macro's bit mask.

.. list-table:: Macros used
   :header-rows: 1

   * - Macro
     - Words x bits
     - Kind
   * - fakeram7_256x256
     - 256 x 256
     - single port
   * - fakeram7_64x256
     - 64 x 256
     - single port
   * - fakeram7_128x64
     - 128 x 64
     - single port
   * - fakeram7_2048x39
     - 2048 x 39
     - single port
   * - fakeram7_256x32
     - 256 x 32
     - single port
   * - fakeregfile_128x64
     - 128 x 64
     - 1R1W with bit mask
   * - fakeregfile_64x64
     - 64 x 64
     - 1R1W with bit mask
   * - fakeregfile_32x46
     - 32 x 46
     - 1R1W with bit mask

Read during write
~~~~~~~~~~~~~~~~~

``tcl_ram_1r1w`` returns, for a read of the address written in the same
cycle:

.. list-table::
   :header-rows: 1

   * - ``ReadDuringWrite``
     - Result
   * - ``RdwOldData``
     - the word before the write
   * - ``RdwNewData``
     - the word being written
   * - ``RdwUndefined``
     - undefined (unknown in simulation), with no bypass logic of its own

On register files the wrapper never lets the macro resolve such a read.
For new data a register holds the write data and replaces the macro output.
For old data every write is held one cycle before it reaches the macro, and a
read of the held address takes the held word. A register file that packs
several words into a row holds its writes in the same way for every
``ReadDuringWrite``, and decodes the word's place in the row into a one-hot
lane register as it holds the write. The row's write mask then comes straight
from flops, where a decode of the write address would drive every mask pin of
the row. For example the 256 x 24 bit barrier queue of the reassembly engine
keeps two words in each row of a fakeregfile_128x64, and each of its two lane
flops drives the 24 mask bits of its half. The SRAM pair gives old data by
construction, because a write always goes to the bank that is not being read
and the live value table (one flop per word) records which bank holds the
newest copy.

Contents after a reset
~~~~~~~~~~~~~~~~~~~~~~

A reset clears the wrappers' control flops but not their arrays, and the
layouts do not agree on what a word reads back after it. The flop array and
a register file that writes its macros directly keep every word. A register
file that holds its writes loses the write it holds when the reset falls, and
the SRAM pair clears its live value table, so a word whose newest copy is in
the second bank reads back the older copy in the first. The rule is therefore
that a RAM's contents are undefined after a reset. An owner must not use a
word that it has not written since the reset. It may read one, as long as a
reset flop, pointer or counter makes it drop the data.

We checked every owner of a RAM wrapper in the RTL by reading it, and every
one follows the rule. The block has one reset and a port has no reset of its
own. No FIFO or read buffer has ``clear_i`` driven, and containment drains
the queues by popping them, so the reset of the whole block is the only one
that matters here. The table lists the owners, with each RAM and the layout
that ``RamAuto`` picks for it in the default build. No RAM of the default,
min or max build is an SRAM pair.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Owner
     - RAMs (default build)
     - Why no word from before a reset is used
   * - ``tcl_fifo``
     - Every FIFO with ``UseRam``. Register files with several words a row:
       the cell free FIFOs (four of 256 x 8, four a row), the barrier queue
       (256 x 24, two a row) and the inbound engine's FIFO of DMA write
       numbers (512 x 16, four a row). Register files with one word a row:
       the inbound posted header and data FIFOs (72 x 138 and 200 x 512),
       the non-posted FIFO (40 x 147), the completer's completion FIFO
       (256 x 146), the two outbound completion queues (128 x 712), the
       write engine's row FIFO (256 x 124) and the two peer buffers of each
       source (16 x 649 and 16 x 660)
     - The pointers and the stored count are reset, and the RAM is read only
       while the count is above zero, so only entries pushed since the reset
       are read
   * - ``tcl_tag_free_list``
     - Two banks of 128 x 8, register file, four words a row
     - A ring with reset pointers, behind a fill counter that hands out the
       tags never used since the reset
   * - ``tcl_reasm_ready``
     - Four banks of 64 x 8, flops
     - A ring with reset pointers and count
   * - ``tcl_ob_write``
     - Posted rows, 256 x 512, register file
     - The write index and the row pointers of the segmenter and the reader
       are reset together, and a row is read only for a TLP cut from rows
       written since the reset
   * - ``tcl_ib_completer``
     - Read buffer, 256 x 512, register file
     - Lines come from a fill counter and a free FIFO, and a line is read
       only from the line list of a completion whose beat was stored in it
   * - ``tcl_cell_buffer``
     - Cell banks (four ``tcl_ram_sp`` of 256 x 512, two fakeram7_256x256
       each), poison flags (1024 x 1, register file, 32 a row) and links
       (1024 x 10, register file, four a row)
     - A cell is read only while it is on the list of a streaming tag, and
       every list is built after the reset from cells taken from the fill
       counter or the free FIFOs. Its rows and poison flag are written before
       the tag is done. The sequencer also reads the links of the last two
       cells of a list, which the list never wrote, and drops them because
       its cell count has run out
   * - ``tcl_reasm_rmw``
     - Tag progress, 256 x 84, register file
     - A tag's fresh flag is reset, set at issue and cleared by the first
       write-back, and while it is set the entry comes from the issue record.
       A completion for a tag not issued since the reset reads an old entry,
       but the tag is FREE, so the completion is unexpected and nothing is
       written or committed
   * - ``tcl_r_sequencer``
     - Done records, 256 x 70, register file
     - A record is read at the pop of the ready FIFO, which after a reset
       holds only tags done since, and the record is written when its tag is
       done (a write in the pop cycle is forwarded)
   * - ``tcl_reasm_order``
     - Tails, successors and IDs, 256 x 8 each, register file, four words a
       row
     - The tail read at an issue is used only while its ID's open flag is
       set, the successor only while the tag's next flag is set, and the ID
       only for a tag that entered the ready FIFO from a chain. These flags
       are reset, and only an issue or link since the reset that wrote the
       word sets them
   * - ``tcl_tag_tracker``
     - Issue table, 256 x 73, register file
     - Read every cycle for the tag that the reassembly engine names, and
       used only while that tag is WAITING or RETRY. The tag states reset to
       FREE, and only an issue, which writes the entry, leaves FREE
   * - ``tcl_timer_wheel``
     - Deadlines, 256 x 16, register file, four words a row
     - The hand reads every tag but acts only on one that is WAITING, RETRY
       or QUARANTINED, whose deadline its issue wrote

Macro simulation models
~~~~~~~~~~~~~~~~~~~~~~~

``rtl/asap7`` has our own models, listed in ``rtl/tcl_asap7_models.f``, with
the macro names and pins of the platform LEF and Liberty. Their behaviour:

* fakeram7: with ``ce_in`` high and ``we_in`` low, ``rd_out`` shows the word
  after the clock edge. A write cycle and a cycle with ``ce_in`` low make
  ``rd_out`` unknown, because the Liberty states no write-through or hold.
* fakeregfile: ``rclk`` and ``wclk`` are both tied to the block clock.
  ``wen_in``, ``ren_in`` and ``wmask_in`` are taken as active high (the
  Liberty does not give a polarity). A read and a write of one address on the
  same edge race inside the macro, so the bits under the write mask read as
  unknown and the rest keep their value. ``ren_in`` low makes ``rdata_out``
  unknown.
* An unknown enable, or an unknown address with the macro enabled, corrupts
  the whole array.

Realigner
---------

``tcl_realign`` moves a packet from one DW lane position to another. The
first DW of the packet sits at ``in_first_lane_i`` of the sop beat, the last
at ``in_last_lane_i`` of the eop beat, and the packet leaves with its first
DW at ``target_lane_i`` of the output sop beat. The lane inputs and
``in_side_i`` are sampled at sop (``in_last_lane_i`` at eop), and
``out_side_o`` repeats the sop value on every beat of the packet. Lanes
outside the packet carry no defined data.

Every beat is rotated up by ``target - first`` lanes (modulo the lane
count). The lanes that wrap are kept as a residue and fill the low lanes of
the next output beat. When the packet moves up and its last beat wraps, one
flush beat is added at the end and the input is stalled for that cycle. When
the packet moves down, the sop input beat only fills the residue and the
packet leaves one beat shorter.

For example with 512-bit beats (16 lanes), a 20-DW payload starting at lane 0
with target lane 14 leaves as three beats: lanes 14 and 15 of the first, all
of the second, and lanes 0 to 1 of the third (``out_last_lane_o`` = 1).

Arbiters
--------

``tcl_rr_arb`` grants combinationally from ``req_i``. The requester after the
last winner has the highest priority, so every requester with a steady
request is served within ``Requesters`` grants. A grant is taken when
``valid_o`` and ``ready_i`` are both high. Taking it with ``lock_i`` high
keeps the grant on that requester, whatever the other requests, until a
grant to it is taken with ``lock_i`` low. A packet source drives ``lock_i``
as ``!eop`` for this. While locked, ``valid_o`` follows that requester's
request alone.

``tcl_wrr_arb`` keeps a credit per requester, spent by each taken grant with
``lock_i`` low (one packet). Requesters with credit are arbitrated first.
When no requester has both a request and credit, the round-robin pick among
all requests wins, and at the end of its packet every credit is reloaded from
``weight_i``. A requester with weight w therefore gets w packets per round,
and a weight of 0 counts as 1. Credits are zero after reset.

Other blocks
------------

``tcl_skid`` is a two-entry register slice. ``in_ready_o`` comes from a flop
and the output is registered, so it cuts every path through it at full
throughput.

``tcl_reset_sync`` asserts its output at once when ``rst_ni`` falls and
releases it ``Stages`` clock edges after ``rst_ni`` rises. It is the only
place where an asynchronous input meets the clock. A reset that is low from
power-up has no fall. The flops are held clear by the reset level in silicon,
but a simulation shows their random start value on the output until the first
clock edge in reset.

``tcl_lzc`` counts leading zeros, or trailing zeros with ``Trailing`` set
(the index of the lowest set bit, as a priority encoder). ``empty_o`` flags
an all-zero input, for which ``count_o`` is zero. ``tcl_popcount`` counts set
bits. Both are balanced trees.
