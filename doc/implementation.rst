================================
Arnsberg-FW implementation guide
================================

Arnsberg-FW is built for the ASAP7 PDK with the stock OpenROAD flow, on one
480 MHz clock (a period of 2,083 ps). At full size the block is
3,217,409 cells after synthesis (``make synth``), which is too large
for one synthesis run on a machine with 24 GB and far above the 40,000 cells
that one layout run may hold. You
therefore synthesize it unit by unit at full size, lay it out unit by unit at
reduced sizes, and simulate a gate-level netlist of the whole top at the proof
size. Every run reads the same file list (``rtl/arn_firewall.f``), the same
flow configuration (``syn/config.mk``, one unit selected by ``SYN_UNIT``) and
the same constraint file (``syn/constraint.sdc``).

The flow is found through ``FLOW_HOME``, which must point to the
``flow`` folder of OpenROAD-flow-scripts. Netlists, reports and logs stay in
the build folder (``build/syn``, ``build/pnr`` and ``build/gate`` by default)
and are never committed.

Register files
==============

Every RAM of the design sits behind the wrapper ``arn_ram_1r1w`` (one write
port, one read port, read data registered and held while no read is issued).
By default the wrapper is a flop array. With ``ARN_ASAP7_MACROS`` defined,
which the flow always does, every array above 4,096 bits is built from the
platform's register files, so every run keeps the flow's default
``SYNTH_MEMORY_MAX_BITS`` of 4,096.

Each array is tiled in rows and 64-bit columns of ``fakeregfile_64x64``
when it needs at most 64 words, and of ``fakeregfile_128x64`` otherwise.
Entries of 32 bits or less are packed, a power of two of them to a word, and
written with the macro's bit mask. This relies on the macro keeping the
unwritten bits of a word stable under a masked write, which its LIB does not
state (see the section Known issues of the README).

The Verilog models that the platform ships for these macros have other ports
than their LEF and LIB (one address, ``ce_in``, ``rd_out``). You therefore
simulate the macro build with the models in ``dv/macros/``, which follow the
LIB. They return the old word when the word being read is written in the same
cycle, keep their read data while ``ren_in`` is low, and count such
collisions. ``make top-macros`` builds the top-level testbench with
``ARN_ASAP7_MACROS`` defined on these models and runs the tests ``smoke``
(seed 1), ``random`` (seed 4) and ``latency`` (seed 20). The unit testbench
``ram_macro`` runs nine wrapper shapes, those of the design and a few uneven
depths, against an array model on the same models.

Constraints
===========

Every input and output is timed against a register in a neighbouring unit.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,083 ps (480 MHz)
   * - Maximum input delay, maximum output delay
     - 416.6 ps (20% of the period)
   * - Minimum input delay
     - 416.6 ps
   * - Minimum output delay
     - 0 ps

The minimum input delay equals the maximum because the neighbouring register
launches after the same clock tree, so its output moves only after the tree's
insertion delay and its clock-to-output delay. Only the hold checks of
``make pnr`` use the minimum delays. Before placement ``syn/sta.tcl`` leaves
the reset input out of timing, because its net is buffered only at
placement. The layout flow times it like every other input. No other timing
exception is set.

Synthesis
=========

``make synth`` synthesizes the port, the shared units, the range matcher, the
response merger and the regulators at full size, one after another, and
``make synth-<unit>`` runs one of them or the logger. It is not part of CI.
The range matcher, the merger and the regulators are parts of the port, so
the block is added up from the port and the shared units alone.

.. list-table::
   :header-rows: 1
   :widths: 18 16 26 40

   * - Unit
     - Make target
     - Top module
     - Contents
   * - ``port``
     - ``make synth-port``
     - ``arn_port_syn``
     - One ``arn_port`` with flat ports, and the active region table as inputs
   * - ``shared``
     - ``make synth-shared``
     - ``arn_shared_syn``
     - The registers, the region table, the violation logger and the
       statistics counters
   * - ``range_matcher``
     - ``make synth-range_matcher``
     - ``arn_range_matcher_syn``
     - The two matcher lanes of one port
   * - ``rsp_merger``
     - ``make synth-merger``
     - ``arn_rsp_merger_syn``
     - The response merger of one port
   * - ``logger``
     - ``make synth-logger``
     - ``arn_viol_logger_syn``
     - The violation logger alone, as the layout unit ``logger`` holds it
   * - ``regulator``
     - ``make synth-regulator``
     - ``arn_rate_regulator_syn``
     - The 16 regulators of one port (``arn_rate_regulator``), as the layout
       unit ``regulator`` holds them

The port, the merger and the shared units keep their hierarchy, so
``synth_stat.txt`` in the unit's report folder under ``build/syn/reports``
gives cells and area per module. They are mapped with ABC's area script
(``ABC_AREA``), and the range matcher, the logger and the regulators with the
speed script.
The timing reports (``paths.txt`` and ``endpoints.txt``) are written to
``build/syn/sta/<unit>``. For the port, ``round_trip.txt`` in the same folder
holds the worst path that leaves the range matcher, passes the regulators and
returns to the matcher in the decision cycle, followed by the worst such path
through ``check_valid``, and ``make synth-port`` prints both slacks. The
script fails when it cannot find the matcher, the regulators or the check
nets in the netlist.

``syn/sta.tcl`` times each netlist at the slow corner twice, as it leaves
synthesis and after OpenROAD's ``repair_design -pre_placement`` has buffered
its high-fanout nets. ABC buffers only inside each kept module, so a register
that drives several modules can reach timing with hundreds of loads on one
wire, and the first figure is then set by that slew alone. The buffered
figure is the one you compare with the target. Neither includes wires, so the
target keeps a wire allowance: a worst setup slack of at least 300 ps after
buffering, or zero or more after global placement of the unit at full size
with estimated wires.

.. list-table:: Synthesis at full size, slow corner
   :header-rows: 1
   :widths: 25 15 15 15 15 15

   * - Figure
     - ``make synth-range_matcher``
     - ``make synth-shared``
     - ``make synth-merger``
     - ``make synth-port``
     - ``make synth-logger``
   * - Worst setup slack after buffering
     - +976.8 ps
     - +871.9 ps
     - +392.9 ps
     - +366.5 ps
     - +828.5 ps
   * - Worst setup slack as synthesized
     - +1,075.4 ps
     - +904.9 ps
     - -6,684.6 ps
     - -6,976.2 ps
     - +829.1 ps
   * - Failing endpoints after buffering
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Cells
     - 132,087
     - 259,337
     - 225,990
     - 739,518
     - 26,104
   * - Flops
     - 2,334
     - 55,103
     - 21,153
     - 63,770
     - 3,543
   * - Register files
     - 0
     - 48
     - 250
     - 369
     - 48
   * - Area
     - 14,915 um2
     - 53,617 um2
     - 96,749 um2
     - 188,473 um2
     - 16,702 um2
   * - Worst endpoints
     - Compare-stage registers (``first_hit``, ``first_grant``), from a
       request start page bit through the page compare
     - The ``pslverr`` output, from ``paddr`` through the address decode,
       then the logger's write pointer
     - Write address pins of the context RAM's register files, from the
       registered context write through the fan-out to the macros
     - Write data pins of the merger's context RAM register files, from
       the registered context write through the fan-out to the macros
     - The ``log_threshold_event`` output, from the ``log_threshold`` input
       through the threshold compare, then the write pointer from the valid
       inputs of the violation records

The range matcher, shared and merger columns were measured on the RTL with
address translation (commit 745b807). The merger column comes from
``make synth-merger`` on that RTL, in which the merger's code has changed only
in comments since release 1.0. The port column was measured on the RTL with
the regulators and the deep address queues of the bridge (commit 12d13f9),
in 30 minutes and 4.3 GB, on a machine that ran a CI run beside it. The one
later RTL change bounds the pending write queue by the disposition queue,
which leaves it at 16 entries at full size. Of the port's 369 register files, 336
are 128x64 and 33 are 64x64, and the back stores of the address queues take
32 of the 128x64. The regulator check of the decision cycle, from the
matcher's resolve registers through ``check_valid``, the regulators and
``check_accept`` back to the matcher's decision register, has a slack of
+916.4 ps after buffering, with 1,144.8 ps of data arrival
(``round_trip.txt``). The logger column was measured on the
RTL with translation after the two comment changes of commit 997ca91, with the
192-bit entries on 48 register files. The shared units hold the logger as well,
so its paths are also timed within the shared column.

The block is four ports and the shared units. Added from the unit runs above,
it is 3,217,409 cells, 310,183 flops, 1,524 register files and 807,509 um2.
The shared units gained the REFUSED counters and the regulator window with
the regulators, and ``make synth-shared`` has not been run on that RTL, so
their share of this sum is that of the RTL with translation.

Regulators
==========

Each port holds its ``NumRegulators`` regulators (16) in one module,
``arn_rate_regulator``, beside the range matcher. The matcher looks up and
checks requests through ``arn_rate_if``, the response merger returns each
retired tag with its regulator through ``arn_epoch_if``, and the register
window 0x2000 to 0x27FF reaches it through ``arn_cfg_if``. The register block
passes the whole window on, and ``arn_firewall`` selects the port by address
bits [10:9].

State
-----

Every regulator updates LEVEL and OUTSTANDING in every cycle from its own
settings, so all regulators are read at once and their fields are kept in
flops, not in ``arn_ram_1r1w``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Field
     - Bits
     - Use
   * - ENABLE, PARTITION
     - 1 + 8
     - Lookup
   * - RATE, BURST, LIMIT
     - 17 + 14 + 11
     - Settings of the check and the update
   * - LEVEL
     - 30
     - Bucket level, 16 fraction bits
   * - OUTSTANDING
     - 11
     - Accepted requests not yet retired
   * - REFUSALS
     - 32
     - Refusal count

A regulator therefore holds 124 bits, and the 16 of a port 1,984. The
refusals of the last decision cycle (two valid bits and two 4-bit indices)
and the 32-bit read data add 42 flops, which gives the 2,026 flops that
``make synth-regulator`` reports.

Pipeline
--------

The regulators add no stage to the check pipeline of a port. The lookup sits
in the compare stage of the range matcher (cycle 3 of the stage table in the
interface specification, section Latency and throughput), beside the region
compare. For each lane it compares the request's partition with the 16
regulator partitions and keeps the lowest enabled match, a shallower path
than the page compares of that cycle. The matcher carries the result (a valid
bit and the index) with the request through both resolution stages into the
decision cycle (cycle 5). There the regulator of that index checks the
request's cost, taken from its line count, against its LEVEL, OUTSTANDING and
LIMIT, and ``check_accept`` returns to the matcher in the same cycle. The
matcher turns a permitted request that is not accepted into a refusal with
reason RATE before it registers the decision.

Lanes and update
----------------

The check index, the costs and ``check_valid`` come from the matcher's
decision cycle and settle late, so the check never selects a regulator's
state by index. Each regulator instead judges both lanes on its own, and the
index only enables its result. From its registers it forms, ahead of the
check inputs:

* whether OUTSTANDING is below LIMIT, and whether OUTSTANDING + 1 is,
* LEVEL + RATE, at 31 bits so that it cannot wrap,
* the spill, which is LEVEL + RATE above BURST in whole beats, rounded up.

When the index decodes to the regulator, the regulator compares its whole
beats of LEVEL with lane A's cost, lane B's cost and the sum of both. These
give three local results: lane A, lane B alone, and lane B behind lane A with
OUTSTANDING + 1. Lane B takes the pair result only when the same regulator
accepts a valid lane A. That happens only when both indices name it, so no
compare of the two indices is needed. ``check_accept`` of each lane is the OR
of the regulators' results.

Each regulator computes min(LEVEL - *C* + RATE, BURST) in every cycle, where
*C* is the cost it accepts. LEVEL - *C* + RATE is above BURST exactly when
the spill is above *C*, so a compare of the spill with a 3-bit cost replaces
the compare of full levels. Below BURST the new level is LEVEL + RATE less
*C* whole beats, which changes only the integer bits and cannot wrap, because
the check keeps *C* within LEVEL. The regulator forms four such values, for
no charge, lane A's cost, lane B's cost and both costs. Only the gates that
pick one of these by the lane results and ``check_valid`` lie between the
valids and the state flops. The charge and the clamp are one step, so a
level clamped to a lowered BURST can never fall below the cost of an
accepted pair.

A write that lowers BURST clamps LEVEL in the update of its own access cycle.
The written regulator then also compares its spill over the written BURST
with *C* and takes the written BURST as its cap, so LEVEL ends the cycle at
min(LEVEL - *C* + RATE, new BURST) without a further compare. A level above
the old BURST is above the lowered one too, so the two spill tests are ORed.
They must not be selected by the write decode, because synthesis then shares
their subtracts behind the select and puts the decode in front of the
subtract and the compare. The spill over the written BURST is a 16-bit
subtract from the registered LEVEL + RATE, so the write data never passes
through an adder of the full level. Each regulator decodes the write
against its own settings, apart from the PSLVERR logic of the window, so the
clamp does not wait on the read data select. A raised BURST needs no clamp. A
write that sets ENABLE while it is clear loads LEVEL with BURST instead of the
update.

Refusals are registered with their indices and counted one cycle later.
STATS_CLEAR clears every regulator's REFUSALS at the end of its access cycle.

Timing after synthesis
----------------------

The figures below are from ``make synth-regulator`` at full size on the RTL
of commit 67bf973, timed as described under Synthesis above.

.. list-table:: Regulators of one port (``make synth-regulator``)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Worst setup slack after buffering
     - +328.1 ps, meeting the 300 ps allowance
   * - Worst setup slack as synthesized
     - +489.1 ps
   * - Failing endpoints after buffering
     - 0
   * - Cells
     - 32,845
   * - Flops
     - 2,026
   * - Area
     - 3,975 um2

The worst path runs from ``cfg_wstrb[0]`` through a chain of 14 buffers and
an inverter (432 ps) that spreads the strobe to the 16 regulators, then
through 22 cells (15 gates and 7 buffers) of the write decode and update of
regulator 4 into bit 6 of its LEVEL. All 20 paths that ``paths.txt`` reports
start at ``cfg_wstrb[0]``. The 200 endpoints that ``endpoints.txt`` lists are
LEVEL flops from +328.1 ps to +475.6 ps, so every OUTSTANDING flop and both
``check_accept`` outputs have at least 475.6 ps.

Layout
======

``make pnr`` places and routes nine layout units, each at most 40,000 cells
after synthesis and each at reduced sizes where its full size is larger. It
runs them in the order of the table below, and ``make pnr-<unit>`` runs one.
It is not part of CI. The cell counts are those printed by the synthesis step
of ``make pnr-<unit>``. Every unit whose code has changed since release 1.0
was laid out on the RTL with address translation: ``translate_small``,
``matcher_small``, ``table_small``, ``tracker_small`` (whose decisions carry
the translation fields), ``bridge`` (whose queue record types moved to the
package) and ``logger`` (192-bit entries). On the RTL with regulators
``regulator``, ``table_small``, ``tracker_small``, ``matcher_small`` and
``bridge`` have been laid out. The
figures of ``merger_small`` and ``receive`` come from the release 1.0 RTL, and
both changed for the regulators: the merger carries each request's regulator
to its retire event, and the receive unit returns a flit's credit as the flit
leaves the head. Neither has been laid out on the RTL with regulators.

.. list-table::
   :header-rows: 1
   :widths: 14 20 36 18 12

   * - Unit
     - Top module
     - Contents
     - Sizes
     - Cells after synthesis
   * - ``merger_small``
     - ``arn_rsp_merger_syn``
     - The response merger of one port with every ``arn_merger_*`` module,
       and its read data buffer on 16 ``fakeregfile_64x64``
     - 8 tags, 8 fault slots, 8 read lines, 2 order-list sets of 2 ways,
       2 overflow entries
     - 26,618
   * - ``logger``
     - ``arn_viol_logger_syn``
     - The violation logger with its eight banks, on 48
       ``fakeregfile_128x64`` for the 192-bit entries
     - Full size
     - 26,104
   * - ``table_small``
     - ``arn_shared_table_syn``
     - The registers with the regulator window, the region table and the
       statistics counters
     - 8 regions, 4 windows, 16 regulators per port
     - 34,690
   * - ``receive``
     - ``arn_flit_rx_syn``
     - ``arn_flit_rx`` with its receive buffer on 17 ``fakeregfile_64x64``,
       and ``arn_hdr_unpack``
     - Full size
     - 10,543
   * - ``matcher_small``
     - ``arn_range_matcher_syn``
     - The two matcher lanes of one port, ``arn_range_matcher`` with
       ``arn_src_check``
     - 16 regions
     - 18,869
   * - ``tracker_small``
     - ``arn_req_tracker_syn``
     - The request tracker of one port with its decision queue, free lists,
       output stage and tag state (``arn_tracker_*``)
     - 32 tags, 32 fault slots, 32 read lines
     - 37,249
   * - ``bridge``
     - ``arn_axi_bridge_syn``
     - The AXI5 bridge of one port with ``arn_bridge_queue``,
       ``arn_bridge_addr_queue`` and ``arn_bridge_wdata``, its write data
       buffer on 16 ``fakeregfile_64x64`` and the back stores of its address
       queues on 8 more
     - 128 tags, write data buffer at full size
     - 28,547
   * - ``translate_small``
     - ``arn_addr_translate_syn``
     - The two translation lanes of one port (``arn_addr_translate``), with
       the windows, the translation enable and the table epoch driven from
       its pins
     - 16 windows
     - 9,116
   * - ``regulator``
     - ``arn_rate_regulator_syn``
     - The regulators of one port (``arn_rate_regulator``) with their lookup,
       check, update and register window
     - Full size
     - 32,845, from ``make synth-regulator``, which runs the same synthesis

Every module of ``rtl/arn_firewall.f`` is in at least one unit, apart from the
package, the interfaces, and ``arn_port`` and ``arn_firewall``, which connect
the units. The boundary registers of ``arn_port`` (violation records and
statistics events) are in no unit.

Configuration
-------------

Every unit is placed at a ``CORE_UTILIZATION`` of 40 and a ``PLACE_DENSITY``
of 0.5, with a 2 um halo around each register file, and is timed at the WC
(slow) and BC (fast) corners. Hold is repaired after clock tree synthesis and
after global routing to a margin of 40 ps (``HOLD_SLACK_MARGIN``), because the
routed clock wires reach the register files later than the estimates of those
steps. The margin was added after the first ``receive`` run below. Five units
differ:

- ``merger_small`` and ``logger`` use a 5 um halo, at a ``CORE_UTILIZATION``
  of 30 and 25. Every register file has its signal pins on one edge on M4, so
  the nets of two facing macros leave through the same channel, and a 2 um
  halo leaves channels too narrow for them. ``logger`` also lets hold repair
  after clock tree synthesis place buffers up to 40% of the instances
  (``syn/hold_buffers.tcl``), because its 48 register files need about 12,000
  hold buffers for the 40 ps margin, and at the tool's limit of 20% its first
  layout on the RTL with translation stopped with 10,300 placed and a hold
  slack of -21.2 ps left unrepaired.
- ``bridge`` uses a 5 um halo at a ``CORE_UTILIZATION`` of 25. At 40% and
  2 um, the full-size bridge of an earlier RTL (36,831 cells after synthesis
  and 16 register files) overflowed global routing across the whole die on
  the wide data buses to its pins. The unit at 128 tags holds 24 register
  files and keeps these settings.
- ``matcher_small`` uses a ``CORE_UTILIZATION`` of 20, because its 3,114
  inputs and outputs need a longer die edge. The pin placer keeps two tracks
  between pins, and at 40% the edge holds about 3,100. At 20% it offers 4,512
  pin positions.
- ``translate_small`` uses a ``CORE_UTILIZATION`` of 15 for its 2,923 inputs
  and outputs, which are mostly the 16 windows and their keep masks. At 40%
  its die edge would hold about 2,300 pins at the same spacing, and at 15% it
  holds about 3,700.

Reduced sizes
-------------

The reduced sizes keep some critical paths at their full-size depth and
shorten others. Note these when you read the results.

- The merger keeps the structure of its pick, whose number of sources does
  not depend on the sizes, and its 1,024-bit flit packing. The slot and
  order-list indices are 4 and 1 bits wide instead of 11 and 8, and the slot
  and order-list RAMs are flops, not register files. The path from the pick to
  the context RAM read ports is therefore shallower here than in the block.
- The table unit keeps the APB decode and the commit logic, but the region
  table and the register read multiplexer hold 8 regions instead of 128.
- The receive unit holds the receiver and the unpacker together, because the
  unpacker decodes the receiver's head register with no register in between.
- The matcher keeps the per-region compare of page, source range, partition
  and permissions, but it resolves 16 regions in four groups of four instead of
  128 in eight groups of 16.
- The tracker keeps its two lanes, its decision queue of 16 and its output
  stage. Its tag, fault-slot and read-line indices are 5 bits wide instead of
  10, 11 and 10, so the per-tag counters are read by response tag through 5
  multiplexer levels instead of 10. Its read-line free list and the line sets
  of its tag state are flops, where the full size puts them in register files.
- The translation unit keeps the per-window compare of page, partition and
  straddle for both lanes, but picks the lowest hit among 16 windows instead
  of 64. Its lowest-hit chain therefore takes 4 doubling steps instead of 6,
  and its window select is an OR of 16 terms instead of 64.
- The bridge is built for 128 tags instead of 1,024, so that one layout run
  can hold it. At 1,024 tags the back stores of its address queues add 32
  register files of 128x64 to the 16 of its write data buffer, and the
  full-size layout with those 16 alone peaked at 22.3 GB of memory. The write
  data buffer (64 flits) and the disposition queue keep their full size. The
  AXI IDs are 7 bits wide instead of 10, and each address queue holds 130
  entries instead of 1,026, with a back store of two banks of 64 words on
  ``fakeregfile_64x64`` instead of 512 words on ``fakeregfile_128x64``. A
  back store read therefore passes no row select after the register files,
  where the full size selects one of four rows, and the room flags that form
  the issue ready compare 8-bit counts instead of 11-bit ones.
- The logger and the receive unit are placed at full size.

Four handshakes of a port cross a unit boundary with no register. The layouts
time each in two parts against the boundary delays:

- The receiver's head select feeds the bridge's write data buffer, and the
  bridge's write data ready steers the receiver's head register.
- The tracker's issue valid depends on the bridge's issue ready in the same
  cycle.
- The tracker's allocation valid depends on the merger's allocation ready in
  the same cycle.
- The regulator check leaves the matcher's decision cycle on ``check_valid``,
  the index and the costs, passes the regulators and returns on
  ``check_accept`` to the matcher's decision register in the same cycle. It
  crosses the boundary between ``matcher_small`` and ``regulator`` twice, and
  only ``make synth-port`` times it as one path.

Results
-------

A unit above 40,000 cells stops after synthesis. When every unit has
finished, ``syn/layout_summary.py`` prints one row per unit from the flow's
reports. The slacks and the routed net count come from
``syn/signoff.tcl``, which the flow runs after its final extraction. It times
each corner in its own OpenROAD process (``syn/corner_signoff.tcl``) that
reads only that corner's libraries, the final ODB and SDC and the extracted
SPEF. The slacks of the flow's run with both corners are logged beside them,
but not reported. The target fails on a missing report or figure, on a report
older than the unit's synthesis, on an unparsed line, on an unrouted net, on a
routing DRC violation, on negative setup or hold slack at either corner and on
a unit above 40,000 cells.

.. list-table:: Layout results (``make pnr-<unit>``, read by ``syn/layout_summary.py``)
   :header-rows: 1
   :widths: 16 9 9 9 11 9 9 9 9 10

   * - Unit
     - Cells
     - Area (um2)
     - Utilization
     - Routed nets
     - DRC violations
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``merger_small``
     - 34,900
     - 7,688
     - 31.9%
     - 30,862 of 30,862
     - 0
     - +348.5 ps
     - +83.0 ps
     - +1,032.5 ps
     - +36.1 ps
   * - ``logger``
     - 63,490
     - 19,072
     - 28.1%
     - 49,784 of 49,784
     - 0
     - +323.3 ps
     - +80.9 ps
     - +890.2 ps
     - +38.5 ps
   * - ``receive``
     - 13,972
     - 5,568
     - 41.7%
     - 14,440 of 14,440
     - 0
     - +463.6 ps
     - +96.1 ps
     - +1,018.0 ps
     - +32.4 ps
   * - ``matcher_small``
     - 24,090
     - 2,816
     - 23.1%
     - 25,094 of 25,094
     - 0
     - +776.5 ps
     - +72.9 ps
     - +1,055.7 ps
     - +39.4 ps
   * - ``table_small``
     - 38,321
     - 5,204
     - 43.2%
     - 37,244 of 37,244
     - 0
     - +521.8 ps
     - +93.2 ps
     - +884.6 ps
     - +43.9 ps
   * - ``tracker_small``
     - 40,328
     - 5,503
     - 42.5%
     - 39,724 of 39,724
     - 0
     - +392.9 ps
     - +81.6 ps
     - +1,170.8 ps
     - +40.6 ps
   * - ``bridge``
     - 50,845
     - 10,888
     - 28.7%
     - 45,611 of 45,611
     - 0
     - +496.4 ps
     - +103.0 ps
     - +987.6 ps
     - +44.8 ps

   * - ``translate_small``
     - 12,701
     - 1,400
     - 18.0%
     - 13,927 of 13,927
     - 0
     - +432.7 ps
     - +252.6 ps
     - +1,061.9 ps
     - +142.5 ps
   * - ``regulator``
     - 32,452
     - 3,967
     - 40.1%
     - 31,116 of 31,116
     - 0
     - +180.1 ps
     - +103.5 ps
     - +685.7 ps
     - +48.2 ps

``regulator`` holds the 16 regulators of one port at full size and meets
every layout condition on its first run, on the RTL with regulators (commit
189b26c), in 29 minutes, 18 of them in detailed routing, with five threads
while testbench builds, three of them top-level, used the other three cores. It has 32,845 cells after
synthesis, and detailed routing peaked at 10.5 GB of memory. Its worst setup
path at WC runs from an outstanding count through the limit compare to the
lane B accept output (``check_accept[1]``), which meets the output delay of
the unit boundary.

``merger_small`` meets every layout condition at 30% utilization with a
5 um halo, on its third completed run, which took 86 minutes, 57 of them in
detailed routing, on eight cores that unit builds and proofs also used. It has
26,618 cells after synthesis. Clock tree synthesis placed 228 hold buffers for
the 40 ps margin and global routing 5 more. Detailed routing peaked at 15.3 GB
of memory. Its figures come from each corner timed alone. The flow's run with
both corners gave the same WC figures and +1,042.2 ps setup and +32.0 ps hold
at BC.

``receive`` meets every layout condition with the 40 ps hold margin, which
placed 41 hold buffers at clock tree synthesis and 29 after global routing.
Its detailed routing was stopped once by the kernel's out-of-memory killer,
when a CI run was building the top-level testbench beside it, and was started
again from the saved global route. It then took 24 minutes. Its first run,
without the margin, routed with the same cell count before hold repair (13,918
cells), no DRC violation and positive setup slack, but missed hold at BC by
11.1 ps on two write address pins of one receive-buffer register file. That
path runs from the write pointer register straight to ``waddr_in``, and the
register file's clock arrived 174.7 ps after the edge through a leaf net with
51 ps of routed wire, against the macro's hold time of 50 ps, where the global
route had estimated +1.6 ps.

``matcher_small`` meets every layout condition on the RTL with regulators
(commit 678e05a, whose matcher files are those of the final RTL), with the
regulator lookup and check ports at its boundary, in 23 minutes, 15 of them
in detailed routing, with eight threads while unit builds ran beside it. It
has 18,869 cells after synthesis, and detailed routing peaked at 11.6 GB of
memory. Its run on the RTL with address translation had met every condition
as well, with +762.5 ps setup at WC and +36.7 ps hold at BC, and its release
1.0 run with +743.7 ps setup at WC and +33.3 ps hold at BC.

``table_small`` meets every layout condition on the RTL with regulators
(commit 189b26c), whose register file holds the regulator window and the
REFUSED counters, in 36 minutes, 26 of them in detailed routing, with five
threads while testbench builds and simulations used the other three cores. It has 34,690
cells after synthesis, and detailed routing peaked at 12.7 GB of memory. Its
run on the RTL with address translation, with 33,777 cells after synthesis,
had met every condition as well, with +534.9 ps setup at WC and +40.8 ps hold
at BC, and its release 1.0 run, without windows, with +586.0 ps setup at WC
and +47.9 ps hold at BC.

``tracker_small`` meets every layout condition on the RTL with regulators
(commit 9198ef9), whose records carry the regulator of each request and whose
fault slots are 2,048 at full size, in 52 minutes, 34 of them in detailed
routing, on eight cores that builds and simulations also used, with 37,724
cells after synthesis. Its figures come from each corner timed alone, and
detailed routing peaked at 12.5 GB of memory. Its run on the RTL with address
translation had met every condition as well, with 37,249 cells after
synthesis, +389.2 ps setup at WC and +39.2 ps hold at BC, and its release 1.0
run with +391.0 ps setup at WC and +39.4 ps hold at BC.

``bridge`` meets every layout condition at 25% utilization with a 5 um halo,
built with 128 tags and deep address queues (commit 35e2591, whose RTL is the
final RTL), in 45 minutes, 24 of them in detailed routing, with eight threads
while testbench builds and simulations used the machine beside it. It has
28,547 cells after synthesis and 24 register files. Clock tree synthesis
placed 7,727 hold buffers for the 40 ps margin and global routing 2 more, and
the cell count after layout also includes the buffers that the larger die
needs. Its figures come from each corner timed alone. Detailed routing peaked
at 21.6 GB of memory, so nothing else of size can run beside it on a machine
with 24 GB. A first run, with a front of 16 entries per address queue and a
pending write queue of 72 (commit f1191f5), had 42,374 cells after synthesis,
above the limit, and stopped there. The full-size bridge on the RTL with address translation had
met every condition as well, with 36,759 cells after synthesis, +459.2 ps
setup at WC and +32.7 ps hold at BC. Its release 1.0 layout, with +411.0 ps setup at WC
and +50.3 ps hold at BC, was made before the last change of the bridge for
that release (the WRAP burst of an AtomicCompare aligned only to half its
length), so it did not hold the release 1.0 RTL. An earlier run at 40% with a
2 um halo met every condition after clock tree synthesis but overflowed in
global routing across the whole die and was stopped there.

The BC figures of ``receive`` in the table come from its routed result timed
again with each corner alone, after the layout had been signed off with the
flow's run with both corners. That run misses two effects.
The fast RVT library of the platform (``asap7sc7p5t_SIMPLE_RVT_FF_nldm_250407``)
gives the XOR2, XNOR2 and HAxp5 cells an unconditional non-unate arc from
each input beside the conditional arcs, and the slow library has only the
conditional ones. OpenSTA warns about this (STA-1111) and builds its timing
graph from the slow cells, which are read first, so the extra arcs are never
timed at BC. The flow also reads the extracted SPEF once for both corners, and
BC is then timed with the net loads of WC. Timed alone at BC with
``SIGNOFF_CORNER=BC syn/corner_signoff.tcl``, the routed ``receive`` has a
hold slack of +32.4 ps instead of +29.1 ps and a setup slack of +1,018.0 ps
instead of +1,059.5 ps. Its WC figures do not change. The BC hold slack of
its 4,172 endpoints changes by between -6.8 and +14.2 ps, so the run with both
corners was optimistic at 1,043 of them. The extra arcs alone lower the hold
slack of 4 endpoints, which have 80 to 110 ps of slack, by up to 5.1 ps. No
XOR or XNOR cell lies on the 100 worst BC hold paths, and 10 of the unit's 85
lie on the 1,678 paths within 50 ps of the worst.

``translate_small`` meets every layout condition on its first run, which
took 15 minutes, 9 of them in detailed routing, on eight cores beside unit
builds, with 9,116 cells after synthesis. Detailed routing peaked at 8.5 GB of
memory. It was laid out on the RTL with address translation.

``logger`` meets every layout condition at 25% utilization with a 5 um halo
on the RTL with address translation, with 26,104 cells after synthesis and
48 register files, on the second attempt at that RTL. The first stopped in
clock tree synthesis, where hold repair reached the tool's limit of 20% of the
instances with 10,300 buffers placed and -21.2 ps of hold slack left. With the
limit at 40%, clock tree synthesis placed 11,983 hold buffers for the 40 ps
margin and global routing 5 more. Detailed routing with eight threads was
stopped by the kernel's out-of-memory killer at 24.3 GB, and was started
again from the saved global route with four threads and 8 GB of swap space
added to the machine. It then took 69 minutes, with a peak of 24.3 GB, and the
whole layout about 90 minutes. Nothing else can run beside it on a machine
with 24 GB. The cell count after layout includes the hold buffers and the
cells that the larger die needs. Its figures come from each corner timed
alone. The release 1.0 layout, with 128-bit entries on 32 register files and
19,042 cells after synthesis, had met every condition as well, with +178.1 ps
setup at WC and +39.5 ps hold at BC.

The worst setup path of ``logger`` at WC starts at a read pointer register
(``read_ptr``) and runs through the row and bank multiplexers of the log
banks to the ``log_oldest`` output. After routing, the clock reaches that
register 392.6 ps after the edge, and the path takes 950.5 ps from its clock
pin, against an output delay of 416.6 ps that is measured from the ideal edge.
The slack is +323.3 ps. The launch latency is charged to the path only at the
unit boundary. In the block, ``log_oldest`` feeds the register read
multiplexer of ``arn_regs`` on the same clock tree, and ``make synth-shared``,
which holds both, times that path within its worst slack of +871.9 ps on the
RTL with translation.

Gate-level netlist
==================

``make gate-netlist`` synthesizes ``arn_firewall`` with Yosys
(``syn/gate.tcl``) into ``build/gate``. The sizes are those of the formal
proofs (8 regions, 4 translation windows, 8 tags, 8 fault slots, 8 read lines,
2 order-list sets of 2 ways with 2 overflow entries, write data buffers of 4,
decision queues of 8),
except that the receive buffers keep their full depth of 64 flits. The
top-level testbench's link starts with 64 credits and treats ``rx_ready`` low
while it holds credits as an error, so it cannot drive shallower buffers.

Everything below the port, and the shared units in the top, are flattened and
mapped onto the ASAP7 RVT cells, with the register files as black boxes.
``arn_port`` stays one module that the top instantiates four times. Yosys
elaborates each port as its own module, because ``PortIndex`` differs, but
``PortIndex`` only selects the port's own slice of two region table outputs.
These are the identity bus (``ident``, read by the range matcher) and the
translation enables (``translate_enable``, read by the translation stage). The
translation windows are shared by all ports and are not selected by port. The
script maps all four instances onto the module of port 0 and rotates both
buses at each instance, so that each port finds its own identity and
translation enable where port 0 reads them. Any further table bus member
that the RTL selects by ``PortIndex`` must be added to the script's list of
rotated members, or ports 1 to 3 of the netlist will read the state of port 0.
The test ``xlat_ports`` of ``make gate-smoke`` fails on such a netlist for
the identity and the translation enables, but it would not notice a new
member.

The regulator window is steered by address bits [10:9] in ``arn_firewall``,
outside the port, and each port instance is connected to a window of its
own. The test ``reg_ports`` of ``make gate-smoke`` fails when the traffic of
a port is governed by the regulators written for another port, or when a
register access reaches the regulators of another port.

.. list-table:: Netlist (``make gate-netlist``, RTL with regulators and deep address queues, commit 2175f86)
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part
     - Standard cells
     - Flops
     - Register files
   * - ``arn_port``, each of four
     - 98,590
     - 20,248
     - 33
   * - ``arn_firewall`` outside the ports
     - 43,432
     - 9,833
     - 48
   * - Whole top
     - 437,792
     - 90,825
     - 180

Two netlists are written. ``arn_firewall.v`` holds the cells.
``arn_firewall_sim.v`` replaces each cell by the function of its LIB entry,
because Verilator cannot run the user-defined primitives of the platform's
cell models.

``make gate-xcheck`` runs ``dv/gate/arn_gate_xcheck_tb.sv`` in Icarus Verilog
on ``arn_firewall.v`` with the platform's RVT cell models and the register
file models of ``dv/macros/``. Every flop and register file starts at X. The
testbench holds reset for 4 cycles with every input idle and every downstream
ready high, and then checks in each of the next 200 cycles that none of the 43
control outputs (every valid, ready and credit output of the four ports,
``pready``, ``pslverr`` and ``irq``) is X or Z.

``make gate-smoke`` builds the top-level testbench on ``arn_firewall_sim.v``
and runs the tests listed in ``GATE_TESTS`` in Verilator, with random initial
state. The target fails when any of them fails.

.. list-table:: Tests of ``make gate-smoke``
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Seed
     - Stimulus
   * - ``smoke``
     - 1
     - 300 requests on port 0 under a permissive table, without translation
   * - ``xlat_ports``
     - 910
     - 150 requests on every port in each of two phases, with every port
       given its own identity range and its own pair of translation enables
   * - ``reg_ports``
     - 925
     - 200 requests on every port in each of two phases, with regulators 0
       and 1 of every port given their own partitions, rates, bursts and
       limits

``xlat_ports`` checks the rotation of the identity bus and the translation
enables. Its four windows cover part of the traffic pages, and its regions
permit translated pages but only reads of untranslated ones. The ports accept
the source ranges 0x000 to 0x2FF, 0x100 to 0x3FF, 0x000 to 0x1FF and 0x200 to
0x3FF, and port 3 also bars partition 1. The translation enables of ports 0 to
3 are 1, 1, 0, 0 in the first phase and 1, 0, 1, 0 in the second. A port that
reads the identity or the enable of another port is therefore answered
differently for some of its requests. At the end the test compares the answer
of every request at the ports (status, reason and the page of its first AR or
AW) with the reference model under the request's own port, and it names any
other port whose enable or identity would give the answer seen. The reference
model also tells, for every port and every other port, which answers would
have changed with the other port's enable and, separately, with its identity.
The test fails unless each of these 24 substitutions changes at least one
answer that matches the model. It also fails unless every port showed a
SOURCE or PARTITION denial, a port that translates in some phase showed a
translated permit and a TRANSLATE denial, and a port with translation off in
some phase showed an untranslated permit. These reach conditions add no
passed check. The check counts below were measured with an earlier version
of the test, which counted the model's substitutions as passed checks, and
have not been measured again.

``reg_ports`` checks the regulator window of each port and the traffic that
each port's regulators govern. At the netlist size a port has two
regulators, and the test sets both on every port. Ports 0 to 3 govern
partitions 1 and 2, 2 and 3, 3 and 1, and 4 and 2 in the first phase, and 3
and 4, 1 and 2, 2 and 4, and 1 and 3 in the second. The rates, bursts and
limits of a regulator index differ from port to port, and every port sends
random requests on partitions 0 to 4. The regulator model checks the answer
of every request, the PSLVERR of every regulator write and every read of a
regulator word, which the test reads on every port after the settings,
while the traffic runs and at idle. At the end the test compares REFUSALS
of each regulator and REFUSED of each port with the refusals answered.

For every port and every other port, the test then replays the port's
requests with the regulator writes of the other port, up to the first
request whose refusal would differ. Until that request every answer and
every retire is the one seen, so the replay is exact up to it. The test
fails unless each of the 12 substitutions changes an answer. The regulator
model also counts, for every read, the other ports whose same word holds
another value in that cycle, and the test fails unless, for every pair of
ports, some read of the settings and some read of LEVEL, OUTSTANDING or
REFUSALS differs. These reach conditions add no passed check.

The build differs from the RTL build in these points:

- The netlist takes no parameters, so the testbench passes its sizes with
  ``-G`` and the parameter overrides of its ``arn_firewall`` instance are
  accepted without a match (``-Wno-PINNOTFOUND``).
- With ``ARN_GATE_NETLIST`` defined, the logger and statistics models read the
  violation records and statistics events under the escaped names that Yosys
  keeps in the top of the netlist (``\viol[0].valid``).
- ``dv/gate/arn_gate.vlt`` keeps Verilator from inlining ``arn_port``, so the
  port is compiled once.
- The build has no coverage, its C++ is compiled without optimization, and the
  bound checker modules are left out, because the netlist has no modules to
  bind them to.

The testbench's own checks are unchanged.

.. list-table:: Gate-level runs on the RTL with regulators and deep address queues (commit 2175f86), on three cores beside an eight-core CI run
   :header-rows: 1
   :widths: 34 40 26

   * - Run
     - Wall time
     - Result
   * - ``make gate-netlist``, ``make gate-xcheck`` and ``make gate-smoke``
     - 12 min 16 s in all
     - 437,792 cells
   * - ``make gate-xcheck``
     - (in the above)
     - 43 outputs known in each of 200 cycles
   * - ``make gate-smoke``, ``smoke``
     - 6.9 s
     - Passed, 7,910 checks, 300 of 300 requests answered
   * - ``make gate-smoke``, ``xlat_ports``
     - 8.0 s
     - Passed, 21,860 checks, 1,200 of 1,200 requests answered
   * - ``make gate-smoke``, ``reg_ports``
     - 16.2 s
     - Passed, 42,788 checks, 1,600 of 1,600 requests answered, 289
       accepted and 316 refused by the regulators, 1,240 regulator reads
       checked

No step took more than 4.3 GB of memory. On the RTL with translation the
netlist had 445,207 cells, and ``smoke`` and ``xlat_ports`` passed with 6,331
and 15,204 checks.

Each check was shown to fail once on a deliberate test bug, on the netlist of
an earlier RTL. Run against a
stand-in top whose ``pslverr`` stays X, the ``make gate-xcheck`` testbench
reported all 200 cycles as failing. With bit 0 of the response flit of port 0
inverted in a copy of ``arn_firewall_sim.v``, the ``make gate-smoke`` build
reported responses that differ from the model from cycle 83 on, and with the
cycle watchdog at 4,000 cycles (``+max_cycles=4000``) 908 of its 4,555 checks
failed.

``xlat_ports`` was also run on the RTL top-level testbench built with the
sizes of ``GATE_TB_PARAMS``, where it passed with 14,381 checks in 2,316
cycles and 0.4 CPU seconds. Note that this build keeps the full-size
order-list overflow, because the testbench has no parameter for it. Three
copies of the RTL with a wrong select, each built like the netlist testbench
without the bound checker modules, made it fail from cycle 296 on.

.. list-table:: ``xlat_ports`` seed 910 on RTL copies with a wrong select
   :header-rows: 1
   :widths: 60 20 20

   * - Wrong select
     - Checks passed
     - Checks failed
   * - Translation stage reads the enable of port 0
     - 12,688
     - 1,390
   * - Range matcher reads the identity of port 0
     - 14,024
     - 1,695
   * - Both read port (4 - ``PortIndex``) mod 4, so ports 1 and 3 swap
     - 13,354
     - 1,058

``reg_ports`` was added after the gate-level runs above and has not been run
on a netlist. On the RTL top-level testbench built with the sizes of
``GATE_TB_PARAMS`` and without the bound checker modules, it passed with
40,837 checks in 4,891 cycles, in 0.9 and 1.3 CPU seconds in two runs.
Scaled by the ratio of the netlist run of ``xlat_ports`` to its RTL run, its
netlist run is estimated at about 7 to 10 s. Three copies of the RTL with a wrong regulator window
select, built the same way, made it fail (Arnsberg-FW verification guide,
section Deliberate test bugs in the top-level tests).
