# Arnsberg-FW

Arnsberg-FW is a four-port ingress security firewall for a load-store scale-up link between training accelerators. Each port takes 128-byte request flits from a link layer, checks two request headers per cycle against a shared table of 128 address regions, forwards permitted requests to its own AXI5 manager with 1024-bit data and atomics, and answers denied requests with poison or fault responses in stream order. Per-tenant bandwidth regulators refuse, with a fault response, the permitted requests that exceed their tenant's rate or outstanding limit. Violations are logged in a shared 2,048-entry log, and those that find it full are counted per reason. The block runs on one 480 MHz clock and targets the ASAP7 PDK.

Release 1.1 is marked at commit 0049250, with per-tenant address translation among its features. Every release condition held there: every feature in the RTL and tested at the top level, every test passing, coverage above its thresholds, the 19 proofs passing, two mutants waived, the eight layout units meeting every layout condition, every unit synthesized at full size keeping the 300 ps wire allowance, and the gate-level checks passing. The commit that marks it changes only this paragraph. Release 1.0, without translation, was marked at commit b06347b. Its `bridge` layout had been made before the last bridge change of that release, and the layout on the RTL with translation replaces it. Main has since gained the per-tenant bandwidth regulators, with 2,048 fault slots per port, and release 1.2, which will include them, is not marked yet. Each figure under Measured results says which RTL it was measured on: the release 1.0 RTL, the RTL with translation, or a named commit of the RTL with regulators.

```
             +--------------------------------------- arn_firewall ---------------------------------------+
 link rx --->| flit_rx -> hdr_unpack -> addr_translate -> range_matcher ---> tracker <--> axi_bridge -----|---> AXI5 AR/AW/W
 (x4)        |   |                      (windows)         (identity and        |           ^    |         |
             |   |                                         regions)            |           |    +---------|<--- AXI5 R/B (x4)
             |   |                                           ^                 |           |              |
             |   |                                    rate_regulator (x16)     |           |              |
             |   |                                     (refusals, RATE)        |           |              |
             |   +--------- data flits ----------------------------------------|-----------+              |
 link tx <---| rsp_merger <--- faults, refusals, poison, fabric responses -----+                          |
             |        violation records, statistics events (x4)                                           |
             |                  |                       |                                                 |
             |   region_table (windows, regions)   viol_logger (8 banks)   stats   regs (APB4, irq)       |<--> APB4, irq
             +--------------------------------------------------------------------------------------------+
```

The doc folder holds the Arnsberg-FW interface specification (ports, registers, timing and ordering rules), the Arnsberg-FW implementation guide (synthesis, layout and gate-level netlist), the Arnsberg-FW verification guide (tests, coverage counting, formal proofs and mutants), the test plan and the design review. Software sees the block through the register header `sw/arn_firewall_regs.h`.

## Features

- Four ports behind flat top-level ports, each with a 64-flit receive buffer and credit return, framing by data count, and rejection of malformed headers (OPCODE, LENGTH, ALIGN, DCOUNT) without stalling the link.
- A header flit of up to four headers is taken in one cycle, and its third and fourth headers are checked in the next while the data flits behind it move on.
- Two header lookups per cycle per port against 128 regions (4 KiB pages over a 52-bit address, 8-bit priority, source range, partition, read, write and atomic permissions, enable), after a check of the port's own source and partition identity. The highest priority wins, the lower index on a tie, and a request that crosses a page is permitted only when the winning region covers all of it.
- Per-tenant address translation on each port that enables it: 64 naturally aligned windows of 2^0 to 2^40 pages, each with an enable, a partition, an input and an output base, checked in a stage of their own before the regions. The lowest-indexed hitting window replaces the page bits above its size, the regions and AXI5 see the translated address, and a well-formed request that no window holds is denied with TRANSLATE (reason 12, with its own drop counter). Log entries are 192 bits and keep the received address beside the translated page and window.
- A shadow bank written through APB4 and committed in one cycle (windows and translation enables at the end of the COMMIT access, regions and identities one clock edge later, so every request reads one table), with a 2-bit epoch, per-epoch request counts on every port, COMMIT_DONE once every older epoch has drained, and a refused COMMIT while the next epoch is still in use.
- 1,024 tags per port with the AXI ID equal to the tag, reads and writes split into two bursts at a 4 KiB boundary, and every AXI5 atomic (AtomicStore and AtomicLoad with all eight operations, AtomicSwap, AtomicCompare). AW waits until the write's data is inside the block, and W never waits for AW.
- Responses in request order per exact source and stream for ordered requests, with POISON and zeroed data for denied reads, FAULT for denied writes, atomics and malformed headers, FABRIC_ERROR for SLVERR and DECERR, and up to four response headers per flit. Order lists live in 256 sets of 8 ways with a 32-entry overflow table beside them.
- A violation logger shared by the four ports that takes up to eight records per cycle without backpressure into eight banks of 256 entries, with the oldest entry read and popped through registers, first-error capture, exact saturating drop counters per reason, and THRESHOLD, TIMER and DROP interrupts with coalescing.
- Bandwidth regulators on every port, 16 by default: each governs one partition of its port with a token bucket (RATE, BURST) and a limit on outstanding requests, checks both headers of a decision cycle, and refuses a permitted request it cannot accept with FAULT and reason RATE instead of holding it back, counting it in REFUSALS and in the port's REFUSED counter.
- Seven 32-bit wrapping statistics counters per port, STATS_CLEAR, and one APB4 register block with a level interrupt output, which passes the COMMIT, identity and region addresses on to the region table.

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, eqy, SymbiYosys with the bitwuzla and Yices solvers, Python 3 and a C compiler. The targets outside CI also need OpenROAD-flow-scripts with the ASAP7 platform (`FLOW_HOME` set to its `flow` folder), Icarus Verilog and the `rumur` package. When ccache is installed, every simulator is compiled through it. The test command, which CI runs through `.ci/run` on a clean clone, is:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and the proof-size build, a C compile of the register header, and `make draws`. |
| `make test` | Every unit testbench and every top-level test of `dv/tb/tests.txt`, with assertions, random initial state and coverage. |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net. |
| `make coverage` | Merges the coverage of `make test` and checks lines, branches and the cover points of the test plan. |
| `make formal` | Every SymbiYosys proof under `dv/formal/`. |
| `make mutants` | Every one-line fault of `dv/mutants/mutants.tsv` against its test. |
| `make draws` | Compares the random draws of the top-level testbench and of every unit testbench as Verilator writes them with and without coverage. |
| `make unit-<name>` | One unit testbench of `dv/unit/`. |
| `make top-run TEST=<name> SEED=<n>` | One top-level test. |
| `make model` | The Murphi models of `dv/model/` (not in CI). |
| `make synth`, `make synth-<unit>` | Full-size synthesis of the port, the shared units, the range matcher, the merger and the regulators, or of one of them or the logger, with slow-corner timing (not in CI). |
| `make pnr`, `make pnr-<unit>` | Layout of the nine layout units (not in CI). |
| `make top-macros` | Top-level tests on the register file models that the ASAP7 build maps to (not in CI). |
| `make gate-netlist` | A proof-size ASAP7 netlist of the top (not in CI). |
| `make gate-xcheck` | Reset from X on that netlist in Icarus Verilog (not in CI). |
| `make gate-smoke` | The top-level tests `smoke`, `xlat_ports` and `reg_ports` on that netlist in Verilator (not in CI). |
| `make clean` | Removes the build folder. |

`BUILD` sets the build folder (`build` by default) and `JOBS` the number of parallel jobs (every core by default). `COVERAGE=0` builds the simulators without coverage, and `MUTANT_JOBS` sets the number of mutant copies that run at a time. Lint waivers and their reasons are in `rtl/lint_waivers.vlt`, coverage exclusions in `dv/coverage/exclusions.txt`, runs that are expected to fail in `dv/known_failures.txt`, and the wall-clock limit of each run of `make test` in `dv/time_limits.txt`.

The block is laid out unit by unit, from one flow configuration (`syn/config.mk`) and one SDC (`syn/constraint.sdc`). The logger, the receive path and the regulators of one port are placed at full size, and the response merger (8 tags, 2 order-list sets of 2 ways), the registers with the region table and statistics (8 regions and 4 windows), the range matcher (16 regions), the translation stage (16 windows), the request tracker (32 tags) and the AXI5 bridge of one port (128 tags, with its write data buffer at full size) at reduced sizes. The Arnsberg-FW implementation guide gives every unit with its sizes.

## Measured results

The figures below were measured on the RTL with address translation, with translation disabled unless a row says otherwise, except where a row names the release 1.0 RTL or a commit of the RTL with regulators. The RTL with translation is that of commit 745b807. Commit 997ca91 changed two comments in it and nothing else, and every run of the RTL with translation was made on one of these two trees. Every zero-load latency of the RTL with translation is one cycle longer than in release 1.0, because the translation stage is always present.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Flit to AR or AW valid, permitted request alone in any slot | 10 cycles | 9 cycles | `make test` (`latency`, `xlat_stage_timing`) |
| Flit to AR or AW valid, third or fourth header behind denied ones | 10 cycles | 10 cycles | `make test` (`latency`) |
| Flit to response valid, fault with nothing pending on its stream | 14 cycles | 12 cycles | `make test` (`latency`, `fault_bypass`, `fault_bypass_same_set`) |
| Flit to response valid, three faults in one flit on idle keys whose order-list set is full | 14 cycles | 12 to 13 cycles | `make test` (`full_set_fault_latency`) |
| Flit to response valid, fault on an idle key as the third or fourth header, behind two permitted or two denied headers on two other keys | 14 cycles (13 by the specification's stage budget) | 13 cycles at most over 40 faults | `make test` (`second_pair_fault_latency`) |
| The same with both headers ahead of the faults on one key | 14 cycles (13 by the specification's stage budget) | 13 cycles at most | `make test` (`second_pair_fault_chain`) |
| Latency with translation on every port, the same cases | 10 and 14 cycles | 9 and 10 cycles to AR or AW, faults valid within 12 and 13 cycles | `make test` (`xlat_latency`, `xlat_stage_timing`) |
| Throughput per port over 100,000 cycles at 0.81 flits per cycle offered, random 64 to 256-byte mix with 20% violating, 400-cycle mean AXI latency with reordering, a commit every 5,000 cycles. Keys drawn at random, one source and stream per port, 64-byte writes on one stream, keys over the whole key space, and four headers in every header flit | 97% of offered load | 100% on every port in each test | `make test` (`throughput`, `throughput_one_stream`, `throughput_one_stream_writes`, `throughput_key_space`, `throughput_full_flits`) |
| The same throughput conditions with translation on every port, random windows, TRANSLATE misses among the violating requests and a commit every 5,000 cycles that moves windows | 97% of offered load | 100% on every port | `make test` (`xlat_throughput`) |
| The same conditions with 64-byte reads and writes, two of each in every header flit, responses taken in every cycle | 97% of offered load | 100% on ports 0 and 1 | `make test` (`intake_one_line`) |
| The same traffic with a flit offered in every cycle | 0.97 flits per cycle | 1.000 flits per cycle on ports 2 and 3 | `make test` (`intake_one_line`) |
| 64-byte reads and writes drawn at random, four per header flit, a flit offered in every cycle on every port for 20,000 cycles | 0.98 flits per cycle by the specification | 0.979 to 0.981 flits per cycle through the receive buffer (0.979 to 0.981 by the specification's count for the flits drawn) | `make test` (`intake_random_mix`) |
| Header flits of four 64-byte headers, two of them writes, with their data flits offered in every cycle | 1 flit per cycle by the specification | 1.000 flits per cycle | `make unit-hdr_unpack` (`intake_rate_4h_2w`), `make unit-flit_rx` (`unpacker_rate_4h_2w`) |
| Faults behind a full write data buffer, with WREADY low until the link is held off and for 400 cycles more, 115 headers queued behind 72 write data flits, then high | Responses after the first W beat, each fault on an idle key within the stage budget from the cycle its header flit can leave the receive buffer | No flit taken and nothing answered while WREADY was low. 86 faults and poisons on idle keys valid 19 to 124 cycles after the first W beat, each at least 2 cycles inside its bound | `make test` (`wdb_full_faults`) |
| Key space at scale, 30,000 cycles of the throughput mix with four headers per flit over all source and stream pairs, fabric latency 1,400 to 2,200 cycles | no target | 1,110 to 1,113 requests in flight at most per port, 1,000 or more in 84% to 90% of cycles on ports 1 to 3, up to 15 live keys in one order-list set, 31 or 32 of the 32 overflow entries in use at the peak, 93% to 95% of offered load (tags and read lines run out at this latency) | `make test` (`key_space_scale`) |
| Faults on idle keys behind 128 permitted reads waiting on a held ARREADY, or 128 permitted one-line writes waiting on a held AWREADY, with a fault on another idle key every eighth request (20 faults, a denied write with its data flit among them) | each fault within 12 idle link cycles of its header flit (the count of the progress bound), no flit held off | every fault answered while the channel was held, within 11 idle link cycles behind reads and 12 behind writes counted from its own header flit, every one of 154 and 282 flits taken with no cycle held off, all 128 W beats sent while AWREADY was low | `make test` (`ar_stall_faults`, `aw_stall_faults`) |
| Commit to the first decision under the new table | 8 cycles | 4 cycles, taken from the stage budget (the first ARVALID under the new table 8 cycles after the COMMIT access) | `make test` (`commit_latency`) |
| COMMIT_DONE with 1,024 reads in flight at the commit | after the last response of the old table | 3 cycles after it | `make test` (`commit_inflight`) |
| Violation flood over 100,000 cycles, port 0 violating on every request, ports 1 to 3 on the throughput mix | 97% of offered load on ports 1 to 3, no entry lost before the log fills | Ports 1 to 3 at 100%. All 2,048 entries logged in order, every later record counted in its reason's drop counter, also with all four ports flooding at up to eight records per cycle. Port 0, offered a flit in every cycle, takes 0.810 flits per cycle and gives 1.798 records per cycle, bound by its two header checks per cycle. With translation on and TRANSLATE misses among the violations the other ports also stay at 100% with exact drop counts | `make test` (`log_flood`, `xlat_flood`) |
| Flit to response valid for a refusal with nothing pending, and to AR or AW valid for an accepted request, in every slot (RTL with regulators, commit 0915e3c) | 14 and 10 cycles | refusals 12 cycles alone and 13 as the third or fourth header, accepted requests 9 cycles alone and 10 as the third or fourth header | `make test` (`reg_latency`) |
| Regulator conformance, accepted beats of each regulator in every window of a 100,000-cycle run of the throughput mix, 16 regulators over 4 ports (commit 0915e3c) | at most RATE x T / 2^16 + BURST | every regulator within its bound, the closest by 0.01 beats (port 0, RATE 655, BURST 3: 658 beats in cycles 390 to 65,926 against 658.01) | `make test` (`reg_conformance`) |
| No over-policing, one tenant per port offered 3.9 to 9.7 times its rate with a BURST of 6 beats (commit 0915e3c) | 97% of RATE x T / 2^16 | 100.01% to 100.05% on the four ports | `make test` (`reg_no_overpolicing`) |
| Isolation, one tenant of port 0 offering 1.36 to 1.37 requests per cycle far above its rate and then above a LIMIT of 32 with long reads, two other tenants offering the throughput mix at about 0.1 requests per cycle each, the mission's AXI model, response flits taken in every cycle (commit 0915e3c) | 97% of offered load for the others, their faults within 14 cycles | 100.00% for both, none of their 19,485 requests refused. Their 3,837 denials on idle streams took at most 13 cycles counted as the specification gives it under this load, from the credit pulse less 2 cycles and without the cycles in which other response flits leave, and at most 29 cycles from the same start with every cycle included. From the header flit's handshake to that of the response header flit with every cycle included, 1,857 of them took more than 14 cycles, the slowest 31 and the mean 15.07, and `reg_isolation_handshake` fails on this figure (Known issues) | `make test` (`reg_isolation`), and `make top-run TEST=reg_isolation SEED=933` for the figure from the handshake |
| Mission throughput with every tenant under a regulator at the largest RATE and a LIMIT that never binds (commit 0915e3c) | 97% of offered load | 100.00% on every port, no request refused | `make test` (`reg_throughput`) |
| Worst setup slack of the range matcher after synthesis and buffering, slow corner | 300 ps or more (wire allowance) | +976.8 ps | `make synth-range_matcher` |
| Worst setup slack of the response merger, as above | 300 ps or more | +392.9 ps | `make synth-merger` |
| Worst setup slack of the shared units, as above | 300 ps or more | +871.9 ps | `make synth-shared` |
| Worst setup slack of the regulators of one port, as above, on the RTL of commit 67bf973 | 300 ps or more | +328.1 ps (32,845 cells, 2,026 flops, worst endpoints LEVEL flops behind the fan-out of the register write strobe) | `make synth-regulator` |
| Worst setup slack of one port, as above, on the RTL with regulators and deep address queues (commit 12d13f9) | 300 ps or more | +366.5 ps (739,518 cells, 369 register files, worst endpoints the write data pins of the merger's context RAM). The regulator check from the matcher through the regulators and back to the matcher's decision register, timed as one path: +916.4 ps | `make synth-port` |
| Layout of the units whose code changed since release 1.0, on the RTL with translation | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | `translate_small`, `matcher_small`, `table_small`, `tracker_small`, `bridge` and `logger` meet every condition, each timed at each corner alone, with worst slacks over the six of +323.3 ps setup and +77.4 ps hold at WC and +883.0 ps setup and +32.7 ps hold at BC | `make pnr-translate_small`, `make pnr-matcher_small`, `make pnr-table_small`, `make pnr-tracker_small`, `make pnr-bridge`, `make pnr-logger` |
| Layout of the units laid out again on the RTL with regulators: `tracker_small` (commit 9198ef9), `regulator` at full size and `table_small` with the regulator window (both commit 189b26c) | as above | all three meet every condition. `regulator` +180.1 ps setup and +103.5 ps hold at WC, +685.7 ps and +48.2 ps at BC. `table_small` +521.8 ps and +93.2 ps at WC, +884.6 ps and +43.9 ps at BC. `tracker_small` +392.9 ps and +81.6 ps at WC, +1,170.8 ps and +40.6 ps at BC | `make pnr-regulator`, `make pnr-table_small`, `make pnr-tracker_small` |
| Layout of `matcher_small` with the regulator lookup and check ports (commit 678e05a) and of `bridge` with 128 tags and deep address queues (commit 35e2591), both on the final RTL of their units | as above | both meet every condition. `matcher_small` +776.5 ps setup and +72.9 ps hold at WC, +1,055.7 ps and +39.4 ps at BC. `bridge` +496.4 ps and +103.0 ps at WC, +987.6 ps and +44.8 ps at BC | `make pnr-matcher_small`, `make pnr-bridge` |
| Layout of `merger_small` and `receive`, release 1.0 RTL | as above | both meet every condition, with worst slacks over the two of +348.5 ps setup and +83.0 ps hold at WC and +1,018.0 ps setup and +32.4 ps hold at BC (each unit in the implementation guide). Both changed for the regulators and have not been laid out on that RTL | `make pnr-merger_small`, `make pnr-receive` |
| Line coverage of the shipped RTL, RTL with regulators and deep address queues (commit 2175f86) | 90% | 99.4% (2,448 of 2,464 lines) | `make coverage` |
| Branch coverage of the shipped RTL, as above | 90% | 97.7% (763 of 781 branches) | `make coverage` |
| Cover points of the test plan, as above | every bin hit or listed with its reason | 266 of 266 bins hit, the regulator bins among them | `make coverage` |
| Proofs at 8 regions, 4 windows and 8 tags | every proof passes | 20 proofs pass at commit 789c224, and the matcher and port harness simulations beside them: tag, fault-slot, read-line and AXI ID ownership on the tracker and the access decision through the translation stage on the range matcher by k-induction, ordering, exactly-once answers and the fault-path bound (every cycle counted at zero load, and idle link cycles counted under backpressure) on the merger bounded at 10 to 16 cycles, no denied request or its data on AXI on the bridge by k-induction and its burst order bounded at 10, the four port proofs bounded at 11 to 16 with two regulators, refusals included, and the three cover tasks. The whole target took 10 min 52 s and 1,108 CPU seconds with two jobs on a shared 8-core machine. | `make formal` |
| Bandwidth regulator proof at 2 regulators | every proof passes | `rate.regulator` passes by k-induction at depth 1 (levels within 0 and BURST, lane B never accepted on a level that lane A emptied, outstanding counts exact without wrapping) and `rate.reach` reaches its four covers by step 4 of 8, in 2 s of wall time each at commit 789c224 | `make formal` (`rate.regulator`, `rate.reach`) |
| Top-level tests `smoke`, `random` and `latency` on the register file models, RTL with regulators and deep address queues (commit 35e2591) | every run passes | 3 of 3 passed (6,979, 104,096 and 497 checks), with the same latency as the default build (9, 10 and 12 cycles) | `make top-macros` |
| Control outputs of the proof-size netlist after reset from X, RTL with regulators and deep address queues (commit 2175f86) | known in every cycle | 43 outputs known in each of 200 cycles (437,792 cells) | `make gate-xcheck` |
| Top-level tests `smoke`, `xlat_ports` and `reg_ports` on the proof-size netlist, RTL with regulators and deep address queues (commit 2175f86) | every run passes | `smoke` passed with 7,910 checks and 300 of 300 requests answered, `xlat_ports` with 21,860 checks and 1,200 of 1,200 requests answered on four ports with translation enabled per port, and `reg_ports` with 42,788 checks and 1,600 of 1,600 requests answered, 316 of them refused by the regulators of their own port | `make gate-smoke` |
| Run time of the test command | 30 minutes on eight cores, within 75 minutes on two | On eight cores 26 min 3 s for the test command and 26 min 5 s for the whole of `.ci/run` (commit 2175f86, RTL with regulators and deep address queues, on a fresh clone with an empty HOME, with the gate-level runs on three more cores beside it for part of it). Every step passed: 102 tests and the one listed known failure failing as listed, 22 proofs and both harness simulations, coverage as above, 73 of 80 mutants killed, 5 proved equivalent by eqy and 2 waived. Pinned to two cores (`taskset -c 0,1`) with no other run on the machine, the same RTL and tests took 75 min 18 s for the test command and 75 min 20 s in all (commit 0cfe668, fresh clone, empty HOME), 18 s over the 75-minute limit (Known issues), and passed every step with the same counts. A two-core run of the same commit beside scratch test runs on the other six cores took 78 min 43 s and 78 min 46 s. Earlier runs: on eight cores 20 min 51 s for the test command and 20 min 53 s for the whole of `.ci/run` (commit 4030185). Pinned to two cores (`taskset -c 4,5`) 56 min 6 s and 56 min 8 s (commit f9b269a), with gate-level runs and a test run on the other six cores for part of it. Both on the RTL with regulators, on fresh clones with an empty HOME, and every step passed: 99 tests and the one listed known failure failing as listed, 22 proofs and both harness simulations, coverage as above, 69 of 76 mutants killed, 5 proved equivalent by eqy and 2 waived. The testbench of commit 4337d9c, whose regulator model keeps open cases for repeated requester tags, passed every step on eight cores in 21 min 1 s for the test command and 21 min 3 s in all, with 100 tests and 124.6 minutes of CPU time against 111.3, and has not been timed on two cores. On the RTL with translation the eight-core time was 16 min 9 s (commit ebd00cd) and the two-core time 51 min 37 s (commit 17c5884) | `.ci/run` |

The eight-core run of commit 2175f86 took 2 min 3 s for lint, 10 min 52 s for test, 1 min 1 s for elab, 7 s for coverage, 2 min 26 s for formal and 9 min 34 s for mutants, with 148.5 minutes of CPU time (user and system) while the gate-level runs used the machine beside it for its first 13 minutes. The two-core run of commit 0cfe668 with no other run beside it took 2 min 17 s for lint, 33 min 15 s for test, 1 min 7 s for elab, 8 s for coverage, 8 min 43 s for formal and 29 min 48 s for mutants, with 146.8 minutes of CPU time. The two-core run of commit f9b269a took 1 min 40 s for lint, 23 min 45 s for test, 57 s for elab, 5 s for coverage, 6 min 25 s for formal and 23 min 14 s for mutants, and the eight-core run of commit 4030185 took 1 min 24 s for lint, 7 min 19 s for test, 52 s for elab, 5 s for coverage, 2 min 4 s for formal and 9 min 7 s for mutants, with 111 minutes of CPU time in all. The eight-core run of commit 4337d9c took 1 min 40 s for lint, 8 min 23 s for test, 54 s for elab, 6 s for coverage, 2 min 5 s for formal and 7 min 53 s for mutants. The mutant step of the eight-core run spent 2,851 CPU seconds, 1,923 of them building, 75 running and 853 in the eqy proofs. Before the fixed C++ groups (two-core run of commit bd9d146) lint took 1 min 38 s, test 24 min 9 s, elab 1 min 6 s, coverage 6 s, formal 7 min 3 s and mutants 40 min 3 s, 74 min 8 s in all. The two-core run of commit 17c5884, on the RTL with translation, took 31 s for lint, 18 min 1 s for test, 49 s for elab, 5 s for coverage, 5 min 16 s for formal and 26 min 52 s for mutants, and the eight-core run of commit ebd00cd took 24 s for lint, 5 min 29 s for test, 47 s for elab, 4 s for coverage, 1 min 38 s for formal and 7 min 45 s for mutants. In the two-core run of commit 745b807, on the RTL with translation and two fewer top-level tests, the top-level build took 409 CPU seconds, the ten unit testbenches 701 s (the check pipeline 177 s of them) and the 75 top-level runs 1,044 s, of which the ten longest took 794 s, and the mutant step spent 4,606 CPU seconds building its 52 copies through the compiler cache, 128 s running them and 1,690 s in the four eqy proofs. Before the testbench and build changes of that RTL, lint, test and elab alone took about 7,200 CPU seconds and 28 minutes on eight cores. The AXI memory model and the scoreboard then spent 40 to 65% of a long top-level test searching lists that grow with the requests in flight, and the check-pipeline unit testbench took 484 CPU seconds to build. A long top-level test now simulates about 1,250 cycles per CPU second (`throughput`, seed 30), about half of it in the RTL model. Line and covergroup coverage add about 40% to a run. These last figures were measured test by test on a shared machine.

The checks of five translation tests were rewritten after that run. Each test was then timed with `make top-run` on the RTL with translation, one run at a time before and after the change, on a shared eight-core machine under load, so the figures are user and system CPU seconds of single runs. Together they add about 4 CPU seconds to the test command, and the top-level build time did not change measurably (410 and 420 CPU seconds).

| Test (seed) | Change | CPU seconds before | CPU seconds after | Checks before | Checks after |
|---|---|---|---|---|---|
| `xlat_ports` (910) | Every answer compared with the model under its own port | 1.4 | 1.4 | 13,372 | 14,474 |
| `xlat_stage_timing` (908) | Latencies with and without translation no longer counted as passed checks | 2.1 | 2.2 | 6,373 | 6,233 |
| `xlat_windows` (901) | Window sizes 41 to 62 | 1.9 | 4.5 | 3,181 | 8,131 |
| `xlat_reset` (907) | TRANSLATE drops on the full log before the reset | 4.3 | 5.0 | 101,925 | 119,130 |
| `xlat_flood` (905) | Windows moved while the log fills | 37.0 | 37.3 | 905,580 | 901,649 |

## Known issues

Each line is a limit of the block or of its verification as built, or work still open, with the reason it stands.

- Release 1.2 is not marked. On the RTL with regulators `tracker_small`, `regulator`, `table_small`, `matcher_small` and `bridge` have been laid out, and the port and the regulators have been synthesized at full size. `merger_small` and `receive`, which both changed for the regulators, still need layouts, and the shared units, the merger, the range matcher and the logger need `make synth` on that RTL. `make gate-netlist`, `make gate-xcheck`, `make gate-smoke` (commit 2175f86) and `make top-macros` (commit 35e2591, RTL as final at full size) pass on it.
- Detailed routing of `logger` needs more memory than the 24 GB of the machine it was run on. With eight threads it was stopped by the out-of-memory killer at 24.3 GB, and `make pnr-logger` completed only from its saved global route, with four threads and 8 GB of swap space added (implementation guide, section Layout).
- A fault with nothing earlier pending on its key is eligible at cycle 9 and its response header flit is valid by cycle 12 (13 as the third or fourth header of its flit), one cycle later than in release 1.0, because the translation stage lies on the fault path as well and no later stage gave up a cycle for it. The 14-cycle target holds. For the same reason AR or AW of the third or fourth header is valid at cycle 10, which leaves no cycle of the 10-cycle target for a further stage (`make test`, `latency` and `xlat_stage_timing`).
- The test command misses its two-core limit. Pinned to two cores with nothing else on the machine it took 75 min 18 s (commit 0cfe668), 18 s over the 75 minutes, so no time is left for the tests of later features. It took 56 min 6 s on two cores at commit f9b269a. Between the two runs, whose step times are given below the results table, the test step grew by 9 min 30 s, the mutant step by 6 min 34 s and the formal step by 2 min 18 s. The regulator model's open cases for repeated requester tags made `throughput` seed 30 take 95.4 CPU seconds instead of 84.6 in a side-by-side run of both builds and added about 13 minutes of CPU time to the eight-core run (commit 4337d9c), and the deep address queues added their tests and four mutant rows (commit 2175f86). Long top-level runs and the mutant builds decide most of the time. Nothing has been shortened yet.
- Both mutant waivers are used (M43 and M59), so a later survivor must be killed by a test or proved equivalent.
- M71 (the reset value of the regulator's registered refusal indices) survived and could not be proved equivalent by eqy with no waiver left; the reset of those data registers, which are read only under their reset valid bits, was taken out of the design, so its line and row are gone (verification guide, section Mutants).
- The regulator rows outside `arn_rate_regulator.sv` (M85 to M92) were drawn from the port, the matcher, the merger and the register file, and none of the tracker's three candidate lines was drawn. The regulator window steering of `arn_firewall.sv` was not drawn from. Four of the rows run against top-level regulator tests, because the port has no unit testbench and the `range_matcher` unit testbench governs no request.
- Rows M85 to M92 add about 430 CPU seconds to `make mutants`, of which the top-level builds of M86, M88, M91 and M92 take about 330 (eight-core run of commit 4030185). Before the top-level C++ was compiled in fixed groups they took about 1,690 and 1,000.
- No row of the mutant table is a translation fault caught by a top-level translation test. M61 and M62 are caught by the `range_matcher` unit testbench, and M56 is proved equivalent. Planted faults in scratch copies have been caught by `xlat_corners`, `xlat_ports`, `xlat_commit`, `xlat_stage_timing` and `xlat_flood`, outside the mutant table.
- The isolation target asks that the other tenants' faults still meet 14 cycles, which the requirements define from the flit's handshake at zero load. Under the isolation flood a header flit of another tenant can wait in the receive buffer behind the flooding tenant's flits, and its response waits on the response link behind the response flits of others. The specification counts this target from the credit pulse of the header flit less its zero-load lag of 2 cycles, without the cycles in which other response flits leave. `reg_isolation` meets it counted that way and misses it counted from the header flit's handshake; its load and both figures are in the isolation row of the results table. In that test a request of the two other tenants rides in every second header flit beside three reads of the flooding tenant, and by the rule of the specification's Intake rate the port's flits need 0.86 intake cycles per cycle, within the 0.95 to which the target is bounded (counted with `make top-run TEST=reg_isolation SEED=933` and `TEST=reg_isolation_handshake SEED=935` on a scratch copy of the testbench with an intake counter added, which the project does not have). Counted from the handshake, the header flits waited up to 9 cycles in the receive buffer beyond the lag of 2 (`make top-run TEST=reg_isolation SEED=933`, RTL of commit 0915e3c). The test `reg_isolation_handshake` runs the stimulus of `reg_isolation` on its own seed and holds this figure to 14 cycles. It fails, with 1,853 of 3,917 judged denials late, the slowest at 35 cycles and the mean at 15.02 (`make top-run TEST=reg_isolation_handshake SEED=935`), so it is listed in `dv/known_failures.txt`. `reg_isolation` still reports this figure without checking it. These figures grow with the load. No test of the project offers another load or another response link, so they have not been measured at the flooding tenant's 1.5 requests per cycle, where they are expected to be higher, nor with a response link that takes a flit in fewer than every cycle.
- `make draws` compares the draws within each function that Verilator writes, not the order in which the scheduler calls those functions. Two processes that draw on the same edge and are written to different functions could therefore draw in another order without coverage and go unreported. The `rsp_merger` testbench had such a pair in one function, and it now drives both from one process (verification guide, section Running the tests).
- Three case statements of the top-level testbench draw in their case expression (two in `malformed_request` of the flit source and one in `registers`). Verilator 5.052 draws again for every arm it compares, in both builds, so the arms are not equally likely. With four arms the shares are 25%, 19%, 14% and 42%, with three 33%, 22% and 44%. They were kept to leave the stimulus of the fixed seeds unchanged.
- When two outstanding requests of one source and tag would get identical responses and both hold AXI IDs, the scoreboard cannot tell which one the block answered, and it trades their IDs when the block reuses the ID it still holds. No test reaches the trade at 1,024 tags (`repeated_rtags` seed 47 traded none), so this path of the scoreboard is unexercised.
- The cover bin `commit_in_translation` (`cg_translation`) takes a request's translation cycle as its zero-load cycle, 2 or 3 cycles after its header flit. A hit in a loaded run therefore does not show that the COMMIT met the request's real translation cycle. Only a hit from a request at zero load does, as in `xlat_commit_edge` and in the lone reads of `xlat_commit`.
- Verilator gives continuous assignments and package functions no coverage counter, so `arn_firewall.sv`, `arn_src_check.sv` and `arn_pkg.sv` add nothing to the line and branch figures of `make coverage`.
- Verilator 5.052 ignores the scope argument of `$assertoff`, so the `viol_logger` unit testbench turns every assertion off for the two clock edges that sample its SLVERR, DECERR and NONE records on the full log. Its drop-counter checks and its model comparison still run on those cycles.
- The connections in `arn_firewall` and the boundary registers of `arn_port` are in no layout unit, and the four handshakes that cross a unit boundary without a register are timed in two parts in the layouts, because the block is laid out unit by unit. Of these, only the regulator check, from the matcher's decision cycle through the regulators and back to its decision register, is also timed as one path, and only after synthesis by `make synth-port` (+916.4 ps, commit 12d13f9), without wires.
- The hold checks at the unit boundary are no bound for the block. The minimum input delay of 416.6 ps and the minimum output delay of zero take the clock of a neighbouring unit to arrive at the ideal edge. In the routed layouts, however, the clock reached a receive-buffer register file 174.7 ps after the edge at BC (first run of `make pnr-receive`, release 1.0 RTL) and a read pointer register of the logger 392.6 ps after it at WC (`make pnr-logger`, RTL with translation). A neighbour with such a tree can launch earlier and capture later than these delays assume.
- Several paths are placed only at reduced depth, because each layout unit must stay within 40,000 cells. The range matcher resolves 16 regions instead of 128, the translation stage picks among 16 windows instead of 64, the tracker reads its per-tag counters through 5 multiplexer levels instead of 10, the register read multiplexer of the table unit holds 8 regions instead of 128, and the merger's path from the pick to the context RAM is shallower. The bridge is laid out with 128 tags so that one layout run can hold its register files, and its address queues then read their back stores without the select among four register file rows and form their room flags from 8-bit counts instead of 11-bit ones. At full size these paths have been timed only after synthesis (`make synth`).
- A port needs 369 register files and the block 1,524 with the 48 of the log (`make synth-port`, commit 12d13f9). The read data buffer and the slot context take 224 of them per port, and the back stores of the bridge's address queues 32. No full-size layout has been run, because the block is far above the 40,000 cells that one layout run here takes, and these structures are the most likely not to fit.
- The ASAP7 LIB does not say what a register file returns when the word being read is written in the same cycle, that unwritten bits stay stable under a masked write, nor that the read data holds in cycles without a read. The design relies on all three, because in the macro build the read data of `arn_ram_1r1w` drives the W data, the response data flits and the receive buffer head with no register of its own, and these must hold while their handshakes wait. The models of `dv/macros/` return the old word, count the same-cycle cases in `make top-macros` and hold their read data. The platform's register files are placeholder macros, so the memories that replace them must be checked for all three at integration.
- When the order-list set of a key and all 32 overflow entries hold other live keys, which needs at least 40 live ordered keys with nine or more in one set, a permitted request of a further key stops the port's decisions until an entry frees. Faults on idle keys of such a set are then answered one at a time three or four cycles apart, so a fault queued behind another can take more than 14 cycles (`order_full_churn` allows 4 cycles more for each fault queued ahead). This is a stall and not a hang, because an entry frees as soon as the last answer of one of those keys leaves.
- A pair that waits in the merger's lookup stage, for an order-list entry or behind a set mark, looks up only every second cycle, because the rows it read miss the decisions of its failed lookup and its sets must be read again. Such a stall lasts up to one cycle longer than the wait.
- The progress bound of the specification (12 cycles with `tx_ready` high and `tx_valid` low) is stated for the oldest request of a port only. Counted for any other response from the latest of its decision cycle, its last data flit, its last R beat or B response and the previous response header of its key, 12 such cycles do not always suffice, also while none of the stops of the specification's flow control section is in force. A fault on an idle key of a set with free ways, decided behind faults on new keys of a set whose ways and 32 overflow entries hold other live keys, waited 20 such cycles in `order_full_churn` (seed 818) and up to 27 in directed tests, because the faults of the full set are answered about 4 cycles apart. With every free tag of one parity (the 512 odd tags held by reads) the tracker takes one read per cycle, and a fault behind four header flits of four one-line reads waited 14. A fault decided during a tag stop behind 14 faults of the stopped key waited 16 counted from the end of the stop. Completed one-line writes on 100 to 200 distinct keys, queued while `tx_ready` was low, waited 13 to 31 once it rose, because the picks of their successors, which are not complete, take turns with them and header flits of two headers then leave in three cycles of four. These counts were taken with a monitor and directed tests on a scratch copy of the testbench, which the project does not have. In the other top-level tests of `make test` that monitor counted at most 10 such cycles for faults (`key_space_scale`) and 6 for permitted responses. `ar_stall_faults` and `aw_stall_faults` hold their faults to 12 idle link cycles from their own header flit, a count of the tests' own, which no other test applies.
- When WREADY stays low and the write data buffer is full, the FAULT or POISON of a later denied or malformed header waits for W, because the data flit at the head of the receive buffer holds back the header flits behind it (`wdb_full_faults`).
- A permitted write whose data flits follow those of other headers in its flit has AW valid only after its own last data flit, because AW waits for the write's data. Behind three three-line writes, AW is valid 14 cycles after the header flit, past the 10-cycle target, and 4 cycles after the write's own last data flit (`make test`, `write_behind_data` seed 43, in the two-core run of commit 17c5884 on the RTL with translation). That test checks only that AW follows the data and prints the latency, so the zero-load bound that the specification gives for this case is not checked, and the latency target is measured only on reads behind denied writes (`latency`).
- The merger proofs and the bridge burst order proof are bounded (10 to 16 cycles), not unbounded, at 8 tags with order-list sets of one way and bridge queues of two, because deeper or larger runs did not finish within minutes. The bridge permit and drop proofs hold without a bound by k-induction, but only with queues of two. The port proofs see only the first requests to reach AXI and the first response flits, with header slots 0 and 1, at most six requests per trace and addresses in 16 pages. None of the bridge proofs checks W strobes, WLAST or the R and B path, and the merger proofs start from zeroed RAMs, so they do not show that the merger is independent of the initial RAM contents. The verification guide lists what each proof leaves out.
- From the header flit on, the fault-path bound is checked on a whole port only by the port response proof, within its depth of 16 and for malformed requests, permitted ones and those that their regulator must refuse. It leaves out other well-formed denied requests, because telling them apart needs the access decision that only the deny proof carries. For those the bound rests on the merger proofs and the top-level latency tests.
- The merger proof of the fault bound with every cycle counted (`merger.fault`) has the link always ready and no data flits, and stops at depth 15 because step 16 did not finish within 10 minutes. It takes a tag's done no earlier than 3 cycles after its allocation, the smallest gap the specification allows, which `arn_merger_inputs_checker` asserts in the top-level tests. Under link backpressure and with data flits the bound is proved only in idle link cycles (`merger.fault_idle`).
- The port proofs check refusals only where the harness can tell the outcome from the settings it wrote: a regulator with LIMIT 0 must refuse, and one loaded from a burst of 18 or more with LIMIT 6 or more must accept. A refusal by level or count is accepted but not predicted, and no proof checks LEVEL, OUTSTANDING, REFUSALS, the pair rule of lanes A and B, the timing of settings writes or the write refusals. Settings writes carry full strobes and only one value per word. The order and owner proofs build the port with one regulator that is never enabled, so they see no refusal (verification guide, section Port harness).
- The deny and response proofs are bounded at 11 and 16 cycles, so they see refusals of the first requests only. The progress bound of a refusal is checked only when its regulator must refuse. The port cover task shows a refusal decided and regulated requests on AXI within 11 cycles, but a RATE answer and an OK answer to a regulated request are reached only in `port.sim`, because a cover run of the response harness took 10 min 34 s of wall-clock time on a shared machine to reach the RATE answer at step 13.
- No proof includes `arn_region_table`, to keep the solvers within time. The matcher and port proofs put a harness in its place that loads the windows at the COMMIT edge and the regions and identities one edge later, so the load order that keeps each request on one table is checked only in simulation (`arn_region_table_checker`, the `region_table` unit testbench and `xlat_commit`).
- A failing `port.response`, `port.order` or `port.owner` run shows as ERROR and writes no trace, because SymbiYosys stops in `yosys-witness` while it converts the counterexample of ABC `bmc3`. `make formal` still fails, and the failing frame must be read from the ABC log.
- The pipeline model checks the commit rules for one port, and writes COMMIT only while exactly one header is in flight, so at cycle level at most one request of an older epoch is checked. It leaves out table contents, translation, the decision, PENDING and the AND of COMMIT_DONE over the four ports (verification guide, section Protocol models).
- The top-level reference model matches AR and AW transfers to requests in decision order by address, length, cache, QoS and AWATOP. Identical requests around a commit are told apart by the table of each one's translation cycle, which the credit pulse of its header flit gives, so a twin that its table denies leaves the lists of requests that may reach AXI at its decision. The move of an AXI ID between twins at an answer, which `commit_twins` was written to reach, is then no longer needed and no test reaches it (none in `make top-run TEST=commit_twins SEED=41`), and that test accepts no move when every twin was judged by the table of its credit pulse. Two permitted twins are still told apart only when one of them is answered, because the specification does not say which tag a request takes. Every W beat is checked on arrival against each request that may still own it. A beat that fits none of them is reported at the beat, and a beat that carries the data of another of those requests only at the answer (`commit_twins`).
- The top-level test `tracker_collisions` times the RLAST and B pair from the stage budget and cannot see that the two headers were being decided in exactly that cycle. The `req_tracker` unit testbench forces the case.
- `throughput_key_space` reaches at most 251 requests in flight and 7 active keys in one set at the 400-cycle latency (`make top-run TEST=throughput_key_space SEED=813` on the RTL with translation). The overflow table at the port's sized load is exercised only by `key_space_scale`, over 30,000 cycles instead of 100,000 to save test time.
- A decision that waits for an order-list entry cannot be seen at the ports. `key_space_scale` only reports, from the testbench's own count of tags and read lines per the specification, that every cycle without link credit fell where tags or read lines were close to running out, and it does not check this.
- The build of the `rsp_merger` unit testbench reached the former 900 s unit limit in a three-job `make test` of commit d2026f5 on the shared machine at a load average of 13 to 25, while the top-level build beside it took 1,194 s. Run again at a load of about 5, it built, partly from the compiler cache, and passed in 101 s. The unit limit is now 1,800 s, and a `make test` on a machine loaded further can still fail this way.
- When a retiring response header fits requests that count against different regulators, the regulator model keeps one case for each and drops the cases that the ports contradict (verification guide, section Regulator model). In the tests of `dv/tb/tests.txt` only `repeated_rtags_twins` seed 22 drops a case by a read of OUTSTANDING or has a decision that depends on open cases, once each, and that decision was settled when its cases merged. No test drops a case by the PSLVERR of a write or by the outcome that the ports show for such a decision. In 75 runs of a scratch copy of `repeated_rtags_twins` with LIMIT 1 to 4 or none, 5 decisions depended on open cases and 4 were settled by the ports, and every run passed.
- The statistics model predicts the RESPONSES and FABRIC_ERROR events at each port's boundary from the response flits and the R and B handshakes that the testbench sees. The decision events (ACCEPTED to MALFORMED) are taken from that boundary inside the block, because decisions cannot be seen at the ports, so their timing is checked only from the boundary to the registers and their totals against the model once the port is idle.
- The testbench's register model treats an access at a byte offset as unmapped. Only the byte offset walk of `register_map`, which applies each write at its word address in the model, checks that PADDR[1:0] are ignored.
- The drop counters saturate at 2^32 - 1 and the statistics counters wrap at 32 bits, which no top-level test reaches. The `viol_logger` unit testbench saturates 5-bit drop counters and the `stats` unit testbench wraps 6-bit counters instead.
- `make gate-smoke` runs three tests on one seed each in two-state Verilator, so it sees no X, and reset from X is checked only by `make gate-xcheck`. Both stay outside CI, because they need the ASAP7 platform and Icarus Verilog, which `.ci/run` does not install.
- The gate-level netlist runs all four ports on the module of port 0 with the identity bus and the translation enables rotated (`syn/gate.tcl`). That the ports differ only in these two selects rests on the RTL, where `PortIndex` has no other use, not on an equivalence proof. The ports' elaborated RTLIL was compared with internal names masked only once, outside any make target, on an RTL before release 1.0 that had no translation. The test `xlat_ports` was added to `make gate-smoke` to catch a wrong rotation. It failed on three RTL copies with a planted wrong select, and it passes on the netlist, on the RTL at the netlist sizes and at full size, where `make test` runs it. It checks only these two selects, so a further table member selected by `PortIndex` would go unnoticed until it is added to the rotated members of the script. The regulator window is steered to the ports in `arn_firewall`, outside the port, and `reg_ports` was added to `make gate-smoke` to catch a port whose traffic or register accesses reach the regulators of another port. It failed on three RTL copies with a wrong regulator window select and passes on the RTL at the netlist sizes, at full size and on the netlist (commit f9b269a).
- The regulator proof shows only that nothing is accepted beyond the level or the count. It does not show that an allowed request is accepted, and it leaves out REFUSALS, lookups and read data, which only the `rate_regulator` unit testbench and the top-level tests check.
- The tracker and matcher proof harnesses hold their own copies of the tracker's output record and the matcher's carry, and read the design's registers through them. A field added to either record must be added to the copy in the same place. A copy out of step is not caught at elaboration, because the cast between unequal widths is accepted and `read_slang` does not take `$bits` of a hierarchical reference. The `record_layout` assertion of each harness compares the copy with the design's record field by field and fails at step 0 instead, but only for the records it names (the tracker's stage record, the matcher's carry and group winner).
- The top-level testbench works only with receive buffers of the full 64 flits, because its link holds that many credits. It cannot run the top at the proof size, so the gate-level netlist keeps full-depth receive buffers.
