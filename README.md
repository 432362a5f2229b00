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

Measured on the default build, unless the row names another, by the make targets named in the
table, in one `make targets` run on commit `4900490`, whose RTL is the current one (23 min with
3 jobs on a machine shared with a synthesis and five unit layouts). The R figures use 256-byte reads unless the row says
otherwise, completions split at 64 bytes in random tag order, 800 cycles of device latency and
an unthrottled TLP side.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| AXI R busy, many IDs, one port | at least 85% | 94.8% | `make target-r-busy` |
| AXI R busy, many IDs, four ports | at least 85% | 100% | `make target-r-busy` |
| AXI R busy, one ID, one port | at least 85% | 87.8% | `make target-r-busy` |
| AXI R busy, one ID, one port, 64-byte reads | at least 85% | 32.3%, missed, because 256 tags of 64 bytes hold about a third of what 800 cycles need | `make target-r-busy` |
| AXI R busy, one ID per port, four ports | at least 85% | 100% | `make target-r-busy` |
| Final completion beat to first R beat, ID at its head | at most 8 cycles | 8 cycles | `make target-latency` |
| Timeout window, including 128 tags expiring in one tick of 1024 cycles under load | within one tick | within one tick | `make target-timeout` |
| Link throughput at 2 us device latency, MRRS 256, 512, 1024, 2048 and 4096 | full link (97% in the test) | 100% at each MRRS | `make target-link-throughput` |
| Link throughput at 2 us device latency, MRRS 128 | full link (97% in the test) | 50.9%, missed, because 256 tags of 128 bytes hold half of what 2 us needs | `make target-link-throughput` |
| UR reads beyond the tag count of a 32-tag build | answered without a timeout | 128 reads in 256 cycles | `make target-ur-flood` |
| Host writes into the link, full strobes, MPS 128, 256 and 512 | the 31.5 GB/s link (92.4% of the data path) | 100% of the data path at each MPS | `make target-write-throughput` |
| Device reads at full host memory rate, 512 bytes and 4 KB at MPS 512, 4 KB at MPS 128 | the link (92.4% of the data path) | 100% of the cycles carry a completion beat, default and small build | `make target-dma-throughput` |
| Device reads of one bus beat, device writes of MPS bytes at MPS 128, 256 and 512 | none stated, the link needs 92.4% | 100% of the cycles carry a completion or W beat, default and small build | `make target-dma-throughput` |
| Answers after a fatal error, worst per trigger, each port contained in turn with reads of every size, writes waiting for W, a configuration write and a device read outstanding | within the timeout plus 64 cycles (4160 cycles at a timeout of 4096) | ERR_FATAL 1123, link down 1125, software 1119, malformed completion made fatal 1121, credit stall 203 (one port) | `make target-containment` |
| Device reads of 4 KB alternating between two slaves of 100 cycles behind an interconnect that serializes one ID across slaves | the link (92.4% of the data path) | 100% of the cycles carry a completion beat | `make target-dma-throughput` |
| Device writes of MPS bytes at MPS 128, 256 and 512 with a B round trip of 533 cycles | the link (92.4% of the data path) | 100% of the cycles carry a W beat, at most 269 writes waiting for B | `make target-dma-throughput` |
| Device writes of 512 bytes streaming over two slaves with a B round trip of 533 cycles, ordered-write mode off and on | none stated | 100% off, 10.6% on (one round trip per 4 KiB granule) | `make target-dma-throughput` |
| Peer writes of 512 bytes between two ports | the link (92.4% of the data path) | 100% of the data path | `make target-peer-throughput` |
| Peer reads at 2 us of target latency, 512, 256 and 128 bytes | none stated, the link would need 92.4% | 3.73, 3.76 and 3.77 bytes per cycle (6.3%, 6.4% and 6.4% of the link), bound by the 8 KiB peer completion reservation, whose 128 KiB link-rate size is not built | `make target-peer-throughput` |

Synthesis through the OpenROAD flow on ASAP7 at 533 MHz, before placement, meets the clock in
both builds with no failing path at WC. The default build's synthesis shares one module among
the four ports and keeps the large units whole, so ABC maps one port once.

| Build | Commit, ABC script | Standard cells | Flops | Macros | Worst setup slack (WC) | TNS (WC) | Yosys time | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Default, four ports | `4898663` (the current RTL), area | 2,145,755 | 360,820 | 712 | +99.1 ps | 0 ps | 25 min | `make synth` |
| Min, one port, 256 bits, 32 tags, 8 KiB | `4898663` (the current RTL), area | 379,479 | 71,045 | 154 | +147.6 ps | 0 ps | 10 min | `make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4` |

Later commits change the RTL's simulation assertions only, which synthesis does not read, so
these figures and the budgets stand for the RTL in the tree, and each unit layout below is of
the RTL it names. The worst
path of each build runs in the error log, from its mask register into its first-error
kind. The synthesized netlist of the
min build passes the top-level `smoke` test in Icarus Verilog, started from X in every flop
and RAM, with every control output known at the first clock edge after reset (`make gate` on
the netlist of `4898663`).

Placement and routing (`make pnr`) take the block unit by unit through the same flow, each unit
a variant of `syn/orfs/config.mk` and `syn/orfs/constraint.sdc`, at the default sizes where the
unit synthesizes to fewer than about 40,000 cells and otherwise at the smallest sizes. The
timing chapter of the specification lists the units and their sizes. A unit passes with every
net routed, no router DRC violation and no negative setup or hold slack at WC and BC.

The port delays of each unit come from its budget file in `syn/orfs/budgets`, which
`make budgets` derives from the whole-block synthesis of the build the unit is laid out at (the
files in the tree come from both builds of `4898663`, the current RTL).
Every path that crosses a unit boundary is split between the units in proportion to their
logic, so that their shares and a wire allowance of 100 ps at each boundary add up to the
period, and each side keeps at least 200 ps for its port buffer, wire and flop. The minimum
delays stand for the other side's fastest logic in the block at BC. Both count from the clock at
the sink of the unit's own tree with the median insertion delay (the timing chapter, section
Port budgets, gives the rule). No pin of either build lies on a path that misses the period with
the allowance counted or that cannot give both sides their floor.

A unit that passes bounds its own logic, wires and clock tree against its share of every path,
and its hold against the other side's fastest logic. The wires between units are bounded only
by the allowance of 100 ps at each boundary, because the unit layouts are never joined. No run
bounds the skew between the clock trees of different units. The logic that belongs to no unit
(the inbound completer, the credit manager, admission control and the port's own logic) has no
layout, and only the whole-block synthesis times it, without wires or a clock tree.

Laid out with the port budgets on the shared machine, each on the current RTL of its unit. The
rows on `472f23a` and later use the budgets of `c47ee46` (default sizes) and `31f163e` (min
sizes), and those on `7698aec` budgets of `7698aec` taken before the floor, the minimum delays
and the median reference:

| Unit | Command | RTL and budgets | Cells | Unrouted | DRC | WNS and TNS at WC and BC | Worst setup at WC and BC | Worst hold at WC and BC | Time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `msg_unit` | `make pnr UNIT=msg_unit PNR_CORES=2` | `7698aec`, `7698aec` | 3,032 | 0 | 0 | 0 and 0 at both | +50.9 and +141.5 ps | +28.4 and +11.2 ps | 10 min | 1.9 GB | pass |
| `dma_master` | `make pnr UNIT=dma_master PNR_CORES=3` | `7698aec`, `7698aec` | 19,623 | 0 | 0 | 0 and 0 at both | +73.6 and +220.4 ps | +28.3 and +9.9 ps | 43 min | 10.6 GB | pass |
| `err_log` | `make pnr UNIT=err_log PNR_CORES=4` | `f6aeaf6`, `c47ee46` | 17,638 | 0 | 0 | 0 and 0 at both | +9.8 and +109.4 ps | +14.5 and +4.6 ps | 27 min | 6.5 GB | pass |
| `host_frontend` | `make pnr UNIT=host_frontend PNR_CORES=4` | `f6aeaf6`, `31f163e` | 33,008 | 0 | 0 | 0 and 0 at both | +39.3 and +157.2 ps | +30.0 and +15.5 ps | 61 min | 12.4 GB | pass |
| `rx_parser` | `make pnr UNIT=rx_parser PNR_CORES=2` | `b0bae93`, `31f163e` | 29,516 | 0 | 0 | 0 and 0 at both | +19.3 and +102.4 ps | +35.9 and +0.8 ps | 82 min | 11.3 GB | pass |
| `p2p_router` | `make pnr UNIT=p2p_router PNR_CORES=2`, then `PNR_CORES=4` from the detailed router | `fd4195d`, `31f163e` | 46,164 | 0 | 0 | 0 and 0 at both | +12.6 and +101.9 ps | +16.1 and +10.8 ps | 81 min | 17.8 GB | pass |

The other units have no final report on their current RTL. Their figures are the flow's own
after its repair on estimated parasitics after global routing, where each stopped when its
detailed router could not have the machine's memory (each needs from 10 GB to more than 19 GB, and the
machine has 24 GB). All but the reassembly engine's row are of the unit's current RTL:

| Unit | Sizes | RTL and budgets | Where it stopped | Worst setup at WC | Worst hold | Limiting path |
| --- | --- | --- | --- | --- | --- | --- |
| `ib_engine` | default | `bdeb115`, `c47ee46` | detailed router stopped at 14.2 GB to free the machine | -108.0 ps | -4.0 ps | `msg_ready_i` through the load of the posted execute stage into the error record |
| `ob_read` | default | `4900490`, `c47ee46` | detailed router stopped for memory | -47.4 ps | met | tag state flops to `tag_state_o`, whose budget is the 200 ps floor |
| `ob_order` | min | `b0bae93`, `31f163e` | detailed router stopped for memory | -205.4 ps | met | `ib_cpl_i` through the reservation's sums into `reserved_dws_q` |
| `regs` | default | `b0bae93`, `c47ee46` | detailed router stopped for memory | -801.7 ps | met | `port_reg_resp_i` to `apb_resp_o` with no flop, whose two port delays alone exceed the period in those budgets |
| `ob_write` | min | `8306cb6`, `7698aec` | detailed router stopped by the kernel for lack of memory at 11.1 GB | met (+10.3 ps) | met | none failing |
| `cpl_reasm` | min | `8306cb6`, `7698aec` | detailed router stopped at 19.4 GB in its third iteration, to free the machine | -41.3 ps | met (+0.3 ps) | to `rd_valid_o` |

The peer router passes since its source inputs land in slices, and after global routing the
read engine no longer misses on a tag's retire and the inbound engine no longer on a FIFO
macro's read enable, since they register them (a retire register and read-ahead FIFOs). The read engine's tag
state outputs and the inbound engine's `msg_ready_i` want a larger share of the period at those
pins or a further register, and the ordering queues a register on the completion reservation.
The register block's failing path pairs the input delay that the budgets of `c47ee46` gave a
port block's answer, when the register block still took it into a flop, with the APB port's
delay. The budgets now in the tree give that input 391.0 ps instead of 1676.0 ps, which on the
same path after global routing leaves +483 ps. None of these units has been laid out again,
and none of the RTL changes named has been made. Six units pass and the others
miss or have no final report, so the block has no sign-off layout at 533 MHz (see the known
issues).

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
`.ci/run` of `f404507`) measured 99.2% of the lines and 95.0% of the branches
of the shipped RTL, with every cover point hit but `read_yields_to_write`, which is listed with
its reason, after excluding the branches that no instance can take or Verilator cannot count
(`dv/coverage/exclusions.tsv`, each with its reason). Points of different benches merge only
where every field of the record agrees, so a unit bench's hit never marks a branch of a
top-level build. The last whole `.ci/run` passed in 27 minutes on 8 cores of an otherwise idle
machine (commit `f404507`): `make test` ran 608 tests, of which 603 passed and 5 were expected
failures, and `make mutants` killed or proved equivalent 40 of
the 42 rows it ran and waived `m14` and `m40`. `make formal` runs 42 SymbiYosys tasks: 26 full
proofs, four bounded checks, four cover checks and eight planted faults that must fail, and
every task gave its expected result in that run. `make regress` runs every test, the regress
set included, on seeds 1, 7 and 11, and is not part of CI. Its last run, on a clean clone of `f404507`
with seven jobs, `make regress REGRESS_SEEDS=1` and then `make regress REGRESS_SEEDS="7 11"`,
gave 705 passed and 5 expected failures on each seed, every expected failure a listed known
issue. Earlier runs are described in the verification
chapter. `make model` runs the Murphi models (Debian package rumur), `make targets` the measured
targets, and `make help` lists the rest. The known issues are listed in the verification chapter
of the specification.

## Layout

`rtl/` holds the design and its `.f` file lists, `dv/` the cocotb testbench, the reference
model, the unit tests and the mutant table, `doc/` the specification in reStructuredText
(start with `doc/index.rst`), `syn/` the lint, elaboration and synthesis setup and `sw/` the
register header.
