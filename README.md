# Arnsberg-FW

Arnsberg-FW is a four-port ingress security firewall for a load-store scale-up link between training accelerators. Each port takes 128-byte request flits from a link layer, checks two request headers per cycle against a shared table of 128 address regions, forwards permitted requests to its own AXI5 manager with 1024-bit data and atomics, and answers denied requests with poison or fault responses in stream order. Every violation is logged in a shared 2,048-entry log. The block runs on one 480 MHz clock and targets the ASAP7 PDK.

```
             +------------------------------ arn_firewall -------------------------------+
 link rx --->| flit_rx -> hdr_unpack -> range_matcher (identity + regions) -> tracker ----|---> AXI5 AR/AW/W
 (x4)        |               |  data flits                                   |          |
             |               +-------------------------------------> axi_bridge --------|---> (x4)
 link tx <---| rsp_merger <--- faults, poison, fabric responses <--------------+         |<--- AXI5 R/B
             |        violation records, statistics events (x4)                          |
             |                  |                       |                                |
             |   region_table   viol_logger (8 banks)   stats    regs (APB4, irq)        |<--> APB4, irq
             +---------------------------------------------------------------------------+
```

The interface, register map and timing are specified in the Arnsberg-FW interface specification, and the findings of the design review, with the test that covers each, in the Arnsberg-FW design review. The test plan gives the cover points and the tests that hit them. All three are in the doc folder. Software sees the block through the register header `sw/arn_firewall_regs.h`.

## Features

- Four ports behind flat top-level ports, each with a 64-flit receive buffer and credit return, framing by data count, and rejection of malformed headers (OPCODE, LENGTH, ALIGN, DCOUNT) without stalling the link.
- A header flit of up to four headers is taken in one cycle and its third and fourth headers are checked in the next, while the data flits behind it move on. A port's intake is limited by one flit per cycle, two header checks per cycle and one AR, AW and W beat per cycle, each on its own.
- Two header lookups per cycle per port against 128 regions (4 KiB pages over a 52-bit address, 8-bit priority, source range, partition, read, write and atomic permissions, enable), after a source and partition check of the port's own identity. Highest priority wins, the lower index on a tie, and a request that crosses a page is permitted only when the winning region covers all of it.
- A shadow bank written through APB4 and committed in one cycle, with a 2-bit epoch, per-epoch request counts on every port, COMMIT_DONE once every older epoch has drained, and a refused COMMIT when the next epoch is still in use.
- 1,024 tags per port, AXI ID equal to the tag, reads and writes split into two bursts at a 4 KiB boundary, and every AXI5 atomic (AtomicStore and AtomicLoad with all eight operations, AtomicSwap, AtomicCompare). AW waits until the write's data is inside the block, W never waits for AW.
- Responses in request order per exact source and stream, one response per cycle on one stream, POISON with zeroed data for denied reads, FAULT for denied writes, atomics and malformed headers, FABRIC_ERROR for SLVERR and DECERR, up to four response headers per flit. Order lists live in 256 sets of 8 ways with a 32-entry overflow table beside them, so a set conflict has no effect below 40 live ordered keys.
- A violation logger shared by the four ports that takes up to eight records per cycle without backpressure into eight banks of 256 entries, with the oldest entry readable and popped through registers, first-error capture, exact saturating drop counters per reason, and THRESHOLD, TIMER and DROP interrupts with coalescing.
- Six 32-bit wrapping statistics counters per port, STATS_CLEAR, and one register decoder for the whole map with a level interrupt output.

## Building and testing

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, eqy, SymbiYosys with the bitwuzla solver (for `make formal`) and a C compiler. When ccache is installed, every simulator is compiled through it, with the cache in `build/ccache` (or `CCACHE_DIR`). The test command is:

```
make lint test elab coverage formal mutants
```

CI runs this command through `.ci/run` on a clean clone. On the current RTL, `.ci/run` took 72 min 47 s on a six-core machine that was running two layouts, a synthesis and other builds beside it. On the RTL before the last range matcher and merger changes and the four newest top-level tests, it took 65 min 15 s pinned to two cores (`taskset -c 6,7`). It has not been timed on an idle machine with eight cores, and not on two cores since those changes.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and on the proof-size build (8 regions, 8 tags), and a C compile of the register header. Waivers and their reasons are in `rtl/lint_waivers.vlt`. |
| `make test` | Every unit testbench under `dv/unit/` and every top-level test listed in `dv/tb/tests.txt`, with assertions on and random initial state. The unit testbenches are built and run beside the top-level build, and the top-level tests then run one per job, those with long traffic runs first. `JOBS` sets the number of jobs (every core by default). Each test reports its wall and CPU time. The simulators are built with line and covergroup coverage, and each run writes its own data file to `build/coverage/`. `COVERAGE=0` builds them without coverage. |
| `make coverage` | Merges the data files that `make test` left with `verilator_coverage` and writes `coverage.info` (lcov), annotated sources and `summary.txt` to `build/coverage/`. It fails below 90% of the lines or of the branches of the shipped RTL, on a cover point of the test plan that was never hit and is not excluded, and on a run without data. Checker modules (`rtl/*_checker.sv`) and interfaces (`rtl/*_if.sv`) are left out, and every exclusion is listed with its reason in `dv/coverage/exclusions.txt`. |
| `make elab` | Yosys reads the whole design and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make mutants` | Applies each one-line fault of `dv/mutants/mutants.tsv` to a copy and runs the test named for it (a unit testbench, or a top-level test on its first seed). A fault must be caught, proved equivalent by eqy (`dv/mutants/equivalent.tsv`) or waived with a reason (`dv/mutants/waivers.tsv`, at most two). A build error or a run past 900 s is never counted as caught. The faults of one test are applied one after another to a shared copy of the tree, the source line is put back after each, and through ccache each rebuild compiles only the C++ files that the changed line reaches. `MUTANT_JOBS` sets how many copies run at a time (by default one per core, but at most one per 3 GB of available memory), and each fault reports its build, run and proof times. A fault whose copy does not build is built once more alone after the others, and its first build log is printed, so that a machine short of memory or disk is told apart from a fault that does not compile. A fault that fails both builds counts as failed. |
| `make formal` | The SymbiYosys proofs under `dv/formal/` on one port at the proof size (8 regions, 8 tags), `JOBS` at a time, with a line per proof giving its result, engine, kind, depth and time. Any proof that fails, errors or stays undecided fails the target. |
| `make synth` | Synthesizes the port, the shared units and the range matcher one at a time at full size with the OpenROAD flow on ASAP7, with `ARN_ASAP7_MACROS` defined, and reports slow-corner setup timing in OpenROAD before and after buffering (not run in CI). `make synth-port`, `make synth-shared` and `make synth-range_matcher` run one unit, `make synth-matcher` is kept as a name for the last one, and `make synth-merger` runs the response merger alone. |
| `make top-macros` | Builds the top-level testbench with `ARN_ASAP7_MACROS` defined and the register file models of `dv/macros/`, then runs the tests smoke (seed 1), random (seed 4) and latency (seed 20) on it (not run in CI, because the build takes several minutes). |
| `make pnr` | Places and routes each layout unit at reduced size with the OpenROAD flow on ASAP7 and prints the table of the Layout section (not run in CI). `make pnr-<unit>` runs one unit. |
| `make gate-xcheck` | Synthesizes the top at the proof size, with full receive buffers, into an ASAP7 netlist with one port module (`make gate-netlist`) and checks in Icarus Verilog, from X, that every control output is known after reset (not run in CI). |
| `make gate-smoke` | Runs the top-level test smoke on the same netlist in Verilator (not run in CI). |
| `make model` | The Murphi models of response ordering and commit under `dv/model/` (needs the `rumur` package, not run in CI). |

## Coverage

Verilator 5.052 has no branch coverage option of its own. With `--coverage-line` it gives a counter to every statement block, to each way of an `if`, to every `case` arm and to each side of a `?:`, and types some of the arm counters `branch` and the rest `line`. `make coverage` counts as a line each `DA` record of `coverage.info`, hit when any counter on that line was hit, and as a branch each counter of an `if`, `else`, `elsif`, `case`, `cond_then` or `cond_else` arm in the merged data, summed over instances. The `BRDA` records that `verilator_coverage --write-info` writes are not used. It makes one for every counter of a source line that holds more than one, so two statements on one line count as two branches and a `case` arm on a line of its own as none, and without `--annotate-min 1` its `BRH` counts a record as hit only from 10 hits. Continuous assignments and package functions get no counter, so `arn_firewall.sv`, `arn_src_check.sv` and `arn_pkg.sv` have none, and `summary.txt` says so.

## Formal proofs

`make formal` runs four SymbiYosys proofs on one `arn_port` at the proof size (8 regions, 8 tags, 8 fault slots, 8 read lines, 2 order-list sets of 2 ways with 2 overflow entries, receive and write data buffers of 4, decision queue of 8), with every RAM wrapper on its behavioural model. The harnesses are in `dv/formal/`. The request link, the AXI5 subordinate, the response link and the region table are driven from free inputs under the specification's rules. A flit is held until it is taken. R beats and B responses come only for outstanding IDs, with RLAST on the last beat of each burst, and a B only after the last W beat of its burst. The active table changes only by a COMMIT, which the harness may issue in any cycle and which is refused while the next epoch is busy.

Each proof follows one request that the solver picks. The harness numbers the headers in request order and places the number in the requester tag and in the cache and QoS fields, which the port echoes on the response and on AR or AW. Expected outcomes are computed in the harness from the specification's malformed-header checks and access decision, never from the RTL. Because a header accepted before a COMMIT may be compared under either table, a request counts as permitted when a table active between its acceptance and its AR or AW permits it.

| Proof | Property | Kind | Depth | Result |
| --- | --- | --- | --- | --- |
| deny | A request reaches AR or AW only if it is well formed and a table active between its acceptance and the transfer permits it, on the channel of its opcode, with the header address on its first burst and the next page's base on its second, and with no more bursts than its geometry gives | bounded (smtbmc, bitwuzla) | 10 | pass |
| response | Every response header belongs to an accepted request. The tracked request is answered at most once, with opcode, requester tag, source and stream echoed and status, reason and dcount as specified, and within the bound given in Flow control and freedom from deadlock. Response flits are framed as specified and hold valid and header fields while stalled, and RREADY and BREADY stay high | bounded (ABC `bmc3`) | 15 | pass |
| order | No later ordered response of the tracked request's key leaves before it, in an earlier cycle or in an earlier slot of the same header flit | bounded (ABC `bmc3`) | 15 | pass |
| owner | A tag, fault slot or read line is taken only while free and freed only while owned, never by both lanes in one cycle, and an AXI ID is reused only after the response of its previous request has left | bounded (ABC `bmc3`) | 13 | pass |

The proofs are bounded, and the depths are short next to the pipeline. The first AR or AW can appear in step 9 and the first response in step 12, so the deny proof sees the first one or two requests issued, and the response and order proofs see the first response flits. None of them closes by induction. To keep the solvers within the time, each proof leaves this out:

- Addresses lie in the lowest 16 pages and sources in 0 to 15. Only header slots 0 and 1 are used, so the second pair of a flit is not exercised, and a trace carries at most six requests. The requester tag, cache and QoS fields carry the request number and are not free.
- `arn_region_table` is not in the proofs. The harness takes its place on the table interface, delays the priority copies as the interface expects and refuses a COMMIT as the specification does.
- Data flits and R data are zero. No property reads payload beyond the header fields, so the tools cut the data path.
- The response proof checks the status and reason of a fabric or malformed response exactly, but for a denied request only that it is POISON or FAULT with an access reason, not which reason. The progress bound is checked for malformed requests and for permitted ones whose fabric responses are in, not for well-formed denied ones, because telling those apart needs the access decision, which only the deny proof carries.
- The ownership proof checks AXI IDs at the link and tags, fault slots and read lines through a checker bound to the port's allocation and retirement interfaces (`arn_formal_owner_check`). The same rules run in simulation as concurrent assertions in `arn_port_checker`.

Each property can fail. A one-line fault was applied to a copy of the RTL outside the repository and the proof run on it:

| Proof | Fault applied to the copy | Assertion that failed | Step |
| --- | --- | --- | --- |
| deny | `arn_axi_bridge`: the AW queue no longer checks the permit bit (`aw_push[lane] = issue.valid[lane] && req[lane].opcode != OP_READ;`) | the tracked request reaches AW although no table permits it | 9 |
| response | `arn_merger_flit_packer`: the response queue is never popped (`assign response_pop_count = '0;`) | the tracked request is answered a second time | 13 |
| order | `arn_req_tracker`: every request is taken as unordered (`alloc_record[lane].ordered = 1'b0;`) | a later response of the tracked request's key leaves first | 12 |
| owner | `arn_req_tracker`: both lanes get slots of the same parity (`slot_odd[1] = slot_odd[0];`) | one tag is allocated on both lanes in one cycle | 7 |

The step is the cycle after reset in which the counterexample fails. These are deliberate test faults, and the faulty copies are not kept. With the bound lowered from 11 to 10 in a copy of the response harness, the response proof fails in step 12, so a lone malformed request does use all 11 cycles.

The last run of `make formal JOBS=2` took 7 min 11 s (6 min 53 s of CPU time) on a shared machine with a load average of about 33. Deny took 92 s, most of it in the solver. Response, order and owner took 333 s, 257 s and 96 s, of which Yosys spent 60 to 110 s each building the AIG model for ABC, and the last step of response and of order took about two minutes each in ABC.

## Synthesis

The whole block is too large to synthesize in one run on a machine with 24 GB, because the two matcher lanes of one port alone are 132,101 cells. `make synth` therefore synthesizes units alone at full size, from one flow configuration (`syn/config.mk`) and one constraint file (`syn/constraint.sdc`) selected by `SYN_UNIT`:

| Unit | Top module | What it contains |
| --- | --- | --- |
| `port` | `arn_port_syn` | One `arn_port` with flat ports, and the active region table as inputs |
| `shared` | `arn_shared_syn` | The registers, the region table, the violation logger and the statistics counters |
| `range_matcher` | `arn_range_matcher_syn` | The two matcher lanes of one port |
| `rsp_merger` | `arn_rsp_merger_syn` | The response merger of one port (`make synth-merger`) |

The block figures are four times the port plus the shared units. The port, merger and shared units are synthesized with their hierarchy kept, so `synth_stat.txt` in the unit's report folder under `build/syn/reports` gives cells and area for each module. The flow log, the netlist and the timing reports (`paths.txt` and `endpoints.txt` under `build/syn/sta/<unit>`) stay in the build folder.

Timing is reported twice, on the netlist as it leaves synthesis and after OpenROAD's `repair_design -pre_placement` has buffered its high-fanout nets, without placement or wire load (`syn/sta.tcl`). ABC buffers only inside each kept module, so a register that drives several modules reaches timing with hundreds of loads on one wire, and the first figure is then set by that slew alone. The buffered figure is the one compared with the target. Neither includes wires.

Every input and output has a maximum delay of 20% of the 2,083 ps period. Inputs have a minimum delay of 20% as well, because the neighbouring register launches after the same clock tree, and outputs a minimum delay of zero. Only the hold checks of `make pnr` use the minimum delays. The reset input is excluded from timing in `syn/sta.tcl` until placement buffers its net, and `make pnr` times it like any other input. Every array above 4,096 bits maps onto register files, so every unit runs with the flow's default `SYNTH_MEMORY_MAX_BITS` of 4,096. The port, merger and shared units are mapped with ABC's area script (`ABC_AREA`), which usually leaves less slack than the speed script that the range matcher uses.

## Layout

`make pnr` places and routes the block one unit at a time with the stock OpenROAD flow on ASAP7, from the same flow configuration and constraint file as `make synth`. A layout run may hold at most 40,000 cells after synthesis. The block at full size is about 2.8 million cells, and even one port at the proof size of `make lint` (8 regions, 8 tags) stays large, because its 1,024-bit flit and data paths do not shrink with the table sizes. The shared units together are 50,419 cells at 8 regions. The units are therefore cut finer than for `make synth`, and each runs at reduced sizes:

| Unit (`SYN_UNIT`) | Top module | What it contains | Sizes | Cells after synthesis |
| --- | --- | --- | --- | --- |
| `merger_small` | `arn_rsp_merger_syn` | The response merger of one port with every `arn_merger_*` module, and its read data buffer on 16 `fakeregfile_64x64` macros | 8 tags, 8 fault slots, 8 read lines, 2 order-list sets of 2 ways, 2 overflow entries | 25,882 |
| `logger` | `arn_viol_logger_syn` | The violation logger with its eight banks on 32 `fakeregfile_128x64` macros | Full size | 19,042 |
| `table_small` | `arn_shared_table_syn` | The registers, the region table and the statistics counters | 8 regions | 28,872 |
| `receive` | `arn_flit_rx_syn` | The receive path of one port: `arn_flit_rx` with its receive buffer on 17 `fakeregfile_64x64` macros, and `arn_hdr_unpack` | Full size | 10,543 |
| `matcher_small` | `arn_range_matcher_syn` | The two matcher lanes of one port: `arn_range_matcher` with `arn_src_check` | 16 regions | 17,136 |
| `tracker_small` | `arn_req_tracker_syn` | The request tracker of one port with its decision queue, free lists, output stage and tag state (`arn_tracker_*`) | 32 tags, 32 fault slots, 32 read lines | 37,124 |
| `bridge` | `arn_axi_bridge_syn` | The AXI5 bridge of one port with its queues (`arn_bridge_queue`) and write data engine (`arn_bridge_wdata`), and the write data buffer on 16 `fakeregfile_64x64` macros | Full size | 32,152 |

`make pnr` runs `merger_small`, `logger`, `table_small`, `receive`, `matcher_small`, `tracker_small` and `bridge` in that order. Each run stops after synthesis when its unit is above 40,000 cells. When every run has finished, `syn/layout_summary.py` reads the flow's reports of each and fails on a missing report or figure, on a report older than the unit's synthesis, on an unparsed line, on an unrouted net, on a routing DRC violation, on negative setup or hold slack at either corner and on a unit above 40,000 cells. The per-corner slack and the routed net count come from `syn/signoff.tcl`, which the flow runs after its final extraction.

The reduced sizes keep some critical paths at their full-size depth and shorten others:

- The merger keeps the structure of its pick, whose number of sources does not depend on the sizes, and its 1,024-bit flit packing. The slot and order-list indices are 4 and 1 bits wide instead of 11 and 8, and the slot and order-list RAMs are flops, not register files. The path from the pick to the context RAM read ports, the worst one at full size, is therefore shallower here than in the block.
- The logger has no size parameter and is placed at full size.
- The table unit keeps the APB decode and the commit logic, but the region table and the register read multiplexer hold 8 regions instead of 128.
- The receive unit is placed at full size. It holds the receiver and the unpacker together, because the unpacker decodes the receiver's head register with no register in between.
- The matcher keeps the per-region compare of page, source range, partition and permissions, but it resolves 16 regions in four groups of four instead of 128 in eight groups of 16. The 128-region resolve has been timed only by `make synth-range_matcher`, without wires.
- The tracker keeps its two lanes, its decision queue of 16 and its output stage. Its tag, fault-slot and read-line indices are 5 bits wide instead of 10, so the per-tag counters are read by response tag through 5 multiplexer levels instead of 10. The read-line free list and the line sets of the tag state are flops here, where the full size puts them in register files.
- The bridge is placed at full size, with its write data buffer of 64 flits in register files and 10-bit AXI IDs.
- Three handshakes of the port cross a unit boundary with no register, so each is timed in two parts against the boundary delays, never as one path. The receiver's head select feeds the bridge's write data buffer, and the bridge's write data ready steers the receiver's head register. The tracker's issue and allocation valids depend on the bridge's issue ready and the merger's allocation ready in the same cycle, and the bridge and the merger act on them in that cycle.

The top module `arn_firewall` only connects the units, and the boundary registers of `arn_port` (violation records and statistics events) are not in any layout run. `arn_ram_sp` is not used in the block. Every other module of `rtl/arn_firewall.f`, apart from the package and the interfaces, is in at least one run.

Every run uses `CORE_UTILIZATION` 40 and `PLACE_DENSITY` 0.5, places its register files with a 2 um halo, and is timed at the WC corner (slow) and the BC corner (fast). `merger_small` and `logger` place their register files with a 5 um halo at a `CORE_UTILIZATION` of 30 and 25, for the reason given below. After placement the reset input is timed like every other input, and no timing exception is set. `matcher_small` runs at a `CORE_UTILIZATION` of 20 instead, because its 3,218 input and output pins need a longer die edge than 40% gives. The pin placer keeps two tracks between pins, and at 40% the edge would hold about 3,100.

No layout run has finished detailed routing, so `syn/layout_summary.py` has no table to print yet. The first attempt at `merger_small` and `logger` used a minimum input delay of 5% of the period (104 ps). Both placed, and both stopped in clock tree synthesis when hold repair reached the flow's buffer limit (RSZ-0060). The figures below are from the flow's metrics and its clock tree log (`make pnr-merger_small`, `make pnr-logger`). The slack after detailed placement is the flow's worst over both corners, with ideal clocks and estimated wires.

| Unit | Cells after synthesis | Instances after placement | Setup slack after placement | Hold slack after placement | Clock tree synthesis |
| --- | --- | --- | --- | --- | --- |
| `merger_small` | 25,882 | 29,368 | +281.5 ps | +37.9 ps | 1,528 endpoints failed hold. After 5,967 hold buffers the worst hold slack was -171.0 ps (total -117,958 ps), on the write data pins of the read data buffer, which are driven straight from the `done_data` inputs |
| `logger` | 19,042 | 24,859 | +698.1 ps | +2.1 ps | 2,196 endpoints failed hold. After 5,046 hold buffers the worst hold slack was -182.8 ps (total -126,937 ps), on the entry registers that take the violation records from the inputs |

No setup violation was found at clock tree synthesis in either unit. The second attempt raised the minimum input delay to 20% of the period. Both units then passed clock tree synthesis, and the attempt was stopped in global routing before it gave a result. The third attempt ran the same configuration on the current RTL. Both units passed clock tree synthesis again and then failed global routing on congestion:

| Unit | Cells after synthesis | Instances after clock tree synthesis | Setup slack | Hold slack | Hold buffers | Global routing |
| --- | --- | --- | --- | --- | --- | --- |
| `merger_small` | 26,538 | 30,542 | +488.3 ps | +23.3 ps | 0 | Failed (GRT-0116) with a total overflow of 8 after all 30 congestion iterations |
| `logger` | 19,042 | 27,694 | +320.9 ps | 0.0 ps | 2,472 on 820 endpoints | Total overflow 4,835 on 3,442 routing cells after 5 congestion iterations and 3,588 on 3,054 cells after 10. The run was stopped there, because at that rate the overflow could not reach zero within 30 iterations |

The slacks are the flow's worst over both corners after clock tree synthesis, with estimated wires. The overflow comes from the flow's global routing log and congestion reports (`make pnr-merger_small`, `make pnr-logger`).

In both units the overflow sits in the 4 um channels that the 2 um halo leaves between register files. Every `fakeregfile` macro has all of its signal pins on one edge on M4, so the nets of two facing macros leave through the same channel. In `merger_small` the overflow is at the lower end of the channel between the two register files at the left die edge (x from 2 to 15 um, y 74 um), where the nets of the port pins behind them cross as well. In `logger` it fills the channels at x from 50 to 60 um and from 110 to 120 um over the full height of the die. The logger's hold repair at clock tree synthesis was on the write data pins of its register files and ended at 0.0 ps, so the logger has no hold margin left for routed wires. After clock tree synthesis the flow also counts 12 (`merger_small`) and 17 (`logger`) maximum slew violations, which the repair after global routing never reached. `table_small` has not been laid out, because at most two layouts run at a time.

The fourth attempt widens the channels to 10 um with a 5 um halo, and lowers `CORE_UTILIZATION` to 30 for `merger_small` and 25 for `logger` so that the wider macro footprints fit. It ran on the current RTL. Both units passed global routing without overflow. Both runs were stopped in the first iteration of the detailed router, after 20 to 30 minutes and with up to 9 GB in use, on a machine shared with other jobs, so neither has a routed result:

| Unit | Cells after synthesis | Instances after clock tree synthesis | Setup and hold slack after clock tree synthesis | Setup and hold slack after global routing |
| --- | --- | --- | --- | --- |
| `merger_small` | 26,735 | 34,707 | +427.2 ps, +20.1 ps | +385.8 ps, +28.5 ps |
| `logger` | 19,042 | 37,870 | +72.2 ps, +0.02 ps | +120.5 ps, +10.1 ps |

The slacks are the flow's worst over both corners, with wires estimated from placement and then from the global route (`make pnr-merger_small`, `make pnr-logger`). After clock tree synthesis the logger has 249 ps less setup slack than in the third attempt, on its larger die. Its worst path there has not been examined.

The front units `receive` and `matcher_small` passed clock tree synthesis and global routing (`make pnr-receive`, `make pnr-matcher_small`). Both were stopped after the first iteration of the detailed router, about an hour into detailed routing, with 4,027 and 5,323 violations left for the later iterations. Neither unit therefore has a routed net count, a final DRC count or a slack after routing. The slacks below are the flow's worst over both corners, with wires estimated from the global route.

| Unit | Instances after global routing | Setup slack after clock tree synthesis | Hold slack after clock tree synthesis | Hold repair | Setup slack after global routing | Hold slack after global routing |
| --- | --- | --- | --- | --- | --- | --- |
| `receive` | 13,918 | +419.8 ps | +1.0 ps | None needed | +400.5 ps | +1.6 ps |
| `matcher_small` | 20,944 | +538.1 ps | +5.2 ps | 2 buffers on 1 endpoint | +453.7 ps | +7.8 ps |

`tracker_small` and `bridge` have been synthesized but not laid out, because at most two layouts run at a time and no slot became free early enough for a run of more than 30,000 cells to finish.

## Gate-level simulation

`make gate-netlist` synthesizes `arn_firewall` with Yosys (`syn/gate.tcl`) and writes two netlists into `build/gate`. The sizes are those of the proof (8 regions, 8 tags, 8 fault slots, 8 read lines, 2 order-list sets of 2 ways with 2 overflow entries, write data buffers of 4, decision queues of 8), except that the receive buffers keep their full depth of 64 flits. The testbench's link starts with 64 credits and reports an error whenever `rx_ready` is low while it holds credits, so it cannot drive a port with shallower buffers. At a depth of 4 the RTL itself fails the test smoke with these errors, in a Verilator build of `dv/tb/tb.f` at these sizes that was run once by hand and that no make target repeats.

The netlist keeps `arn_port` as one module that the top instantiates four times. Everything below the port, and the shared units in the top, are flattened and mapped onto the ASAP7 RVT cells, with the register files as black boxes. Yosys elaborates each port as its own module, because `PortIndex` differs. `PortIndex` only selects the port's own identity from the region table's identity bus, so the script maps all four instances onto the module of port 0 and connects each with the identities rotated so that its own one is in the slot that port 0 reads. The four ports were compared once after elaboration, as sets of RTLIL lines with the numbers in Yosys's internal names masked, and they differ only in that select. This comparison is no equivalence proof, and it is not part of `make gate-netlist`.

| Part of the netlist | Standard cells | Flops | Register files |
| --- | --- | --- | --- |
| `arn_port`, each of four | 98,837 | 20,669 | 33 |
| `arn_firewall` outside the ports | 34,374 | 7,931 | 32 |
| Whole top | 429,722 | 90,607 | 164 |

`arn_firewall.v` holds the cells. `arn_firewall_sim.v` is the same netlist with each cell replaced by the function of its LIB entry, because Verilator cannot run the user-defined primitives of the platform's cell models. The names of nets inside the cells and the port are dropped there, and only the ports and the nets that the testbench samples keep theirs.

`make gate-xcheck` runs `dv/gate/arn_gate_xcheck_tb.sv` in Icarus Verilog on `arn_firewall.v` with the platform's RVT cell models, `empty.v` and the register file models of `dv/macros/`. Every flop and register file starts at X. The testbench holds reset for 4 cycles with every input idle and every downstream ready high, then checks in each of the next 200 cycles that none of the 43 control outputs is X or Z. These are every valid, ready and credit output of the four ports, `pready`, `pslverr` and `irq`.

`make gate-smoke` builds the top-level testbench on `arn_firewall_sim.v` with the register file models and runs the test smoke with seed 1 in Verilator, with random initial state. These things differ from the RTL build:

- The netlist takes no parameters, so the testbench passes its sizes on the command line (`-G`) and the parameter overrides of its `arn_firewall` instance are accepted without a match (`-Wno-PINNOTFOUND`).
- The logger and statistics models sample the violation records and statistics events at each port boundary through `dut.viol[p]` and `dut.stat_event`. Yosys keeps these nets in the top of the netlist under their escaped names (`\viol[0].valid`), and the testbench reads them there when `ARN_GATE_NETLIST` is defined.
- `dv/gate/arn_gate.vlt` keeps Verilator from inlining `arn_port`, so the port is compiled once.
- The build has no coverage, and its C++ is compiled without optimization (`-O0`).

The testbench's own checks are unchanged. The bound checker modules of `rtl/arn_checkers.f` have no module to bind to in the netlist and are left out.

Both targets pass (see Measured results). `make gate-smoke` answers all 300 requests of the test (280 OK, 20 FAULT), checks 291 AXI transfers and passes 5,590 checks with none failing. A Verilator build of the RTL with the register file models at the same sizes, except for the 32 overflow entries that the testbench cannot override, gave the same counts when run by hand. On a six-core machine shared with other jobs, with `JOBS=2`, the runs took these times:

| Run | Wall time | Peak memory |
| --- | --- | --- |
| `make gate-netlist` | 9 min 18 s | 1.7 GB |
| `make gate-xcheck` | 7 min 35 s | 4.1 GB |
| `make gate-smoke`, build | 21 min 42 s, of which about 10 min in Verilator's front end | 3.8 GB in Verilator, 7.1 GB for all processes of the build together |
| `make gate-smoke`, run | 18 s | 27 MB |

To show that `make gate-xcheck` can fail, its testbench was run once against a stand-in top whose `pslverr` stays X, and it reported all 200 cycles as failing. To show that `make gate-smoke` can fail, a deliberate test bug was applied once to a copy of `arn_firewall_sim.v`, inverting bit 0 of the response flit of port 0 at the top, and the same build was run on it. From cycle 83 on the testbench reported responses that differ from its model, reserved bits set and responses for no outstanding request. Run with the testbench's cycle watchdog at 4,000 cycles (`+max_cycles=4000`), the test failed with 908 of 4,555 checks failing. Before the port was kept as a module, the Verilator build of the flat netlist of 424,934 cells grew past 8 GB within 10 minutes, still in the front end, and was stopped.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Flit to AR or AW valid, lone permitted request in any slot | 10 cycles | 8 cycles | `make test` (top-level test `latency`) |
| Flit to AR or AW valid, third or fourth header behind denied ones | 10 cycles | 9 cycles | `make test` (top-level test `latency`) |
| Flit to response valid, fault with nothing pending on its stream | 14 cycles | 11 cycles | `make test` (top-level tests `latency`, `fault_bypass`, `fault_bypass_same_set`) |
| Flit to response valid, three faults in one flit on idle keys whose order-list set is full | 14 cycles | 11 to 12 cycles | `make test` (top-level test `full_set_fault_latency`) |
| Flit to response valid, fault on an idle key as the third or fourth header of its flit, behind two permitted or two denied headers on two other keys | 14 cycles (12 by the specification's stage budget) | 12 cycles at most over 40 faults | `make test` (top-level test `second_pair_fault_latency`) |
| The same with both headers ahead of the faults on one key | 14 cycles (12 by the specification's stage budget) | 12 cycles behind permitted headers, 13 cycles behind denied ones in 3 of 4 flits with faults in both slots 2 and 3. Listed as a known failure | `make test` (top-level test `second_pair_fault_chain`) |
| Throughput per port, 100,000 cycles, random mix with 20% violating, 400-cycle mean AXI latency with reordering, a commit every 5,000 cycles, 0.81 flits per cycle offered | 97% of offered load | 100% on every port | `make test` (top-level test `throughput`) |
| The same with every request of a port on one source and one ordered stream | 97% of offered load | 100% on every port | `make test` (top-level test `throughput_one_stream`) |
| The same with 64-byte writes only on one ordered stream | 97% of offered load | 100% on every port | `make test` (top-level test `throughput_one_stream_writes`) |
| The same with source and stream drawn across the whole key space | 97% of offered load | 100% on every port | `make test` (top-level test `throughput_key_space`) |
| The same conditions with 64-byte reads and writes, two of each in every header flit of four headers, responses taken in every cycle | 97% of offered load | 100% on ports 0 and 1 | `make test` (top-level test `intake_one_line`) |
| The same traffic with a flit offered in every cycle | 0.97 flits per cycle accepted | 1.000 flits per cycle on ports 2 and 3 | `make test` (top-level test `intake_one_line`) |
| 64-byte reads and writes drawn at random, four in every header flit, a flit offered in every cycle on every port for 20,000 cycles, responses taken in every cycle, the other throughput conditions | 0.98 flits per cycle by the specification | 0.978 to 0.981 flits per cycle through the receive buffer, counted by credit returns (0.979 to 0.981 by the specification's cycle count for the header flits drawn) | `make test` (top-level test `intake_random_mix`) |
| Faults behind a full write data buffer: WREADY low until the link is held off and for 400 cycles more, with 115 denied, malformed and permitted headers queued behind 72 write data flits, then high | Responses after the first W beat, each fault on an idle key within the stage budget from the latest cycle in which the intake rules let its header flit leave the head of the receive buffer | No flit taken and nothing answered while WREADY was low. Every response after the first W beat. 86 faults and poisons on idle keys valid 18 to 118 cycles after it, at least 2 cycles inside the bound | `make test` (top-level test `wdb_full_faults`) |
| The throughput mix with four headers in every header flit | 97% of offered load | 100% on every port, with 4.2 data flits per header flit | `make test` (top-level test `throughput_full_flits`) |
| Key space at scale, 30,000 cycles of the throughput mix with four headers per header flit over all source and stream pairs, fabric latency 1,400 to 2,200 cycles | no target | 1,108 to 1,113 requests in flight at most per port, 1,000 or more in 85% to 92% of cycles, up to 15 live keys in one order-list set, 30 to 32 of the 32 overflow entries in use at the peak by the specification's allocation rule, 91% to 95% of offered load (tags and read lines run out at this latency) | `make test` (top-level test `key_space_scale`) |
| Commit to the first decision under the new table, header flits with two reads in every cycle or four in every second cycle | 8 cycles | 3 cycles, taken from the stage budget. The first ARVALID under the new table follows the COMMIT access by 7 cycles | `make test` (top-level test `commit_latency`) |
| COMMIT_DONE behind the last response header of the old table, 1,024 reads in flight at the commit | after the last response | 2 cycles | `make test` (top-level test `commit_inflight`) |
| Violation flood, 100,000 cycles: port 0 violates on every request while ports 1 to 3 run the throughput mix | 97% of offered load on ports 1 to 3, no entry lost before the log fills | Ports 1 to 3 at 100%. All 2,048 entries logged in order with the model's fields, every later record counted in its reason's drop counter. The same holds with all four ports flooding at up to eight records per cycle. Port 0, offered a flit in every cycle, takes 0.809 flits per cycle and gives 1.797 violation records per cycle, bound by its two header checks per cycle and, for header flits with two or more data flits, by one flit per cycle | `make test` (top-level test `log_flood`) |
| Intake of header flits with four 64-byte headers, two of them writes, and their data flits offered in every cycle, behind the unpacker or a consumer that checks headers as it does | one flit per cycle by the specification's intake limits | 1.000 flits per cycle, every header flit at the cycle the limits give | `make unit-hdr_unpack` (phase `intake_rate_4h_2w`), `make unit-flit_rx` (phase `unpacker_rate_4h_2w`) |
| Range matcher alone, 128 regions, worst setup slack after synthesis and buffering at the slow corner, 480 MHz | 300 ps or more (wire allowance) | +966.3 ps, no failing endpoint (+1,047.3 ps as synthesized), 132,101 cells, 2,046 flops, 14,800 um2. Before the groups were resolved from a registered pairwise order, +182.5 ps | `make synth-range_matcher` |
| Shared units (registers, region table, logger, statistics), worst setup slack after synthesis and buffering at the slow corner, 480 MHz | 300 ps or more (wire allowance) | +845.3 ps | `make synth-shared` |
| Response merger of one port, worst setup slack after synthesis and buffering at the slow corner, 480 MHz | +300 ps or more, or 0 ps or more after global placement of the merger with estimated wires | +441.1 ps, no failing endpoint (-6,681.3 ps as synthesized), 225,128 cells, 21,153 flops, 250 register files, 96,735 um2. Before the order-list lane was looked up in the read cycle and the slot state's head and successor bits were registered it had +195.6 ps, and before the pick budget was registered +44.8 ps | `make synth-merger` |
| One port, worst setup slack after synthesis and buffering at the slow corner, 480 MHz | +300 ps or more, or 0 ps or more after global placement of the port with estimated wires | +310.6 ps, no failing endpoint (-6,685.9 ps as synthesized), 649,005 cells, 67,748 flops, 289 register files, 158,649 um2, on the RTL before the range matcher's group order change. Before the merger's head bits were written a cycle after the order-list lookup, +240.1 ps, before its pick budget was registered, +39.3 ps, and before the pick was first restructured, -567.8 ps with 1,275 failing endpoints, every one in that pick | `make synth-port` |
| Block, four ports and the shared units, added from the unit runs above | no target | 2,770,359 cells, 310,604 flops, 1,188 register files, 671,663 um2 | `make synth` |
| Line coverage of the shipped RTL, unit and top-level runs together | 90% | 99.1% (2,054 of 2,072 lines) | `make coverage` |
| Branch coverage of the shipped RTL, unit and top-level runs together | 90% | 97.1% (641 of 660 branches) | `make coverage` |
| Cover points of the test plan | every bin hit or listed with its reason | 211 of 212 bins hit, 1 listed | `make coverage` |
| Top-level tests smoke, random and latency with `ARN_ASAP7_MACROS` defined, on the register file models | every run passes | 3 of 3 passed, with the same latency as the default build | `make top-macros` |
| Control outputs of the top known after reset, ASAP7 netlist at the proof size with full receive buffers started from X in Icarus Verilog | every cycle after reset | 43 outputs known in each of 200 cycles after 4 cycles of reset | `make gate-xcheck` |
| Top-level test smoke, seed 1, on the same netlist (429,722 standard cells, 90,607 of them flops, and 164 register files) with the cells' LIB functions in Verilator | the run passes | Passed, 5,590 checks, 300 of 300 requests answered (280 OK, 20 FAULT), 291 AXI transfers checked. Build 21 min 42 s with a peak of 3.8 GB in Verilator and 7.1 GB for the whole build, run 18 s | `make gate-smoke` |

### Synthesis per unit

Each column is one run of the make target in its header, timed at the slow corner after pre-placement buffering as described under Synthesis.

| Figure | `make synth-range_matcher` | `make synth-shared` | `make synth-merger` | `make synth-port` |
| --- | --- | --- | --- | --- |
| Worst setup slack after buffering | +966.3 ps | +845.3 ps | +441.1 ps | +310.6 ps |
| Worst setup slack as synthesized | +1,047.3 ps | +857.6 ps | -6,681.3 ps | -6,685.9 ps |
| Failing endpoints after buffering | 0 | 0 | 0 | 0 |
| Cells | 132,101 | 174,339 | 225,128 | 649,005 |
| Flops | 2,046 | 39,612 | 21,153 | 67,748 |
| Register files | 0 | 32 | 250 | 289 |
| Area | 14,800 um2 | 37,069 um2 | 96,735 um2 | 158,649 um2 |

The ten worst endpoints after buffering are these:

| Unit | Slack | Endpoint |
| --- | --- | --- |
| Range matcher | +966.4 ps | `range_matcher.first_grant[57]$_DFF_P_/D` |
| Range matcher | +970.4 ps | `range_matcher.first_hit[57]$_DFF_P_/D` |
| Range matcher | +974.2 ps | `range_matcher.first_hit[198]$_DFF_P_/D` |
| Range matcher | +974.2 ps | `range_matcher.first_hit[143]$_DFF_P_/D` |
| Range matcher | +974.3 ps | `range_matcher.first_hit[164]$_DFF_P_/D` |
| Range matcher | +976.9 ps | `range_matcher.first_grant[122]$_DFF_P_/D` |
| Range matcher | +977.8 ps | `range_matcher.first_hit[1]$_DFF_P_/D` |
| Range matcher | +978.7 ps | `range_matcher.first_hit[174]$_DFF_P_/D` |
| Range matcher | +981.7 ps | `range_matcher.first_hit[128]$_DFF_P_/D` |
| Range matcher | +982.3 ps | `range_matcher.first_hit[237]$_DFF_P_/D` |
| Shared units | +845.3 ps | `pslverr` |
| Shared units | +909.5 ps | `viol_logger/write_ptr[6]$_SDFF_PP0_/D` |
| Shared units | +911.6 ps | `region_table/shadow_region[1054]$_SDFFE_PN0P_/D` |
| Shared units | +911.6 ps | `region_table/shadow_region[1078]$_SDFFE_PN0P_/D` |
| Shared units | +911.6 ps | `region_table/shadow_region[11182]$_SDFFE_PN0P_/D` |
| Shared units | +911.6 ps | `region_table/shadow_region[11926]$_SDFFE_PN0P_/D` |
| Shared units | +911.6 ps | `region_table/shadow_region[12174]$_SDFFE_PN0P_/D` |
| Shared units | +911.6 ps | `region_table/shadow_region[12794]$_SDFFE_PN0P_/D` |
| Shared units | +911.6 ps | `region_table/shadow_region[13042]$_SDFFE_PN0P_/D` |
| Shared units | +911.6 ps | `region_table/shadow_region[13254]$_SDFFE_PN0P_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][1]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][2]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][3]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][4]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][5]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][6]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][7]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][8]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[1].event_lane.stage.entry[2][9]$_DFFE_PP_/D` |
| Response merger | +441.1 ps | `rsp_merger/g_queue[2].event_queue.g_lane[0].event_lane.stage.entry[2][1]$_DFFE_PP_/D` |
| Port | +310.6 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[0].g_copy[0].copy/g_macro.g_row[1].g_column[0].g_deep.macro/wen_in` |
| Port | +310.6 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[0].g_copy[0].copy/g_macro.g_row[1].g_column[1].g_deep.macro/wen_in` |
| Port | +310.6 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[0].g_copy[0].copy/g_macro.g_row[2].g_column[0].g_deep.macro/wen_in` |
| Port | +310.6 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[0].g_copy[0].copy/g_macro.g_row[2].g_column[1].g_deep.macro/wen_in` |
| Port | +310.6 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[0].g_copy[1].copy/g_macro.g_row[1].g_column[0].g_deep.macro/wen_in` |
| Port | +310.6 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[0].g_copy[1].copy/g_macro.g_row[1].g_column[1].g_deep.macro/wen_in` |
| Port | +310.6 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[0].g_copy[1].copy/g_macro.g_row[2].g_column[0].g_deep.macro/wen_in` |
| Port | +310.6 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[0].g_copy[1].copy/g_macro.g_row[2].g_column[1].g_deep.macro/wen_in` |
| Port | +310.9 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[1].g_copy[0].copy/g_macro.g_row[0].g_column[0].g_deep.macro/waddr_in[0]` |
| Port | +310.9 ps | `port_inst.rsp_merger/context_ram/g_parity.g_bank[1].g_copy[0].copy/g_macro.g_row[0].g_column[0].g_deep.macro/waddr_in[1]` |


## Known issues

Each line is a feature not built, a target not yet measured, or a weakness found so far.

- The merger meets the wire allowance of +300 ps after synthesis and pre-placement buffering with +441.1 ps (`make synth-merger`). The port meets it with +310.6 ps (`make synth-port`), in a run on the RTL with the change below but before the range matcher's group order change, and its worst endpoints are the write enable and write address pins of the context RAM's register files. The port had +240.1 ps before the change. No timing here includes wires, and global placement with estimated wires has not been run for either. Before the change, the worst paths of both ended at the head bits of the slot state (`tag_head`) and ran through the order-list decision, in the merger from the lookup stage (`context_write`) with +195.6 ps, and in the port from the held read address of an order-list way's `arn_merger_lane_ram`. The change looks up the lane of each order-list way in the read cycle, registers the lane table writes of `arn_merger_lane_ram`, and writes the head and successor bits of the slot state one cycle after the lookup. In the merger the worst paths now run from the held read address of the next-pointer RAM through its lane lookup and the done check of the successor into the successor event queue. In the run before the change, Yosys had merged the four registered copies of the pick budget (one per successor pattern) into one set of four flops. A keep attribute now holds them apart, and the netlist of the run above has all 16. Before the pick budget was registered, the port's worst path had +39.3 ps and the merger's +44.8 ps, from the response queue count through the budget and the pick to the context RAM read ports.
- All four synthesized units meet the 300 ps wire allowance after buffering, the port and the shared units in runs on earlier RTL as said below. The range matcher had +182.5 ps (+316.2 ps as synthesized), with its worst path from the `priority_stage1` input through the serial priority compare of a group of 16 into `second_group`, and its compare stage at +190.7 ps through the increment of the start page for the straddle test. One change was made and synthesized: each group is resolved from a pairwise order that the region table registers, the winning group from pairwise level compares, and the straddle test needs no increment. It gives +966.3 ps (+1,047.3 ps as synthesized), and the 200 worst endpoints are all compare-stage registers (`first_hit`, `first_grant`, `first_covered`, `first_carry`), the worst from a request start page bit through the page compare into `first_grant`. The region table changed with it (the group order replaces the second priority copy), and `make synth-port` and `make synth-shared` have not been run since, so their figures above are from the RTL before. A run of `make synth-port` on the current RTL was stopped before it wrote a netlist, to free the machine for other runs.
- With `ARN_ASAP7_MACROS` defined, every array above 4,096 bits maps onto `fakeregfile_128x64` and `fakeregfile_64x64`. The ASAP7 LIB does not say what a register file returns when the word being read is written in the same cycle. The models in `dv/macros/` return the old word, keep their read data while `ren_in` is low, and count such cycles. In the runs of `make top-macros` they occur in the packed arrays (slot successor, event queues, read-line sets, order-list keys and tails), where the write changes another entry of the word, so a real register file must keep the unwritten bits of a word stable under a masked write. In the order-list copies the write can also hit the entry being read, and the merger then uses the write laid over the row instead of the value read. They also occur in the log banks, where the logger reads the entry again in the next cycle before it counts it, so the value returned in the collision cycle is never used.
- The Verilog models that the platform ships for the register files have other ports than their LEF and LIB (one address, `ce_in`, `rd_out`), so the testbench uses its own models in `dv/macros/`.
- A port needs 289 register files and the block 1,188, of which the read data buffer and the slot context take 192 per port. No full-size layout has been run, and these two structures are the most likely to exceed what a full-size layout can place and route.
- The order-list keys and tails of each port take 32 register files, because each of the 8 ways is held in four copies (two write lanes by two read lanes) with a 2,048-bit table of the lane that last wrote each way. The valid bits, set marks and overflow table stay in flops (5,312 bits). A pair that waits for an order-list entry looks up only every second cycle, because its sets are read again before each lookup, so a stall lasts up to one cycle longer.
- When the set of a key and all 32 overflow entries of the order-list table hold other live keys, which needs at least 40 live ordered keys with nine or more in one set, a permitted request of a further key stops the port from taking decisions until an entry frees. Faults on idle keys of such a set are answered without a list, one at a time three or four cycles apart, so a third queued fault can take more than 14 cycles.
- The top-level test `throughput_key_space` reaches at most 242 requests in flight and at most 9 active keys in one set at the 400-cycle latency. The overflow table at the port's sized load is exercised by `key_space_scale` (1,000 or more requests in flight, 30,000 cycles rather than 100,000 to save test time), and beside it by `set_conflict_isolation`, `full_set_fault_latency` and the merger unit testbench.
- When WREADY stays low and the 64-entry write data buffer is full, the data flit at the head of the receive buffer holds back every flit behind it, so the FAULT or POISON of a later denied or malformed header waits for W. The specification lists this stop condition with its progress argument. The top-level test `wdb_full_faults` holds WREADY low on port 0 until the link is held off, releases it, and checks that every response of the headers behind the full buffer comes after the first W beat and each fault on an idle key within its stage budget from the cycle its header flit can leave the receive buffer. It runs on one port with WREADY low and then high in every cycle.
- When WREADY toggles while the write data buffer is full and header flits with permitted writes, denied and malformed headers wait behind it, faults on idle keys are valid later than their stage budget from the cycle their header flit leaves the receive buffer. The top-level tests `wdb_full_toggle_pattern` (WREADY high in 5 of 12 cycles) and `wdb_full_toggle_random` (35%) find 23 and 27 such faults, up to 17 and 50 cycles past that bound. Counted from the credit return of the flit behind, which shows that the header flit had already left the receive buffer, the worst fault took 40 and 62 cycles, less the response flits that left meanwhile, against 10 or 11 by the stage budget. No tag, read line, fault slot or order-list entry runs out in these tests, so the decision queue credits should not run out either. Only the ports were observed. Both tests are listed in `dv/known_failures.txt`. Their responses, W data and order agree with the reference model.
- AW waits for the write's own data, so a permitted write whose data flits follow those of other headers in its header flit is presented no earlier than the cycle after its last data flit. Behind three three-line writes that is later than 10 cycles after the header flit. The latency target is measured on lone requests and on reads behind denied one-line writes (`latency`), never on such a write.
- A fault on an idle key as the third or fourth header of a flit is valid 13 cycles after its flit, not by cycle 12 as the stage budget gives, when the first two headers are denied on one key and slots 2 and 3 both hold faults. It stays within the 14-cycle target. In cycle 9 the second denied header, as successor of the first, meets both faults of the second pair, and the merger picks at most two slots per cycle (Ordering and pick rate). That would explain the extra cycle, but only the ports were observed. The top-level test `second_pair_fault_chain` shows it and is listed in `dv/known_failures.txt`. Behind two headers on two keys, `second_pair_fault_latency` measures 12 cycles. The intake rate of header flits whose slots are reads or writes at random is measured by `intake_random_mix` over 20,000 cycles, not 100,000. The top-level test `commit_latency` checks that a commit switches tables at one point in each port's request order. The `hdr_unpack` and `flit_rx` unit testbenches measure the intake rate of fixed mixes.
- The drop counters saturate at 2^32 - 1, which the top level never reaches, because it needs 2^29 cycles of eight drops. The `viol_logger` unit testbench runs a second logger with 5-bit drop counters (parameter `DropCountW` of `arn_viol_logger`) beside the full-width one, checks both against its model in every cycle, and fails unless the narrow counters saturate and are held at their maximum.
- A decision that waits for an order-list entry cannot be seen at the ports. In `key_space_scale` the testbench allocates entries by the specification's rule, which fills the overflow table and finds it full for up to 5 new keys per port, and sorts the cycles in which the link has no credit by the resource that its model sees within 24 of its end. Every such cycle (about 2,200 to 2,600 per port) falls where tags or read lines are that close to running out, and none where all of them and the overflow table are free. The model's tag and line counts start at the first AR or AW and end at the response header, so they lag the port's own by a few cycles.
- Statistics wrap at 32 bits. The top level is never run to the wrap, which the `stats` unit testbench checks with 6-bit counters.
- The SymbiYosys proofs of `make formal` are bounded at depths of 10 to 15 cycles and close none of their properties by induction. Within those depths they see only the first requests to reach AXI and the first response flits, with addresses in 16 pages, sources 0 to 15, header slots 0 and 1 and at most six requests per trace (see Formal proofs). In the runs made here one step beyond these depths took minutes (ABC `bmc3` on the order proof, bitwuzla and yices on the deny proof), on a shared and heavily loaded machine.
- The response progress bound of the specification (Flow control and freedom from deadlock) is checked only by the formal response proof, within its depth, and not for well-formed denied requests. It has no concurrent assertion in simulation. Exact agreement of the decision with the access rule is checked formally only by the deny proof, through AR and AW, and in simulation by the top-level reference model.
- Yosys with `read_slang` turns a variable that is never driven into an independent free value at each place it is read, so an `anyseq` or `anyconst` attribute does not give one shared value. The formal harnesses therefore take every free choice from top-level inputs and pick the tracked request with a register that holds its own unset initial value.
- The top-level test of tracker collisions times the RLAST and B pair from the specification's stage budget, so it cannot see that the two headers were being decided in exactly that cycle. The tracker unit testbench forces the case directly.
- The top-level reference model matches AR and AW transfers to requests in decision order by address, length, cache, QoS and AWATOP. Identical requests around a commit are told apart only when one of them is answered, because the specification does not say which tag a request takes. Until then the W beats of such a request are kept, so a wrong beat is reported at the answer rather than at the beat. The test plan (Matching AXI transfers to requests) gives the rule, and `commit_twins` runs it in both directions.
- The Murphi models (`make model`) do not model the overflow table. With one set it acts as more ways, which the models already allow. The pipeline model writes COMMIT only while exactly one header is in flight, to stay within five minutes, so no older-epoch counter exceeds one there, and the two-cycle wait of the region table before it sets COMMIT_DONE is modelled by neither model.
- Mutants M03 and M40 apply the same fault to the same line of `arn_regs.sv` (the reset test of its register process), so the table holds 39 distinct faults in 40 rows. Both rows stay, because the table rules remove a row only when it does not build or its line is gone.
- Mutant M47 (reset value of the matcher's decision valid set to one) gives a decision in the cycle after reset ends that no request made. The `range_matcher` unit testbench's own checks miss it, and it is caught only by the assertion of `arn_range_matcher_checker` that every decision follows a request on its lane three cycles earlier.
- Mutant M43 (one more read-line index copied into the allocation record) survives and is waived in `dv/mutants/waivers.tsv`, because the response flit packer reads only as many line entries as the data count. It is the only waiver, and the mutant rules allow two.
- Verilator 5.052 never counts an `if` or `case` arm that returns from a function, so `make coverage` shows these arms as missed: `atomic_op` in `arn_axi_bridge`, `ident_word` in `arn_region_table`, `lines_needed` in `arn_req_tracker` and `final_reason` in `arn_tracker_tag_state`, and `candidate_first` in `arn_rsp_merger`, which is called with constant arguments only and so may be evaluated before the run (18 lines and 17 branches in the run of `.ci/run` on the current RTL). They are not excluded and count against the figures. The counters of the function bodies and of the arms not taken show that the `if` arms run, and every permitted atomic opcode reaches `atomic_op` (cover point `cg_opcode`).
- In `arn_range_matcher` the implicit `else` of the region index check in the group resolve is never taken, because 128 and 8 regions are multiples of the group size. It counts as a missed branch.
- In `arn_merger_lane_ram` the implicit `else` of the read enable test in the lookup beside the read is never taken, because the order-list ways that use that lookup read in every cycle. It counts as a missed branch.
- The flop model of `arn_ram_sp` is elaborated by no test, because the design instantiates no single-port RAM and the `ram_macro` unit testbench builds the wrapper only with `ARN_ASAP7_MACROS` defined. Its lines are excluded in `dv/coverage/exclusions.txt`.
- A simulator built with coverage draws other random stimulus for the same seed than one built with `COVERAGE=0` (the top-level test `smoke` at seed 1 answers a different share of its requests with OK and with FAULT in the two builds), so a run is reproduced only with the same setting. `make mutants` builds without coverage.
- RREADY and BREADY are always high, so the R and B bins of the stall cover point count a due response that the AXI memory model held back, not backpressure from the block. The order-list bins come from the testbench's own allocation per the specification, not from the RTL.
- The boundary registers of `arn_port` and the connections in `arn_firewall` are in no layout run. The write data, issue and allocation handshakes between the receiver, the bridge, the tracker and the merger cross a unit boundary without a register, so each is timed in two parts against the boundary delays and never end to end.
- No layout run has routed to the end. In the first attempt `merger_small` and `logger` failed hold at clock tree synthesis on their input paths (-171.0 ps and -182.8 ps after the flow's buffer limit). With a minimum input delay of 20% of the period both pass clock tree synthesis (+488.3/+23.3 ps and +320.9/0.0 ps in the third attempt) and then failed global routing on congestion in the 4 um channels between register files (`merger_small` a total overflow of 8 after 30 iterations, `logger` 3,588 after 10 iterations when it was stopped). The fourth attempt widens those channels (a 5 um halo, with a `CORE_UTILIZATION` of 30 for `merger_small` and 25 for `logger`). Both units passed global routing with +385.8/+28.5 ps and +120.5/+10.1 ps and were stopped in the first iteration of detailed routing. `table_small` has never been laid out.
- `receive` and `matcher_small` have not finished a layout run. Both passed global routing with positive setup and hold slack and were stopped after the first iteration of detailed routing. `tracker_small` (37,124 cells) and `bridge` (32,152 cells) have never been placed or routed. The bridge has 4,822 pins, which would fill about 81% of the pin positions on its die edge at 40% utilization. That figure is estimated from the positions the pin placer found for `receive` and `matcher_small`, not from a run of the bridge.
- The hold checks at the unit boundary of `make pnr` are not a bound for the block. After clock tree synthesis the clock reaches the registers and register files of `merger_small` 154.9 to 240.4 ps after the edge at the BC corner, and those of `logger` 238.8 to 427.0 ps, with estimated wires. A neighbouring unit with such a tree can launch from about 200 ps (`merger_small`) or 290 ps (`logger`) after the edge (the earliest clock arrival plus the 48 ps clock-to-output of a register), earlier than the 416.6 ps minimum input delay. It also captures up to 240.4 ps or 427.0 ps after the edge, which the minimum output delay of zero does not model. The worst input hold slack at that stage was +161.8 ps (`merger_small`) and +128.3 ps (`logger`). The figures were read from the clock tree database of `make pnr-merger_small` and `make pnr-logger` with the flow's `open_cts` target and `report_clock_latency`. No layout has been run with boundary delays taken from the measured latencies.
- The range matcher's priority resolution over 128 regions has been timed only after synthesis (`make synth-range_matcher`), never placed.
- `make gate-smoke` runs only the test smoke, with one seed, and only in two-state Verilator with random initial state, so it sees no X. Reset from X is checked by `make gate-xcheck` alone. Its build takes about 22 minutes and 7 GB, so it stays outside CI.
- The gate-level netlist runs all four ports on the module of port 0, with the identity bus rotated at each instance. That the ports differ only in this select rests on a one-time comparison of their elaborated RTLIL with internal names masked, not on an equivalence proof.
- The top-level testbench works only with receive buffers of the full depth of 64 flits, because its link holds that many credits and treats `rx_ready` low with credits left as an error. It cannot run the top at the proof size of `make formal`, and the gate-level netlist therefore keeps full-depth receive buffers.
- OpenSTA warns that the XOR and XNOR cells of the platform's fast (BC) library have timing arcs that its slow library lacks (STA-1111). Their effect on the BC hold figures of `make pnr` has not been checked.
