# Tincal-RC

Tincal-RC is the transaction layer of a PCIe root complex in SystemVerilog. It has up to eight
root ports (four by default), 512-bit paths, 256 tags and a 64 KiB shared linked-list completion
reassembly buffer per port, and it targets 533 MHz on ASAP7. This release carries host reads and
writes, configuration requests with CRS, the outbound ordering queues, error records and
per-port containment, device DMA with interrupt records through every port, and peer-to-peer
routing between the ports.

```
   host AXI4 slave (AW, W, B, AR, R)                       APB4
           |   ^                                            |
   +-------v---+---------------------------+        +-------v-------+
   | front end: decode, per-ID rule,       |        | registers,    |
   | read queue, local answers, B/R merge  |        | counters      |
   +-------+---^---------------------------+        +---------------+
           |   |                 one per root port
   +-------v---+-------------------------------------------------------------+
   | write engine --> posted  --+                                             |
   | read engine  --> non-posted +-> ordering queues, fair arbiter ----------> tx TLP
   | inbound engine -> completion+        ^ credits                           |
   | R sequencer <- reassembly cells <- receive parser <- credit manager <---- rx TLP
   |                                    |  posted, non-posted                  |
   | error log, containment             v                                     |
   |                               inbound engine                             |
   +-------------------------------------+------------------------------------+
                                         |
   DMA AXI4 master <-- weighted round-robin across ports
   interrupt records <-- message unit (MSI, INTx levels, ERR messages, events)
   peer-to-peer router: receive parser of every port --> ordering queues of the others
```

## Features

| Feature | Status |
| --- | --- |
| Host reads: window and ECAM decode, INCR, WRAP, FIXED, narrow and unaligned bursts, MRRS, 4 KB and piece limit cuts, MRd32 and MRd64, 10-bit tags | works, top-level tests pass |
| Completion checks against every request, shared 64-byte cell buffer, per-ID R order with other IDs passing | works, top-level tests pass |
| Read queue in the front end, so a read held by the per-ID rule or by a full port does not hold reads of other IDs or ports | works, top-level tests pass |
| Host writes: MWr32 and MWr64 cut at MPS, 4 KB and strobe holes, early B in per-ID order, posted numbering | works, top-level tests pass |
| Configuration reads and writes through ECAM, CRS visibility and re-issue | works, top-level tests pass |
| Outbound posted, non-posted and completion queues with RO and IDO, round-robin transmit arbiter, credit stall | works, unit and top-level tests pass |
| Completion timeouts on a timer wheel, quarantine of timed-out tags | works, top-level tests pass |
| Error records per port (17 kinds, status, mask, severity, counts, first header), containment and release | works, top-level tests pass for the software, fatal-error, ERR_FATAL, link-down and credit-stall triggers, with containment and release repeated on random traffic |
| Device DMA: receive sorting, MWr to AXI writes, MRd to AXI reads with completions split at RCB and MPS, UR, CA and malformed requests, inbound posted barrier | works, unit and top-level tests pass, one device read and one write beat a cycle |
| Device DMA with host memory of several slaves: one ARID per read slot with R beats of different reads interleaved, 512 writes per port waiting for B, ordered-write mode (`DMA_CTRL.WRITE_ORDER`, `GRANULE`) | works, unit and top-level tests pass with a two-slave memory model |
| MSI, INTx and ERR message records, event records | works, unit and top-level tests pass |
| Peer-to-peer router: window decode in the receive parser, peer read tables with completion reservations, weighted egress, register block at 0x2000 | works, unit and top-level peer tests pass |
| Registers and counters over APB4, traffic counters by class and direction, C header `sw/include/tcl_rc_regs.h` | works, top-level tests pass |

Build sizes are set by one configuration struct, `tcl_pkg::tcl_cfg_t`: 1 to 8 ports, 256 or
512 bits, 32 to 1024 tags and 8 to 256 KiB of cells per port, tags and KiB in powers of two, and
host AXI IDs of 4 to 12 bits. The default is 4 ports, 512 bits, 256 tags, 64 KiB and 8 ID bits.
RCB (64 or 128 bytes), MPS (128 to 512 bytes) and MRRS (128 to 4096 bytes) are register fields
of each port.

## Results

Measured on the default build by the make targets named in the table, in one `make targets`
run on commit `2fc06c1`. The RTL has changed since only in the whole-cell writes of 256-bit
builds (DR-71), the receive credits across a link down (DR-81) and the inbound window decode of
the registers (DR-82), and `make targets` has not been run again. The R figures use
256-byte reads unless the row says otherwise, completions split at 64 bytes in random tag order,
800 cycles of device latency and an unthrottled TLP side.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| AXI R busy, many IDs, one port | at least 85% | 94.8% | `make target-r-busy` |
| AXI R busy, many IDs, four ports | at least 85% | 100% | `make target-r-busy` |
| AXI R busy, one ID, one port | at least 85% | 87.8% | `make target-r-busy` |
| AXI R busy, one ID, one port, 64-byte reads | at least 85% | 32.4%, missed, because 256 tags of 64 bytes hold about a third of what 800 cycles need | `make target-r-busy` |
| AXI R busy, one ID per port, four ports | at least 85% | 100% | `make target-r-busy` |
| Final completion beat to first R beat, ID at its head | at most 8 cycles | 8 cycles | `make target-latency` |
| Timeout window, including 128 tags expiring in one tick of 1024 cycles under load | within one tick | within one tick | `make target-timeout` |
| Link throughput at 2 us device latency, MRRS 256, 512, 1024, 2048 and 4096 | full link (97% in the test) | 100% at each MRRS | `make target-link-throughput` |
| Link throughput at 2 us device latency, MRRS 128 | full link (97% in the test) | 51.0%, missed, because 256 tags of 128 bytes hold half of what 2 us needs | `make target-link-throughput` |
| UR reads beyond the tag count of a 32-tag build | answered without a timeout | 128 reads in 256 cycles | `make target-ur-flood` |
| Host writes into the link, full strobes, MPS 128, 256 and 512 | the 31.5 GB/s link (92.4% of the data path) | 100% of the data path at each MPS | `make target-write-throughput` |
| Device reads at full host memory rate, 512 bytes and 4 KB at MPS 512, 4 KB at MPS 128 | the link (92.4% of the data path) | 100% of the cycles carry a completion beat, default and small build | `make target-dma-throughput` |
| Device reads of one bus beat, device writes of MPS bytes at MPS 128, 256 and 512 | none stated, the link needs 92.4% | 100% of the cycles carry a completion or W beat, default and small build | `make target-dma-throughput` |
| Answers after a fatal error, worst per trigger, each port contained in turn with reads of every size, writes waiting for W, a configuration write and a device read outstanding | within the timeout plus 64 cycles (4160 cycles at a timeout of 4096) | ERR_FATAL 1121, link down 1125, software 1119, malformed completion made fatal 1119, credit stall 203 (one port) | `make target-containment` |
| Device reads of 4 KB alternating between two slaves of 100 cycles behind an interconnect that serializes one ID across slaves | the link (92.4% of the data path) | 100% of the cycles carry a completion beat | `make target-dma-throughput` |
| Device writes of MPS bytes at MPS 128, 256 and 512 with a B round trip of 533 cycles | the link (92.4% of the data path) | 100% of the cycles carry a W beat, at most 269 writes waiting for B | `make target-dma-throughput` |
| Device writes of 512 bytes streaming over two slaves with a B round trip of 533 cycles, ordered-write mode off and on | none stated | 100% off, 10.6% on (one round trip per 4 KiB granule) | `make target-dma-throughput` |
| Peer writes of 512 bytes between two ports | the link (92.4% of the data path) | 100% of the data path | `make target-peer-throughput` |
| Peer reads at 2 us of target latency, 512, 256 and 128 bytes | none stated, the link would need 92.4% | 3.73, 3.76 and 3.78 bytes per cycle (6.3%, 6.4% and 6.4% of the link), bound by the 8 KiB peer completion reservation, whose 128 KiB link-rate size is not built | `make target-peer-throughput` |

Synthesis through the OpenROAD flow on ASAP7 at 533 MHz, before placement, meets the clock in
both builds with no failing path at WC. The min build ran on commit `e4be544`, whose RTL
differs from the current one in the credit manager's receive debt (DR-81) and the inbound window
decode (DR-82). The default build ran on `e17ecb3`, whose RTL differs from the current one in
those two and in the whole-cell writes of 256-bit builds (DR-71), which leave the 512-bit logic
as it was. Neither build has been synthesized again since. The default build's synthesis
both builds with no failing path at WC. The min build ran on `e4be544`, whose RTL differs from
the current one only in the posted number that a completion carries from its arrival (DR-72)
and the spilled-row writes of the reassembly engine (DR-73). The default build ran on
`e17ecb3`, whose RTL differs from the current one in the whole-cell writes of 256-bit builds
(DR-71) and in the same two changes. Neither build has been synthesized again since. The default build's synthesis
shares one module among the four ports and keeps the large units whole, so ABC maps one port
once.

| Build | Commit, ABC script | Standard cells | Flops | Macros | Worst setup slack (WC) | TNS (WC) | Yosys time | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Default, four ports | `e17ecb3`, area | 2,009,001 | 334,089 | 684 | +237.0 ps | 0 ps | 37 min | `make synth` |
| Min, one port, 256 bits, 32 tags, 8 KiB | `e4be544`, area | 361,200 | 67,126 | 147 | +339.9 ps | 0 ps | 8 min | `make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4` |

The synthesized netlist of the min build passes the top-level `smoke` test in Icarus Verilog,
started from X in every flop and RAM, with every control output known at the first clock edge
after reset (`make gate` on `e4be544`, about 16 minutes on the shared machine, synthesis
included).

Placement and routing (`make pnr`) take the block unit by unit through the same flow, each unit
a variant of `syn/orfs/config.mk` and `syn/orfs/constraint.sdc`, at the default sizes where the
unit synthesizes to fewer than about 40,000 cells and otherwise at the smallest sizes. The
timing chapter of the specification lists the units and their sizes. A unit passes with every
net routed, no router DRC violation and no negative setup or hold slack at WC and BC.

The units below have been laid out with the settings in the repository, each with
`make pnr UNIT=<unit>` at the sizes that the timing chapter gives, on the shared machine. The
files that the message unit and the error log read have not changed since their runs, the
registers ran before the inbound window decode of DR-82 and need a new run, and the read engine ran on `511a5ce`, whose read engine and tag tracker are the current ones. The DMA
master's own file has not changed since `da829cd`, and of the common blocks it uses only
`tcl_fifo` has, with an option that the DMA master leaves off:
The port delays of each unit come from its budget file in `syn/orfs/budgets`, which
`make budgets` derives from the whole-block synthesis of the build the unit is laid out at.
Every path that crosses a unit boundary is split between the units in proportion to their
logic, so that their shares and a wire allowance of 100 ps at each boundary add up to the
period (the timing chapter, section Port budgets, gives the rule). A unit that passes bounds
its own logic, wires and clock tree against its share of every path. It does not bound the
wires between units beyond the allowance, the skew between the clock trees of different units,
or the logic that belongs to no unit (the inbound completer, the credit manager, admission
control and the port's own logic), which only the whole-block synthesis times, without wires.

The message unit has been laid out with the port budgets in the repository
(`make pnr UNIT=msg_unit PNR_CORES=2` on commit `54c612b`, with the budgets that `make budgets`
took from the default build's synthesis of `62f602e`), on the shared machine:

| Unit | RTL and budgets | Cells | Unrouted | DRC | WNS and TNS at WC and BC | Worst setup at WC | Worst hold at WC and BC | Time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `msg_unit` | `54c612b`, budgets of `62f602e` | 3,028 | 0 | 0 | 0 and 0 at both | +37.0 ps | +28.1 and +11.5 ps | 12 min | 1.9 GB | pass |

No other unit has been laid out with the port budgets, and the error log has no budget file
until the block is synthesized again with it kept whole, because the netlists of `62f602e`
flatten it into the port. The layouts below ran with the earlier
constraint, which gave every port 562.8 ps and counted outputs from the ideal clock edge, so
that a path between units could use more than the period and pass both layouts. They passed
against that constraint, each with `make pnr UNIT=<unit>` at the sizes that the timing chapter
gives. The files that the message unit, the error log and the registers read have not changed
since their runs, and the read engine ran on `511a5ce`, whose read engine and tag tracker are
the current ones. The DMA master's own file has not changed since `da829cd`, and of the common
blocks it uses only `tcl_fifo` has, with an option that the DMA master leaves off:

| Unit | RTL | Cells | Unrouted | DRC | WNS and TNS at WC and BC | Worst setup at WC | Worst hold at WC and BC | Time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `msg_unit` | `759eed9` | 3,027 | 0 | 0 | 0 and 0 at both | +31.8 ps | +23.2 and +9.3 ps | 41 min | 2.2 GB | pass |
| `err_log` | `88dc718` | 19,933 | 0 | 0 | 0 and 0 at both | +35.6 ps | +20.3 and +7.1 ps | 103 min | 6.8 GB | pass |
| `ob_read` | `511a5ce` | 20,159 | 0 | 0 | 0 and 0 at both | +39.3 ps | +15.2 and +9.8 ps | 110 min | 8.9 GB | pass |
| `dma_master` | `da829cd` | 20,284 | 0 | 0 | 0 and 0 at both | +87.8 ps | +26.9 and +6.9 ps | 57 min | not recorded | pass |
| `regs` | `83f42e9` | 44,261 | 0 | 0 | 0 and 0 at both | +86.7 ps | +9.2 and +1.4 ps | 110 min | 14.0 GB | pass |

Units without a passing layout on the current RTL, each with its best figure under the earlier
constraint (the timing chapter gives the runs):

| Unit | Sizes | Attempts | Best figure | Where it stopped |
| --- | --- | --- | --- | --- |
| `ob_write` | smallest | 2 | setup +362.1 ps at WC after global routing (estimate) | detailed router stopped for lack of memory at 9.5 GB |
| `rx_parser` | smallest | 2, a third held | no setup or hold violation after global routing | detailed router stopped for lack of memory at 11.0 and 12.4 GB |
| `ib_engine` | default | 2 | setup +2.1 ps at WC after clock tree synthesis | 118 hold buffers not placed at 30%, -64.4 ps on `read_valid_o` after global routing at 20% |
| `ob_order` | smallest | 2 | setup -522.6 ps at WC on `ib_cpl_grant_o` after global routing (estimate) | power grid channel at the first, setup at the second |
| `cpl_reasm` | smallest | 1, on the RTL before DR-71 | setup -115.7 ps at WC on `rmw_write_o[8]` after global routing (estimate) | detailed router stopped at 11.9 GB to free memory |
| `p2p_router` | smallest | 1, not finished | setup -7.8 ps at WC on `peer_cpl_o[281]` after global routing (estimate) | detailed router not started |
| `host_frontend` | smallest | none on the current RTL | | |

## Running

The test command is

```
make lint elab test coverage formal mutants
```

which `.ci/run` calls after it installs the Debian packages it needs and the Python packages
of `dv/requirements.txt` into `build/venv` (cocotb 2.1.0, cocotbext-axi 0.1.28 and
cocotbext-pcie 0.2.16, which all work with cocotb 2.1 as pinned). Verilator 5.052 with
`verilator_coverage`, Yosys with `read_slang`, slang, eqy, SymbiYosys with Yices and Bitwuzla,
and Verible must be on the path, and `.ci/run` stops if one is missing. Given together, the
targets run in the order shown even under `make -j`.

`make test` runs the CI set, every test not marked `regress`, and writes line, branch and cover
point data from the same simulations. `make coverage` merges that data and fails below 90% of
the lines or branches of `rtl/` or when a cover point was never hit, unless the miss is listed
with its reason in `dv/coverage/known_misses.tsv`. The last `make test coverage` (in the
`.ci/run` of `b80d91d`, the current RTL) measured 99.2% of the lines and 95.0% of the branches
of the shipped RTL, with 157 of the 158 cover points hit and the one missed listed with its
reason, after excluding the branches that no instance can take or Verilator cannot count
(`dv/coverage/exclusions.tsv`, each with its reason). Points of different benches merge only
where every field of the record agrees, so a unit bench's hit never marks a branch of a
top-level build. The last whole `.ci/run` passed in 22 minutes on 8 cores of a machine shared
with a layout (commit `b80d91d`). `make formal` runs 42 SymbiYosys tasks: 26 full proofs, four bounded checks, four
cover checks and eight planted faults that must fail, and held to two cores of the shared
machine it took about two minutes (commit `f9a9caf`). `make regress` runs every test, the
regress set included, on seeds 1, 7 and 11, and is not part of CI. On `354c443`, before
DR-71 and before the reference model checked the latency target (one command with 8 jobs on
the shared machine), seed 1 gave 524 passed and 2 expected failures (11 min 1 s), seed 7 gave 524 passed and 2 expected failures (6 min 0 s), seed 11 gave 524 passed and 2 expected failures (6 min 3 s). It has not been run on the current RTL. Earlier runs are described in the verification chapter. `make model` runs the Murphi models (Debian package rumur), `make targets`
the measured targets, and `make help` lists the rest. The known issues are listed in the
verification chapter of the specification.

## Layout

`rtl/` holds the design and its `.f` file lists, `dv/` the cocotb testbench, the reference
model, the unit tests and the mutant table, `doc/` the specification in reStructuredText
(start with `doc/index.rst`), `syn/` the lint, elaboration and synthesis setup and `sw/` the
register header.
