# Arnsberg-FW

Arnsberg-FW is a four-port ingress security firewall for a load-store scale-up link between training accelerators. Each port takes 128-byte request flits from a link layer, checks two request headers per cycle against a shared table of 128 address regions, forwards permitted requests to its own AXI5 manager with 1024-bit data and atomics, and answers denied requests with poison or fault responses in stream order. The block runs on one 480 MHz clock and targets the ASAP7 PDK.

```
             +------------------------------ arn_firewall -------------------------------+
 link rx --->| flit_rx -> hdr_unpack -> range_matcher (identity + regions) -> tracker ----|---> AXI5 AR/AW/W
 (x4)        |               |  data flits                                   |          |
             |               +-------------------------------------> axi_bridge --------|---> (x4)
 link tx <---| rsp_merger <--- faults, poison, fabric responses <--------------+         |<--- AXI5 R/B
             |   region_table (shadow, active, commit)        regs (APB4, irq)          |<--> APB4, irq
             +---------------------------------------------------------------------------+
```

The interface, register map and timing are specified in the Arnsberg-FW interface specification, and the findings of the design review, with the test that covers each, in the Arnsberg-FW design review. Both are in the doc folder.

## Features

Built and running at the top level:

- Four ports behind flat top-level ports, each with a 64-flit receive buffer and credit return, framing by data count, and rejection of malformed headers (OPCODE, LENGTH, ALIGN, DCOUNT) without stalling the link.
- Two header lookups per cycle per port against 128 regions (4 KiB pages over a 52-bit address, 8-bit priority, source range, partition, read, write and atomic permissions, enable), after a source and partition check of the port's own identity. Highest priority wins, the lower index on a tie, and a request that crosses a page is permitted only when the winning region covers all of it.
- A shadow bank written through APB4 and committed in one cycle, with a 2-bit epoch, per-epoch request counts on every port, COMMIT_DONE once every older epoch has drained, and a refused COMMIT when the next epoch is still in use.
- 1,024 tags per port, AXI ID equal to the tag, reads and writes split into two bursts at a 4 KiB boundary, and every AXI5 atomic (AtomicStore and AtomicLoad with all eight operations, AtomicSwap, AtomicCompare). AW waits until the write's data is inside the block, W never waits for AW.
- Responses in request order per exact source and stream, POISON with zeroed data for denied reads, FAULT for denied writes, atomics and malformed headers, FABRIC_ERROR for SLVERR and DECERR, up to four response headers per flit.
- Violation records and statistics events leave every port at its boundary.

Not built yet: the shared violation logger (log SRAM, first-error capture, drop counters), the statistics counters, and the THRESHOLD, TIMER and DROP interrupts. Their registers are specified in the interface specification and read as zero.

## Building and testing

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, and eqy. The test command is:

```
make lint test elab mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and on the proof-size build (8 regions, 8 tags). Waivers and their reasons are in `rtl/lint_waivers.vlt`. |
| `make test` | Every unit testbench under `dv/unit/` and every top-level test listed in `dv/tb/tests.txt`, with assertions on and random initial state. |
| `make elab` | Yosys reads the whole design and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make mutants` | Applies each of the 30 one-line faults of `dv/mutants/mutants.tsv` to a copy and runs the test named for it. A fault must be caught, proved equivalent by eqy (`dv/mutants/equivalent.tsv`) or waived with a reason (`dv/mutants/waivers.tsv`, at most two). |
| `make synth-matcher` | Synthesizes the range matcher alone at full size with the OpenROAD flow and reports slow-corner timing with OpenSTA (not run in CI). |
| `make synth-merger` | The same for the response merger, with its large RAMs mapped onto the ASAP7 register-file macros (not run in CI). |
| `make model` | The Murphi models of response ordering and commit under `dv/model/` (needs the `rumur` package, not run in CI). |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Flit to AR or AW valid, lone permitted request in any slot | 10 cycles | 8 cycles | `make test` (top-level test `latency`) |
| Flit to AR or AW valid, third or fourth header behind denied ones | 10 cycles | 9 cycles | `make test` (top-level test `latency`) |
| Flit to response valid, fault with nothing pending on its stream | 14 cycles | 10 cycles | `make test` (top-level tests `latency`, `fault_bypass`, `fault_bypass_same_set`) |
| Throughput per port, 100,000 cycles, random mix with 20% violating, 400-cycle mean AXI latency with reordering, a commit every 5,000 cycles, 0.81 flits per cycle offered | 97% of offered load | 100% on every port | `make test` (top-level test `throughput`) |
| Range matcher alone, 128 regions, worst setup slack after synthesis at the slow corner, 480 MHz | 0 ps or more | +316 ps, 123,113 cells | `make synth-matcher` |

The violation-flood and full-chip timing targets have not been measured yet (see the known issues).

## Known issues

Each line is a feature not built, a target not yet measured, or a weakness found so far.

- The violation logger is not built. Violation records leave every port but are not stored, the log, first-error, drop-counter and coalescing registers read zero, and the THRESHOLD, TIMER and DROP interrupts are never raised.
- The statistics counters are not built, and their registers read zero.
- The throughput test offers flits at 0.81 per cycle and never saw a port hold the source back, so it shows no margin above that load. Atomics in it use their legal sizes of 1 to 32 bytes, not 64 to 256.
- The violation-flood target and the corner case of a full log with the coalescing timer expiring in the same cycle cannot be tested until the logger exists.
- Only the range matcher has been synthesized, and only up to post-synthesis timing without placement. `make synth` and `make pnr` for the whole block, and the gate-level check of the netlist, are not set up.
- `make synth-merger` is set up, but no run has finished yet, because ABC mapping of the flattened merger took more than an hour on a shared machine. The allocation path of the order-list table is therefore still untimed. Its set writes and hold registers are off that path, but it still drives the successor pointer write (next RAM address and linked flag), the head bits of the slot state and the push of eligible allocations in the same cycle.
- The ASAP7 macro mapping in `arn_ram_1r1w` (define `ARN_ASAP7_MACROS`) has not been through any flow. The receive buffer and write data buffer rely on the RAM read data holding between reads, which the macros must also do.
- The order-list table of each port is held in 61,440 flops (256 sets of 8 ways) and 32 overflow entries. Keys and tails stay in flops, because a RAM read would need the set a cycle before the allocation reaches the merger, which the tracker does not provide.
- When the set of a key and all 32 overflow entries of the order-list table hold other live keys, which needs at least 40 live ordered keys with nine or more in one set, a permitted request of a further key stops the port from taking decisions until an entry frees. Faults on idle keys of such a set are answered without a list, one at a time about three cycles apart, so a third queued fault can take more than 14 cycles.
- Coverage and the SymbiYosys proofs at 8 regions and 8 tags are not set up. The port invariants (one owner per tag, fault slot and read line, AXI only for permitted requests, no response without a request, responses in order per source and stream) run as assertions in simulation only.
- The top-level test of tracker collisions times the RLAST and B pair from the specification's stage budget, so it cannot see that the two headers were being decided in exactly that cycle. The tracker unit testbench forces the case directly.
- The top-level reference model matches AR and AW transfers to requests by address and length in decision order, so two identical requests around a commit could be matched to each other.
- Mutant M24 (reset value of the second delayed priority copy) survives and is waived in `dv/mutants/waivers.tsv`, because the value is overwritten before any request can read it.
