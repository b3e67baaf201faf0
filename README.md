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

The interface, register map and timing are specified in the Arnsberg-FW interface specification, and the findings of the design review, with the test that covers each, in the Arnsberg-FW design review. Both are in the doc folder. Software sees the block through the register header `sw/arn_firewall_regs.h`.

## Features

- Four ports behind flat top-level ports, each with a 64-flit receive buffer and credit return, framing by data count, and rejection of malformed headers (OPCODE, LENGTH, ALIGN, DCOUNT) without stalling the link.
- Two header lookups per cycle per port against 128 regions (4 KiB pages over a 52-bit address, 8-bit priority, source range, partition, read, write and atomic permissions, enable), after a source and partition check of the port's own identity. Highest priority wins, the lower index on a tie, and a request that crosses a page is permitted only when the winning region covers all of it.
- A shadow bank written through APB4 and committed in one cycle, with a 2-bit epoch, per-epoch request counts on every port, COMMIT_DONE once every older epoch has drained, and a refused COMMIT when the next epoch is still in use.
- 1,024 tags per port, AXI ID equal to the tag, reads and writes split into two bursts at a 4 KiB boundary, and every AXI5 atomic (AtomicStore and AtomicLoad with all eight operations, AtomicSwap, AtomicCompare). AW waits until the write's data is inside the block, W never waits for AW.
- Responses in request order per exact source and stream, one response per cycle on one stream, POISON with zeroed data for denied reads, FAULT for denied writes, atomics and malformed headers, FABRIC_ERROR for SLVERR and DECERR, up to four response headers per flit. Order lists live in 256 sets of 8 ways with a 32-entry overflow table beside them, so a set conflict has no effect below 40 live ordered keys.
- A violation logger shared by the four ports that takes up to eight records per cycle without backpressure into eight banks of 256 entries, with the oldest entry readable and popped through registers, first-error capture, exact saturating drop counters per reason, and THRESHOLD, TIMER and DROP interrupts with coalescing.
- Six 32-bit wrapping statistics counters per port, STATS_CLEAR, and one register decoder for the whole map with a level interrupt output.

## Building and testing

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, eqy and a C compiler. The test command is:

```
make lint test elab mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and on the proof-size build (8 regions, 8 tags), and a C compile of the register header. Waivers and their reasons are in `rtl/lint_waivers.vlt`. |
| `make test` | Every unit testbench under `dv/unit/` and every top-level test listed in `dv/tb/tests.txt`, with assertions on and random initial state. Top-level tests run several at a time, and each reports its wall time. |
| `make elab` | Yosys reads the whole design and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make mutants` | Applies each one-line fault of `dv/mutants/mutants.tsv` to a copy and runs the test named for it (a unit testbench, or a top-level test on its first seed). A fault must be caught, proved equivalent by eqy (`dv/mutants/equivalent.tsv`) or waived with a reason (`dv/mutants/waivers.tsv`, at most two). |
| `make synth` | Synthesizes the port, the shared units and the range matcher one at a time at full size with the OpenROAD flow on ASAP7, with `ARN_ASAP7_MACROS` defined, and reports slow-corner setup timing in OpenROAD before and after buffering (not run in CI). `make synth-port`, `make synth-shared` and `make synth-range_matcher` run one unit, `make synth-matcher` is kept as a name for the last one, and `make synth-merger` runs the response merger alone. |
| `make top-macros` | Builds the top-level testbench with `ARN_ASAP7_MACROS` defined and the register file models of `dv/macros/`, then runs the tests smoke (seed 1), random (seed 4) and latency (seed 20) on it (not run in CI, because the build takes several minutes). |
| `make model` | The Murphi models of response ordering and commit under `dv/model/` (needs the `rumur` package, not run in CI). |

## Synthesis

The whole block is too large to synthesize in one run on a machine with 24 GB, because the two matcher lanes of one port alone are 123,113 cells. `make synth` therefore synthesizes units alone at full size, from one flow configuration (`syn/config.mk`) and one constraint file (`syn/constraint.sdc`) selected by `SYN_UNIT`:

| Unit | Top module | What it contains |
| --- | --- | --- |
| `port` | `arn_port_syn` | One `arn_port` with flat ports, and the active region table as inputs |
| `shared` | `arn_shared_syn` | The registers, the region table, the violation logger and the statistics counters |
| `range_matcher` | `arn_range_matcher_syn` | The two matcher lanes of one port |
| `rsp_merger` | `arn_rsp_merger_syn` | The response merger of one port (`make synth-merger`) |

The block figures are four times the port plus the shared units. The port, merger and shared units are synthesized with their hierarchy kept, so `synth_stat.txt` in the unit's report folder under `build/syn/reports` gives cells and area for each module. The flow log, the netlist and the timing reports (`paths.txt` and `endpoints.txt` under `build/syn/sta/<unit>`) stay in the build folder.

Timing is reported twice, on the netlist as it leaves synthesis and after OpenROAD's `repair_design -pre_placement` has buffered its high-fanout nets, without placement or wire load (`syn/sta.tcl`). ABC buffers only inside each kept module, so a register that drives several modules reaches timing with hundreds of loads on one wire, and the first figure is then set by that slew alone. The buffered figure is the one compared with the target. Neither includes wires.

Every input and output is constrained at 20% of the 2,083 ps period. The reset input is excluded from timing until placement buffers its net. Every array above 4,096 bits maps onto register files, so every unit runs with the flow's default `SYNTH_MEMORY_MAX_BITS` of 4,096. The port, merger and shared units are mapped with ABC's area script (`ABC_AREA`), which usually leaves less slack than the speed script that the range matcher uses.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Flit to AR or AW valid, lone permitted request in any slot | 10 cycles | 8 cycles | `make test` (top-level test `latency`) |
| Flit to AR or AW valid, third or fourth header behind denied ones | 10 cycles | 9 cycles | `make test` (top-level test `latency`) |
| Flit to response valid, fault with nothing pending on its stream | 14 cycles | 11 cycles | `make test` (top-level tests `latency`, `fault_bypass`, `fault_bypass_same_set`) |
| Flit to response valid, three faults in one flit on idle keys whose order-list set is full | 14 cycles | 11 to 12 cycles | `make test` (top-level test `full_set_fault_latency`) |
| Throughput per port, 100,000 cycles, random mix with 20% violating, 400-cycle mean AXI latency with reordering, a commit every 5,000 cycles, 0.81 flits per cycle offered | 97% of offered load | 100% on every port | `make test` (top-level test `throughput`) |
| The same with every request of a port on one source and one ordered stream | 97% of offered load | 100% on every port | `make test` (top-level test `throughput_one_stream`) |
| The same with 64-byte writes only on one ordered stream | 97% of offered load | 100% on every port | `make test` (top-level test `throughput_one_stream_writes`) |
| The same with source and stream drawn across the whole key space | 97% of offered load | 100% on every port | `make test` (top-level test `throughput_key_space`) |
| Violation flood, 100,000 cycles: port 0 violates on every request while ports 1 to 3 run the throughput mix | 97% of offered load on ports 1 to 3, no entry lost before the log fills | Ports 1 to 3 at 100%. All 2,048 entries logged in order with the model's fields, every later record counted in its reason's drop counter. The same holds with all four ports flooding at up to eight records per cycle | `make test` (top-level test `log_flood`) |
| Range matcher alone, 128 regions, worst setup slack after synthesis at the slow corner, 480 MHz (timed before the buffering step was added) | 0 ps or more | +316 ps, 123,113 cells | `make synth-matcher` |
| Shared units (registers, region table, logger, statistics), worst setup slack after synthesis and buffering at the slow corner, 480 MHz | 0 ps or more | +845.3 ps (+857.6 ps as synthesized), 174,339 cells, 39,612 flops, 32 register files, 37,069 um2 | `make synth-shared` |
| Response merger of one port, worst setup slack after synthesis and buffering at the slow corner, 480 MHz | +300 ps or more, or 0 ps or more after global placement of the merger with estimated wires | +248.9 ps, no failing endpoint (-6,671 ps as synthesized), 223,743 cells, 20,921 flops, 250 register files, 96,400 um2. Below target. Before the budget was registered and the pick flattened, +44.8 ps | `make synth-merger` |
| One port, worst setup slack after synthesis and buffering at the slow corner, 480 MHz | +300 ps or more, or 0 ps or more after global placement of the port with estimated wires | Not rerun since the merger's budget was registered and its pick flattened. Before that, +39.3 ps, no failing endpoint (-6,671 ps as synthesized), 646,469 cells, 67,181 flops, 289 register files, 158,198 um2. The run before the merger's pick was first restructured had -567.8 ps and 1,275 failing endpoints, every one in that pick | `make synth-port` |
| Block, four ports and the shared units, added from the unit runs above | no target | 2,760,215 cells, 308,336 flops, 1,188 register files, 669,860 um2 | `make synth` |
| Top-level tests smoke, random and latency with `ARN_ASAP7_MACROS` defined, on the register file models | every run passes | 3 of 3 passed, with the same latency as the default build | `make top-macros` |

## Known issues

Each line is a feature not built, a target not yet measured, or a weakness found so far.

- The merger misses the wire allowance of +300 ps after synthesis and pre-placement buffering, with +248.9 ps, and the port has not been synthesized since the merger changed. No timing here includes wires, and global placement with estimated wires has not been run for either. The 200 worst endpoints of the merger (+248.9 to +264.6 ps) are the head and successor bits of the slot state, written from the allocation lookup through the order-list decision. The pick no longer appears among them. Before the pick budget was registered, the port's worst path had +39.3 ps and the merger's +44.8 ps, from the response queue count through the budget and the pick to the context RAM read ports. A first registered budget, computed from the room after the cycle's pushes, pops and picks, had -365.6 ps, because the serial pick itself was the long part: its worst paths ran from the head stage count of the successor event queue through about 70 cells of the pick into the context RAM read enable. The budget flop is written once per successor pattern, but whether synthesis kept the copies apart was not checked. `make pnr` and the gate-level check of the netlist are not set up.
- With `ARN_ASAP7_MACROS` defined, every array above 4,096 bits maps onto `fakeregfile_128x64` and `fakeregfile_64x64`. The ASAP7 LIB does not say what a register file returns when the word being read is written in the same cycle. The models in `dv/macros/` return the old word, keep their read data while `ren_in` is low, and count such cycles. In the runs of `make top-macros` they occur in the packed arrays (slot successor, event queues, read-line sets, order-list keys and tails), where the write changes another entry of the word, so a real register file must keep the unwritten bits of a word stable under a masked write. In the order-list copies the write can also hit the entry being read, and the merger then uses the write laid over the row instead of the value read. They also occur in the log banks, where the logger reads the entry again in the next cycle before it counts it, so the value returned in the collision cycle is never used.
- The Verilog models that the platform ships for the register files have other ports than their LEF and LIB (one address, `ce_in`, `rd_out`), so the testbench uses its own models in `dv/macros/`.
- A port needs 289 register files and the block 1,188, of which the read data buffer and the slot context take 192 per port. No layout has been run, and these two structures are the most likely to exceed what a full-size layout can place and route.
- The order-list keys and tails of each port take 32 register files, because each of the 8 ways is held in four copies (two write lanes by two read lanes) with a 2,048-bit table of the lane that last wrote each way. The valid bits, set marks and overflow table stay in flops (5,312 bits). A pair that waits for an order-list entry looks up only every second cycle, because its sets are read again before each lookup, so a stall lasts up to one cycle longer.
- `arn_merger_order_ram` builds its two-write, two-read memory from write-lane banks, read copies and a table of the last writing lane, the same structure that `arn_merger_slot_ram` has for the next-pointer RAM. The order RAM could be eight instances of the slot RAM, one per way, and is kept separate for now.
- When the set of a key and all 32 overflow entries of the order-list table hold other live keys, which needs at least 40 live ordered keys with nine or more in one set, a permitted request of a further key stops the port from taking decisions until an entry frees. Faults on idle keys of such a set are answered without a list, one at a time three or four cycles apart, so a third queued fault can take more than 14 cycles.
- The top-level test `throughput_key_space` reaches at most 242 requests in flight and at most 9 active keys in one set at the 400-cycle latency, one more than the ways of a set. The overflow table is exercised mainly by `set_conflict_isolation`, `full_set_fault_latency` and the merger unit testbench.
- In the flood test port 0 takes 0.643 flits per cycle although a flit is offered in every cycle, which gives 1.43 violation records per cycle rather than two. The flood mix carries about 1.8 flits per four headers. A header flit with four headers holds the head of the receive buffer for two cycles, one per pair, and its data flits follow only after it, so one group takes about 2.8 cycles (1.8 / 2.8 = 0.643). The logger never holds a port back. Intake of flits with four headers and data therefore stays below one flit per cycle.
- The drop counters saturate at 2^32 - 1. That is modelled in both logger testbenches but never reached in simulation, because it needs 2^29 cycles of eight drops.
- Statistics wrap at 32 bits. The top level is never run to the wrap, which the `stats` unit testbench checks with 6-bit counters.
- Coverage and the SymbiYosys proofs at 8 regions and 8 tags are not set up. The port invariants (one owner per tag, fault slot and read line, AXI only for permitted requests, no response without a request, responses in order per source and stream) run as assertions in simulation only.
- The top-level test of tracker collisions times the RLAST and B pair from the specification's stage budget, so it cannot see that the two headers were being decided in exactly that cycle. The tracker unit testbench forces the case directly.
- The top-level reference model matches AR and AW transfers to requests by address and length in decision order, so two identical requests around a commit could be matched to each other.
- The Murphi models (`make model`) do not model the overflow table. With one set it acts as more ways, which the models already allow. The pipeline model writes COMMIT only while exactly one header is in flight, to stay within five minutes, so no older-epoch counter exceeds one there, and the two-cycle wait of the region table before it sets COMMIT_DONE is modelled by neither model.
- Mutant M24 (reset value of the second delayed priority copy) survives and is waived in `dv/mutants/waivers.tsv`, because the value is overwritten before any request can read it.
- Mutant M43 (one more read-line index copied into the allocation record) survives and is waived in `dv/mutants/waivers.tsv`, because the response flit packer reads only as many line entries as the data count. The two waivers are the most the mutant rules allow.
