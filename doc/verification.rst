==============================
Arnsberg-FW verification guide
==============================

Arnsberg-FW is checked against the interface specification at three levels.
The hardest units have testbenches of their own, the whole block runs in a
class-based top-level testbench whose transaction-level reference model
predicts every response, AXI transfer, log entry and counter, and SymbiYosys
proves the block's ordering and ownership rules on one port at small sizes.
The concurrent assertions on handshakes, FIFOs and invariants sit in bound
checker modules (``rtl/*_checker.sv``, listed in ``rtl/arn_checkers.f``),
which are bound in every simulation. One-line RTL faults (mutants) show which
faults the tests catch. The testbench, its top-level measurements and the
cover points are described in the test plan.

Running the tests
=================

``make test`` builds and runs every unit testbench under ``dv/unit/`` and every
top-level test of ``dv/tb/tests.txt`` (one test name and seed a line), with
assertions on and random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``). The top-level build starts first, the unit
testbenches are built and run beside it, and the top-level tests then run one
per job, those with long traffic runs first. ``JOBS`` sets the number of jobs
(every core by default). Each test reports its progress, its wall and CPU time
and its verdict, and the target ends with a list of the failures. A test
passes only when it exits without error and its log holds a summary line
with at least one passed check and none failed. A missing test list or a line
of it without a seed fails the target.

Every run of the target has a wall-clock limit, from the first line of
``dv/time_limits.txt`` whose pattern matches the run's name (``top-build``,
``unit-<name>`` or ``top-<test>-<seed>``). A run that reaches its limit is
stopped, its log ends with a line that starts with TIMEOUT and names the limit,
and it fails the target. A run without a matching line fails as well, and a
missing list or a line of it without a whole number of seconds fails the
target before anything runs. The limits were set from runs on the shared
8-core machine, one or two at a time, at a load average of 9 to 20:

.. list-table::
   :header-rows: 1

   * - Run
     - Measured wall time
     - Limit
   * - ``top-build``
     - 282 s with two jobs at a load of about 8, 1,823 s at about 20
     - 2,400 s
   * - Unit testbench with its build
     - 87 to 155 s for ``axi_bridge``, ``flit_rx``, ``hdr_unpack`` and
       ``ram_macro``. The ``rsp_merger`` build reached 900 s once beside a
       top-level build at a load of 20 to 25.
     - 1,800 s
   * - ``log_flood`` and ``intake_one_line``
     - 393 s and 420 s
     - 1,200 s and 1,260 s
   * - ``log_drain``
     - 39 s
     - 180 s
   * - The other tests of the long list in ``dv/run_tests.sh``
     - not measured one by one
     - 1,200 s
   * - ``reg_ports``
     - 2.1 s in ``make top-run`` at a load of about 15
     - 60 s
   * - ``reg_throughput``
     - 140 s alone at a load of about 5, 391 s at about 14
     - 1,200 s
   * - ``reg_conformance``, ``reg_no_overpolicing`` and ``reg_isolation``
     - 106 s, 108 s and 86 s in ``make test``, 286 s, 204 s and 257 s at a
       load of about 14
     - 900 s
   * - ``reg_isolation_handshake``
     - 45 s in ``make top-run`` at a load of about 10
     - 900 s
   * - ``reg_corners`` and ``reg_registers``
     - 8 s and 11 s in ``make test``, 43 s and 56 s at a load of about 14
     - 300 s
   * - ``reg_reset``, ``reg_latency``, ``reg_commit`` and ``repeated_rtags``
     - at most 2 s in ``make test``, at most 17 s at a load of about 14
     - 120 s
   * - Every other top-level test
     - at most 24 s (``order_full_churn``) in the 13 runs measured
     - 120 s

The other tests of the long list run shorter than ``log_flood`` in the order
that ``make test`` prints, so they take its limit, except the regulator tests,
which have lines of their own. Give a new test that runs longer than about
30 s a line of its own. The limits of the regulator tests and
``repeated_rtags`` are at least three times their time in a ``make test`` run
with three jobs at a load average of 13 to 25, so that they hold on two cores.
That run stopped ``reg_throughput`` at the old limit of 120 s with 118 CPU
seconds spent.

You can run one unit testbench with ``make unit-<name>`` and one top-level test
with ``make top-run TEST=<name> SEED=<seed>``. Pass ``BUILD=<folder>`` to keep
your builds apart from others.

A run named in ``dv/known_failures.txt`` (``top-<test>-<seed>`` or
``unit-<name>``) is expected to fail. Its failure is reported but does not fail
``make test``, and a listed run that passes fails the target, so that the list
is updated. Every listed run appears in the section Known issues of the
README.

A test draws the same stimulus on the same seed whether the simulator was
built with coverage or with ``COVERAGE=0``, so you can repeat a failing run of
``make test`` in a build without coverage, which runs faster. This holds only
while every random draw of a testbench keeps its place in the C++ code that
Verilator writes, and Verilator 5.052 does not ensure that. It treats a draw
like any other value, and the coverage counters change which of its
optimizations apply:

- A call of a drawing function on the right of ``&&`` or ``||`` is made even
  when the left side decides the result, in the build without coverage.
- A draw in an arm of ``?:``, or in an if, can be moved past other draws when
  Verilator merges it with a later ``?:`` or if of the same condition, in
  either build. In ``random_request`` of the flit source the build with coverage drew the
  request kind after the source, partition, stream and ordering, where the
  build without coverage drew it first.
- A ``?:`` that draws into a field straddling two 32-bit words is written
  once for each word without coverage, so it draws twice. This hit the
  request partition of the ``range_matcher`` testbench.
- Draws into neighbouring words of a packed array, as in a foreach, are
  joined into one wide draw without coverage, which fills the words from the
  lowest one up. In the ``region_table`` testbench the build with coverage
  drew the statistics counters from the highest one down.
- Two processes on the same edge can run in a different order in the two
  builds. In the ``rsp_merger`` testbench the build without coverage ran the
  completion driver before the allocation driver.
- A case expression that draws is drawn again for every arm that is
  compared, in both builds.

The top-level testbench therefore draws only in a statement of its own or in
the condition of an if, and keeps the result in a variable. It never draws
inside ``?:``, on the right of ``&&`` or ``||``, or in a case expression. Three
older case statements still draw in their case expression (two in
``malformed_request`` of the flit source and one in the ``registers`` test).
Both builds draw again for each arm they compare, so the last arm is chosen
more often than the others, but alike in both builds. They were kept to leave
the stimulus of the fixed seeds unchanged. Some older statements draw twice
in one expression, for example in the arguments of a call. Their draws are
made in the order that the C++ compiler picks, which is the same in both
builds because the statement is the same.

The unit testbenches follow the same rule where the two builds drew
differently. Elsewhere they still draw in ``?:`` arms and on the right of
``&&`` and ``||`` in places that both builds write alike, and those were
left as they are to keep the stimulus of their runs. Draws that the
``rsp_merger`` testbench makes on one edge stand in one process, allocations
before completions.

``make lint`` checks the rule with ``make draws``. It translates the
top-level testbench classes, and every unit testbench with its design and the
flags of its own build, to C++ with and without coverage, without compiling
them. It then compares every function's draws in order, each with its
statement and the number of conditions and loops that guard it. A draw that
is moved, added, left out or guarded differently in one of the two fails the
target, which prints the first difference of each function and names every
testbench that differs. The comparison can also fail on a draw that the two
builds only write differently, for example a ``?:`` kept inline in one and
turned into an if in the other, although each path draws in the same order.
Such a statement is written as an if so that both builds write it alike.
``make draws`` does not compare the order in which the scheduler calls the
functions, so two processes that draw on the same edge and land in different
functions are not checked against each other.

``make draws`` took 80 s of wall time and 74 CPU seconds on the shared
machine. The top-level testbench took about 5 of them and ``range_matcher``,
whose design at 128 regions takes longest to translate, about 24. Each unit
testbench is translated with its whole design twice, and that is where the
time goes.

The first table gives the passed checks of some fixed seeds, each run with the
simulator arguments of ``make top-run TEST=<test> SEED=<seed>`` on the
top-level build with coverage and on the one with ``COVERAGE=0``, before the kind was drawn after the fields (commit
d2026f5) and after it (the testbench of commit 28c7e47). After the change
every run of the table printed the same log in both builds, apart from its
run times, and the build with coverage gave the same checks as before.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - Before, with coverage
     - Before, without coverage
     - After, both builds
   * - ``smoke`` (1)
     - 6,679
     - 6,517
     - 6,679
   * - ``random`` (4)
     - 98,096
     - 98,478
     - 98,096
   * - ``random`` (5)
     - 98,040
     - 98,351
     - 98,040
   * - ``stress`` (21)
     - 164,513
     - 164,145
     - 164,513
   * - ``xlat_ports`` (910)
     - 19,342
     - 19,445
     - 19,342
   * - ``reg_corners`` (920)
     - 53,362
     - 53,362
     - 53,362
   * - ``reg_isolation`` (933)
     - 2,158,174
     - 2,156,088
     - 2,158,174
   * - ``repeated_rtags`` (47)
     - 7,079
     - 7,079
     - 7,079

The second table gives the passed checks of every unit testbench that was
changed, each run with ``make unit-<name>`` at the default seed 1, built with
coverage and with ``COVERAGE=0``, before the change (commit a733926) and after
it. After the change every run of the table printed the same log in both
builds, apart from its run times and the line of its ``$finish``, and the
build with coverage printed the same log as before. The ``rsp_merger``
testbench counts one check for each of its 30 tests, and its whole log was
the same in every run after the change.

.. list-table::
   :header-rows: 1

   * - Unit (seed)
     - Before, with coverage
     - Before, without coverage
     - After, both builds
   * - ``axi_bridge`` (1)
     - 178,328
     - 178,328
     - 178,328
   * - ``range_matcher`` (1)
     - 147,004
     - 146,858
     - 147,004
   * - ``region_table`` (1)
     - 201,403
     - 201,403
     - 201,403
   * - ``rsp_merger`` (1)
     - 30
     - 30
     - 30
   * - ``viol_logger`` (1)
     - 1,551,454
     - 1,551,454
     - 1,551,454

Before the change ``axi_bridge`` and ``viol_logger`` already printed the same
log in both builds, because their two builds differed only in how a ``?:``
was written. ``region_table`` printed the same log as well, although the build
without coverage gave the statistics counters other values, which the log
does not show. Without coverage ``range_matcher`` drew a second partition
value whenever the fifth pick came up, and ``rsp_merger`` ran its completions
before its allocations, so both printed other logs. The comparison script of
``make draws``, run on the C++ of each unit build of the table after the
change, found the same draws as in the translations that ``make draws`` makes.

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - What it checks
   * - ``flit_rx``
     - Receive buffer, credit return and framing, the head refill, bypass
       latency, backpressure, a full buffer, reset in mid-traffic and the
       intake rate behind a consumer that checks headers as the unpacker does
   * - ``hdr_unpack``
     - Malformed-header checks, AtomicCompare windows, request geometry,
       decision queue credits, the second pair's timing and backpressure, the
       intake rate of fixed mixes, reset in mid-flit and random flits
   * - ``range_matcher``
     - The check pipeline of one port, ``arn_addr_translate`` followed by
       ``arn_range_matcher``, at 4 windows and 8 regions and at 64 and 128,
       against a model that translates before it decides: window hits and
       misses, overlap, sizes 2\ :sup:`0` to 2\ :sup:`40`, straddles inside,
       across and out of windows, every reason in its order, the epoch
       counted in the translation cycle, and commits in every cycle from 3
       before to 3 after a request's translation cycle with three tables
       that disagree
   * - ``region_table``
     - The register block and the region table: reset values, random
       accesses with strobes, window and translation enable read-back,
       unmapped window addresses, keep masks, the two-edge load of windows
       and regions with its epochs, commits accepted, refused, back to back
       and in the cycle of a drain, COMMIT_DONE and ``irq``, the logger words
       at their addresses, and accesses across the end of reset. The
       regulator window goes to a completer model. Words at the window's
       edges, at regulator boundaries and at random must reach it and words
       outside it must not, a refused regulator write must return PSLVERR and
       no other access may, and PARAMS, the seven counters of each statistics
       block and the STATS_CLEAR strobe are checked
   * - ``req_tracker``
     - Same-cycle allocation, R and B updates, slot parity, tag, read-line
       and fault-slot exhaustion, backpressure and random traffic
   * - ``axi_bridge``
     - Zero-load latency, throughput, atomics, AW held until the write's data
       is in the buffer, AW stalls, every tag in flight behind a held ARREADY
       or AWREADY and under random address backpressure with denied records
       between them (issue ready must stay high), random traffic with slow
       fabric and slow data, and reset in mid-traffic
   * - ``rsp_merger``
     - Order lists, appends and lookups in consecutive cycles, a full set and
       a full overflow table, the single-key drain rate, the parity banks of
       the context RAM and random traffic
   * - ``viol_logger``
     - The logger against a model in every cycle, with the 192-bit entries
       and their translation fields, TRANSLATE drops in one cycle beside
       other reasons, SLVERR, DECERR and NONE records on the full log that
       must count in no drop counter, first-error cases,
       pops and clears (also in the last cycle of the coalescing timer),
       beside a second logger with 5-bit drop counters (``DropCountW``) that
       must saturate and hold at their maximum
   * - ``rate_regulator``
     - The bandwidth regulators at 16 and at 2 regulators against an exact
       cycle model. Every lookup result, every check result of a valid check,
       every read word and the PSLVERR of every write are compared in the
       cycle they appear. The directed cases and a random run of 200,000
       cycles (40,000 at 2 regulators) with a reset in mid-run are described
       in the test plan. In ``make unit-rate_regulator`` the run took 6 to
       9 CPU seconds and a build without the compiler cache 52, with other
       jobs sharing the machine
   * - ``stats``
     - The seven statistics counters, REFUSED included, at 6 bits, so that
       they wrap, and at 32 bits, with clears and resets in mid-run
   * - ``ram_macro``
     - The RAM wrapper on the register file models of ``dv/macros/``, in nine
       shapes

Deliberate test bugs in the top-level tests
-------------------------------------------

The checks that compare the answers of ``xlat_ports`` with the reference
model, the comparison of fault latencies with translation on and off in
``xlat_stage_timing``, the two-table check of the popped entries in
``xlat_flood``, the cases of window sizes 41 to 62 in ``xlat_windows`` and
the regulator checks of ``reg_ports`` were each shown to fail on a
deliberate test bug. The fault was
applied to a copy of the RTL outside the repository, the top-level testbench
was built on that copy, and the test was run on its own seed. These are
deliberate test bugs, and the faulty copies are not kept. In each copy the
testbench printed every failure instead of the first 40
(``MAX_PRINTED_ERRORS``). A run that a failing assertion of a bound checker
would otherwise end before the test's own checks was given
``+verilator+error+limit+1000000``, so that it ran to its end. The copies for
``reg_ports`` were built like the testbench of ``make gate-smoke``, with the
sizes of ``GATE_TB_PARAMS`` and without the bound checker modules, on the RTL
of commit d2026f5.

.. list-table::
   :header-rows: 1
   :widths: 16 34 36 14

   * - Test (seed)
     - Fault applied to the copy
     - Checks that failed
     - Checks passed, failed
   * - ``xlat_ports`` (910)
     - ``arn_addr_translate``: the translation stage reads the enable of
       port 0 (``translate_enable[PortIndex]`` changed to
       ``translate_enable[0]`` on both lines)
     - 262 answers of ports 1 to 3 differ from the model under their own
       port, and for 158 of them the enable of port 0 is named as one that
       gives the answer seen. Ports 1 to 3 show no untranslated permit, no
       answer of ports 1 to 3 that matches the model would change with the
       enable of port 0, and none of port 3 with that of port 1 or 2. The
       assertions of ``arn_addr_translate_checker`` ended the first run in
       cycle 573 and failed 1,111 times in the repeated one.
     - 12,672, 1,170
   * - ``xlat_ports`` (910)
     - ``arn_range_matcher``: the region compare reads the identity of port
       0 (``ident[PortIndex]`` changed to ``ident[0]``)
     - 460 answers of ports 1 to 3 differ from the model under their own
       port, and for 298 of them the identity of port 0 is named as one that
       gives the answer seen. No answer of ports 1 to 3 that matches the
       model would change with the identity of port 0, none of port 3 with
       that of port 1, and ports 1 and 3 show no SOURCE or PARTITION denial.
     - 13,335, 1,567
   * - ``xlat_stage_timing`` (908)
     - ``arn_port``: one more register between the translation stage and the
       region compare while the port's translation enable is set (an added
       copy of the translated pair, selected by
       ``table_in.translate_enable[PortIndex]``)
     - All 72 fault figures (18 on each port) differ between the two runs, 12
       cycles without translation and 13 with it for the first pair, 13 and
       14 for the third and fourth header. With translation on, the 48 AR and
       AW cycles and the 72 fault budgets fail as well.
     - 6,113, 192
   * - ``xlat_flood`` (905)
     - ``arn_region_table``: a write of the low word of ``out_base`` is
       ignored while the window is enabled, so the COMMIT that moves the
       windows leaves them where they were
     - No popped entry fits only the table after the COMMIT, while 99 fit
       only the table before it. The 80 entries that the moved windows give
       on the unchanged RTL differ from every table their requests may have
       read. The scoreboard fails as well on the AXI transfers and responses
       of ports 1 to 3, which still use the old windows.
     - 567,506, 2,943,777
   * - ``xlat_windows`` (901)
     - ``arn_region_table``: sizes 41 to 62 keep no page bit (the keep mask
       follows the size only up to 40 and for 63)
     - All 264 cases of sizes 41 to 62 on the four ports fail. Each READ or
       WRITE that must be permitted and each read that no region holds is
       denied TRANSLATE, and no case of sizes 40 and 63 fails. The assertions
       of ``arn_region_table_checker`` and ``arn_addr_translate_checker``
       failed as well.
     - 6,763, 708
   * - ``reg_ports`` (925)
     - ``arn_firewall``: each port is connected to the regulator window of
       the next port (``.rate_cfg(port_rate_cfg[port])`` changed to
       ``port_rate_cfg[(port + 1) % NumPorts]``), so the traffic of a port is
       governed by the settings written to the next port
     - From cycle 405 on, 590 answers on the four ports differ from the
       regulator model (313 of its refusals not answered RATE, 277 other
       requests answered RATE), with the AR, AW, R and B transfers that
       follow. 358 reads of LEVEL, OUTSTANDING, REFUSALS and, after the
       second phase's writes, CONTROL differ from the model, and so do 6
       PSLVERR answers of those writes. REFUSALS of all 8 regulators and
       REFUSED, PERMITTED and DENIED of all four ports fail.
     - 35,968, 8,882
   * - ``reg_ports`` (925)
     - ``arn_firewall``: every access to the regulator window of port 2 is
       steered to port 3 (``rate_port`` ORed with its own bit 1)
     - From cycle 309 on, 308 of the 310 reads of port 2's regulator words
       differ from the model, and 98 refusals of port 2 are answered OK,
       with the AR, AW, R and B transfers that follow. REFUSALS of both
       regulators of port 2 and REFUSED and PERMITTED of port 2 fail. No
       check of ports 0, 1 and 3 fails, because the writes of port 3 come
       after those of port 2 in each phase.
     - 40,938, 2,709
   * - ``reg_ports`` (925)
     - ``arn_firewall``: the read data of the regulator window is taken
       from the other port of the pair (``rate_rdata[rate_read_port]``
       changed to ``rate_rdata[rate_read_port ^ PortSelW'(1)]``)
     - From cycle 225 on, 1,216 of the 1,240 regulator reads differ from the
       model on all four ports, and REFUSALS of all 8 regulators fail. Every
       answer matches the model, because settings and traffic are not
       touched.
     - 39,613, 1,224

On the unchanged RTL the same runs pass with 14,474 (``xlat_ports``), 6,233
(``xlat_stage_timing``), 901,649 (``xlat_flood``), 8,131
(``xlat_windows``) and 40,837 (``reg_ports``) checks.

Regulator testbench faults
--------------------------

Each class of check of the ``rate_regulator`` testbench was shown to fail on
a deliberate test bug. A fault of one line was applied to
``arn_rate_regulator.sv`` in a copy of the tree outside the repository, and
the testbench was built from that copy without ``arn_rate_regulator_checker``,
so that the testbench's own checks had to find the fault. These are
deliberate test bugs, and the faulty copies are not kept. Each copy ran the
whole testbench at seed 1, and every run but one ended in failure.

In every failing run the first failed check was a value worked out by hand in
a directed case, and the scoreboard's comparison with the model failed in the
same cycle. The table gives that check with the value read and the value
expected, and the failed checks of the whole run. Every row was run on the
RTL of commit 153bd72 with the testbench as it stands. The fault of reset
value 0 in BURST less RATE was at first caught only in the random run, 13,739
cycles in, so the reset case was given a check on the reset settings. Values
of LEVEL are in units of 2\ :sup:`-16` beats.

.. list-table::
   :header-rows: 1
   :widths: 16 34 38 12

   * - Check
     - Fault applied to the copy
     - First check that failed
     - Checks failed
   * - Level update
     - RATE added twice in the refill
       (``charged + level_t'(refill_rate) + level_t'(refill_rate)``)
     - RATE 1: LEVEL 0x40028, expected 0x40014
     - 361,104
   * - Level cap
     - The cap one step below BURST
       (``{cap, LEVEL_FRAC_W'(0)} - 1'b1``)
     - LIMIT 0: full LEVEL 0x7FFFF, expected 0x80000
     - 458,071
   * - BURST less RATE
     - A RATE write keeps the old RATE in the threshold
       (``next_rate = access_rate;``)
     - BURST 3 beside costs 3 and 3 at LEVEL 6 and RATE 1.5: LEVEL 0x30000,
       expected 0x18000
     - 279,090
   * - BURST less RATE
     - A BURST write keeps the old BURST in the threshold
       (``next_burst = access_burst;``)
     - RATE 0: LEVEL 0xA0000, expected 0x40000
     - 321,479
   * - BURST less RATE
     - Reset value 0 (``ResetBurstLessRate = '0``)
     - Reset values, enabled and charged 1 on the reset settings: LEVEL
       0x30000, expected 0x20000
     - 4,764
   * - BURST less RATE
     - Reset value 2 beats instead of 3
       (``level_t'(MIN_BURST - 1) << LEVEL_FRAC_W``)
     - None, the run passed
     - 0
   * - Lane B after lane A
     - Lane B of a pair compared with its own cost only
       (``second_beats >= BeatsW'(check.check_cost[1])``)
     - Costs 3 and 2 at LEVEL 4: lane B accepted
     - 320,267
   * - Lane B after lane A
     - A refused lane A still charges lane B
       (``follow_first = check.check_index[0] == check.check_index[1];``)
     - Costs 3 and 2 at LEVEL 2: lane B refused
     - 413,370
   * - Lane B after lane A
     - The update takes lane B's lone check in a pair
       (``take_second[r] = check.check_valid[1] && hit_second_alone[r];``)
     - Costs 3 and 2 at LEVEL 4: LEVEL 0x40000 after the pair, expected
       0x10000
     - 368,636
   * - Two accepts
     - Two accepts count as one (``+ OUTSTANDING_W'(1)`` for both)
     - After both pairs: OUTSTANDING 2, expected 3
     - 461,827
   * - Two retires
     - Two retires count as one (``retired = 2'd1;``)
     - Disable and enable, all retired: OUTSTANDING 3, expected 0
     - 380,818
   * - LIMIT
     - Lane A accepted at LIMIT (``lane_outstanding[0] <= lane_limit[0]``)
     - One at OUTSTANDING 3 of LIMIT 3: lane A accepted
     - 390,536
   * - LIMIT
     - Lane B of a pair without lane A's count
       (``&& lane_outstanding[1] < lane_limit[1];``)
     - Two at OUTSTANDING 2 of LIMIT 3: lane B accepted
     - 271,208
   * - Enable load
     - Every ENABLE write loads LEVEL (``&& !enable[r]`` removed)
     - Enable while enabled: LEVEL 0x60000, expected 0x40000
     - 281,804
   * - BURST clamp under a pair
     - The checked lanes keep the old cap and threshold
       (``if (1'b0) begin`` for the lowered BURST in the lane select)
     - BURST 5 beside a pair at LEVEL 100: LEVEL 0x620000, expected 0x50000
     - 24,723
   * - REFUSALS
     - Lane B refusals not counted (``& 2'b01``)
     - After the pair of costs 3 and 2: REFUSALS 0, expected 1
     - 994
   * - REFUSALS clear
     - The clear ignored (``if (!rst_n) begin``)
     - Right after the clear: REFUSALS 5, expected 0
     - 3,578
   * - PSLVERR of BURST
     - BURST 2 taken (``write_burst < BURST_W'(MIN_BURST - 1)``)
     - BURST 2 beside costs 3 and 3 at LEVEL 64: not refused
     - 330,966
   * - PSLVERR of PARTITION
     - A move refused only above 1 outstanding
       (``access_outstanding > OUTSTANDING_W'(1)``)
     - Move with 1 outstanding: not refused
     - 76,186
   * - Reset values
     - LIMIT resets to 1,023 (``LIMIT_W'(RESET_LIMIT - 1)``)
     - Reset: LIMIT 0x3FF, expected 0x400
     - 49
   * - Read values
     - OUTSTANDING read without its top bit
     - LIMIT above 1,024, every tag: OUTSTANDING 0, expected 0x400
     - 16
   * - Lookup priority
     - The highest-indexed regulator wins (the lookup loop runs upward)
     - Lowest wins: partition 0x90 found regulator 15, expected 0
     - 269,057

The fault in the reset value of BURST less RATE that the run missed cannot be
seen at the block's ports. The reset value governs only while RATE and BURST
keep their reset values (0 and 3), because every accepted RATE or BURST write
sets the register again. With RATE 0, LEVEL holds a whole number of beats from
0 to 3, and the cap then gives the same value for a threshold of 2 or 3
beats. The checker (assertion on BURST less RATE) and the regulator proof
(``threshold_held``, step 1) both caught it. Since commit bcdd5d3 the
regulator keeps no register of BURST less RATE, and that assertion and
``threshold_held`` are gone with it, so the four rows of BURST less RATE
describe the RTL of commit 153bd72 only. The other rows have not been run
again on the restructured check.

Regulator model
===============

The top-level testbench predicts every acceptance and refusal of the
bandwidth regulators in ``dv/tb/arn_tb_rate_model.svh``. The model reads only
the port signals. It samples ``rx_flit``, ``rx_credit_return``, ``tx_flit``
and the APB access phases at every clock edge, and it takes the request
objects from the scoreboard in request order. It holds the settings and state
of every regulator of every port and applies the rules of the specification
cycle by cycle.

Each accepted flit is queued with its kind, which the model takes from the
framing (the ``dcount`` fields of the non-NOP slots), and every
``rx_credit_return`` pulse takes the oldest one. The pulse of a header flit is
cycle *K*, and the model then fixes the cycles of its headers as in the table.
The translation cycle also gives the table that decides the request, so the
model knows exactly whether the access decision permits it. The model writes
that cycle into the request at the credit pulse. The scoreboard, the log model
and the table checks of the translation tests then judge the response, the
AXI bursts and the log record of the request by that one table, and a request
that its table denies leaves the list of requests that may reach AXI.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Headers of the flit
     - Translation cycle
     - Lookup cycle
     - Decision cycle
   * - First and second
     - *K*
     - *K* + 1
     - *K* + 3
   * - Third and fourth
     - *K* + 1
     - *K* + 2
     - *K* + 4

In every cycle the model works in this order:

1. It lowers OUTSTANDING by the retirements of the cycle before (see
   below), then keeps the state held in the cycle, which a read set up in
   that cycle must return.
2. It looks up the regulator of each header whose lookup cycle it is, with
   ENABLE and PARTITION as held.
3. It checks the permitted headers of the decision cycle, lane A first. Lane
   B sees the cost and count of lane A only when lane A was accepted by the
   same regulator.
4. It retires the two oldest response headers that have left on
   ``tx_flit``.
5. It updates every regulator, LEVEL to min(LEVEL - cost + RATE, BURST),
   OUTSTANDING by the accepted requests, and REFUSALS by the refusals of the
   cycle before.
6. It applies the APB write of the cycle to the updated state, unless the
   write must be refused, and STATS_CLEAR empties every REFUSALS.

A refused request leaves the scoreboard's list of requests that may reach
AXI, so an AR or AW that carries it matches no request and fails the test.
The checks of the model are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Check
     - Fails when
   * - Response of a refused request
     - It is not FAULT with reason RATE and ``dcount`` 0, or the request
       reached AXI
   * - Response of any other request
     - It carries reason RATE
   * - Read of a regulator register
     - PRDATA differs from the value that every open case holds in the setup
       cycle, or PSLVERR is high
   * - Write of a regulator register
     - PSLVERR differs from the rule for PARTITION and BURST in every open
       case
   * - Credit pulses
     - A pulse comes with no flit held, a header flit's pulse comes less than
       two cycles after its handshake, or its headers differ from the ones
       the sources sent
   * - Decision cycles
     - More than two headers of a port share a decision cycle
   * - Retirement
     - A retiring header is not the one the response sink took, no open case
       holds a request that it fits with OUTSTANDING above zero, or a port
       would hold more than 4,096 cases
   * - Open cases
     - The data flits of a response, or the outcome that the ports show for a
       ``RATE_EITHER`` decision, fit no open case
   * - End of the test
     - An accepted request has not retired, a case is still open, or
       OUTSTANDING is not zero
   * - Statistics
     - The REFUSED total at idle differs from the refusals of the model, or
       ACCEPTED is not the sum of the four decision kinds

A retiring OK or FABRIC_ERROR header lowers OUTSTANDING of the regulator that
accepted its request. Requests that share their requester tag can give the
same header, and an unordered one can leave ahead of an older ordered request
of its key, so the model does not take the oldest request with the header's
fields. It takes the requests that the scoreboard found the header to fit
when the response sink took it, by the ordering rules and the fabric
responses seen so far. It adds the requests with the header's fields that an
earlier open retire may have left behind, and those that the scoreboard gave
to an earlier header while the model retired another. That match is made at the clock edge of the
handshake, so the model counts the retirement at the next edge, before it
keeps the state of that cycle, which gives the same state as counting it in
the update.

The response does not carry the partition, so a header that fits two
requests counted against different regulators, or against one and none,
leaves the retire open. The model then keeps one case for each way the open
retires can have gone, each with its own regulator state, and every case
must explain what the ports show:

* A read of a regulator register must return the value of some case, and a
  write must get the PSLVERR of some case.
* The data flits of the response must fit the request that the case retired
  for it. They are compared only with the requests that the header fitted
  when it left, because another request of its tag can complete while they
  follow.
* A decision that the cases judge differently is marked ``RATE_EITHER``. It
  counts as accepted once its AXI request is seen, as refused once the AXI
  request of a later request passes it over, and otherwise as its response
  shows, and that outcome must be the one of some case.

Each of these drops the cases that do not explain it, and the test fails when
none is left. Cases that reach the same state with the same requests retired
are merged, and a retire or decision that every case agrees on is settled.
A port may
hold at most 4,096 cases, and the test fails beyond that.

``repeated_rtags`` holds one read of each round under a regulator, behind
unordered requests of its tag that leave first, and refuses one request of
each round. Its seeds 1 to 16 and 47 pass in ``make top-run``. In seeds 1,
10, 14 and 15, which failed before the model kept cases, the data flits of a
read drop a case. ``repeated_rtags_twins`` gives each held read an ungoverned
twin under its tag with the same response and data flits, and sets LIMIT 2,
so that a case stays open until the other twin retires, a read of
OUTSTANDING drops it or a decision depends on it. The REFUSED events at the
statistics boundary are checked only in total and in each cycle's sum, not by
their cycle.

The scoreboard matches a refusal to a refused request of its tag only, and a
refused request to its refusal only. A refusal can leave ahead of an older
ordered request of its tag, opcode and stream that has not been answered.

The scoreboard and regulator model of commit d2026f5 matched a refusal to the
oldest request with its fields and retired the oldest permitted request with
the header's fields. Run with those two files and the ``repeated_rtags`` of
commit 38d7932, which refuses a request and holds a regulated read in every
round, seed 47 failed with 71 errors, among them refusals blamed on older
requests of the same tag and OUTSTANDING counts that the model lowered for
the wrong request.

Regulator measurements
======================

Four long top-level tests hold the bandwidth regulators to the figures of the
specification, each over a run of 100,000 cycles. They take their figures
from the link alone. A monitor on each port
frames the request and response flits, matches every response to its request
by source and ``rtag``, and gives every request the decision cycle that the
credit pulse of its header flit fixes. A request is accepted when its
response has status OK or FABRIC_ERROR and refused when it has FAULT with
reason RATE, and it costs the lines it touches (1 for an atomic). The
scoreboard and the regulator model check every response of these runs, as in
every other test.

The test plan describes their stimulus, the scan over every window and how
the fault latency of ``reg_isolation`` is counted. That latency leaves out
the cycles in which other response flits leave, because the specification
gives the 14-cycle target at zero load.

``reg_isolation`` also reports the fault latency as the requirements define
it at zero load, from the handshake of the header flit on the request link to
the handshake of the response header flit, with every cycle counted. It
gives the maximum, the mean, the number of denials above 14 cycles and their
spread in bins of 5 cycles for the same judged denials, but does not check
this figure. ``reg_isolation_handshake`` runs the stimulus of
``reg_isolation`` on its own seed (935) and checks it against 14 cycles. It
fails on the RTL with regulators and is listed in ``dv/known_failures.txt``,
because a header flit of another tenant can wait in the receive buffer behind
those of the flooding tenant and its response can wait behind other response
flits.

.. list-table:: Regulator figures
   :header-rows: 1
   :widths: 22 38 14 26

   * - Test (seed)
     - Figure
     - Target
     - Measured
   * - ``reg_conformance`` (931)
     - Beats of each of the 16 regulators in its worst window, above RATE x
       *T* / 2\ :sup:`16`
     - At most BURST
     - Every regulator within BURST, each by 0.01 to 0.07 beats. The closest
       (port 0, RATE 655, BURST 3) held 658 beats in cycles 390 to 65,926
       against a bound of 658.01
   * - ``reg_no_overpolicing`` (932)
     - Accepted beats of the one tenant of each port, as a share of RATE x
       *T* / 2\ :sup:`16`
     - At least 97%
     - 100.05%, 100.03%, 100.03% and 100.01% on ports 0 to 3, offered 9.7
       to 3.9 times RATE x *T*
   * - ``reg_isolation`` (933)
     - Offered load kept by partitions 1 and 2 of port 0
     - At least 97%
     - 100.00% for both, with every flit taken and none of their 19,485
       requests refused
   * - ``reg_isolation`` (933)
     - Slowest denial of partitions 1 and 2 on an idle key
     - 14 cycles
     - 13 cycles over 3,837 denials (29 when every cycle is counted)
   * - ``reg_isolation`` (933)
     - The same denials from the header flit handshake to the response
       header flit handshake, every cycle counted (reported only)
     - 14 cycles
     - Slowest 31 cycles, mean 15.07, 1,857 of 3,837 above 14. By 5-cycle
       bin: 1,980 at 10 to 14, 1,584 at 15 to 19, 239 at 20 to 24, 31 at
       25 to 29 and 3 at 30 to 34. The header flits waited up to 9 cycles in
       the receive buffer beyond the zero-load lag of 2.
   * - ``reg_isolation_handshake`` (935)
     - As the row above, checked
     - 14 cycles
     - Fails. Slowest 35 cycles, mean 15.02, 1,853 of 3,917 above 14. The
       other checks of ``reg_isolation`` pass on this seed.
   * - ``reg_isolation`` (933)
     - Accepted requests of partition 3 outstanding, from 2,000 cycles after
       LIMIT fell to 32
     - At most 32
     - 32, with partition 3 offered 1.363 and 1.369 requests per cycle in
       the two phases
   * - ``reg_throughput`` (934)
     - Offered load sustained on each port
     - At least 97%
     - 100.00% on every port, and no request refused

Each figure was measured with ``make top-run TEST=<test> SEED=<seed>`` on
the RTL of commit f820858. The RTL of commit 0bbde60, before the regulator's
write staging changed, and that of commit 995804c, whose regulator checker
asserts more, gave the same figures. The runs on commit f820858 took these
CPU times (user and system time of the make target, two runs at a time on a
machine that ran about ten jobs on 8 cores). On commit 995804c, with about
fourteen jobs running, they took 102, 91, 74 and 141 s.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Test (seed)
     - CPU time
     - Wall time
   * - ``reg_conformance`` (931)
     - 87 s
     - 1 min 54 s
   * - ``reg_no_overpolicing`` (932)
     - 93 s
     - 1 min 50 s
   * - ``reg_isolation`` (933)
     - 72 s
     - 1 min 21 s
   * - ``reg_throughput`` (934)
     - 116 s
     - 2 min 30 s

The two rows of the handshake figure were measured on the RTL of commit
0915e3c with ``make top-run TEST=reg_isolation SEED=933`` and ``make top-run
TEST=reg_isolation_handshake SEED=935``, one at a time on one core at a load
of about 10. They took 46 and 45 CPU seconds and 46 and 45 s of wall time.
On that RTL ``reg_isolation`` gave the figures of every other row above
unchanged.

Deliberate test bugs
--------------------

Each new check was shown to fail on a planted error in the test's own
arithmetic. The errors were applied to a scratch copy of the testbench outside
the repository, each enabled by a plusarg of that copy only, and each test was
run once for each error on its own seed, with the RTL of commit 0bbde60.
These are deliberate test bugs, and the faulty copy is not kept. The window
bound of ``reg_isolation`` runs the same code as that of ``reg_conformance``
and had no error of its own.

.. list-table::
   :header-rows: 1
   :widths: 20 42 38

   * - Test
     - Planted error
     - Check that failed
   * - ``reg_conformance``
     - Refused requests counted as accepted in the beats of each decision
       cycle
     - Window bound, on all 16 regulators (port 2, RATE 655, BURST 3: 24,131
       beats in cycles 390 to 100,396 against 1,002.52)
   * - ``reg_conformance``
     - Refused requests left out of the offered beats
     - Offered beats of twice RATE x *T*, on all 16 tenants
   * - ``reg_conformance``
     - Refusals left out of the count of each tenant
     - Every tenant refused and accepted at least half of RATE x *T*, on all
       16 tenants
   * - ``reg_no_overpolicing``
     - Every accepted request counted as one beat
     - 97% of RATE x *T*, on all four ports (94.34% to 79.02%)
   * - ``reg_no_overpolicing``
     - Refused requests left out of the offered beats
     - Offered beats of three times RATE x *T*, on all four ports
   * - ``reg_no_overpolicing``
     - The third and fourth headers of a header flit never marked as decided
     - Every request decided and answered
   * - ``reg_isolation``
     - The requests of every tenant counted as those of partitions 1 and 2
     - 97% of offered load kept (17.49% for both)
   * - ``reg_isolation``
     - Fault latency counted with the cycles in which other response flits
       leave
     - 14 cycles (1,307 of 3,837 denials late, the slowest at 29 cycles)
   * - ``reg_isolation``
     - Refused requests of partition 3 counted as outstanding
     - LIMIT of 32 (914 outstanding)
   * - ``reg_isolation``
     - Request rate of the first phase taken over twice its length
     - Offered rate of partition 3 between 1.2 and 1.5 requests per cycle
       (0.681)
   * - ``reg_isolation``
     - Refusals of partition 3 left out of the count of each phase
     - Partition 3 refused in each phase (both phases)
   * - ``reg_isolation``
     - Refusals taken for the denials of partitions 1 and 2
     - At least 100 denials of partitions 1 and 2 judged (0)
   * - ``reg_throughput``
     - Header flits alone counted as the flits the link took
     - 97% of offered load, on all four ports (28.72% to 28.93%)
   * - ``reg_throughput``
     - Every FAULT taken for a refusal
     - No refusal, on all four ports (7,225 to 7,243 refused)

The handshake check of ``reg_isolation_handshake`` fails on the RTL of commit
0915e3c, so it was shown to pass the other way. In a scratch copy of the
testbench the denials were counted as late only above 40 cycles instead of
14, and ``make top-run TEST=reg_isolation_handshake SEED=935`` then passed
with every check, the slowest denial at 35 cycles as before. This is a
deliberate test bug, and the copy is not kept.

Deliberate test bugs of the regulator model
-------------------------------------------

Each check of the regulator model, and the judgement of every request by the
table of its translation cycle, was shown to fail on a fault of one line. The
fault was applied to a copy of the RTL outside the repository, and the copy was
built without the bound checkers (an empty ``rtl/arn_checkers.f``), so that
the checks of the testbench meet the fault rather than an assertion. These are
deliberate test bugs, and the faulty copies are not kept. With the checkers in
the build, ``arn_rate_regulator_checker`` stops the ``reg_corners`` run of
the first row at cycle 215. The rows were run on the RTL of commit 0bbde60.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Fault
     - Test (seed)
     - Checks that failed
   * - Lane A accepted only when LEVEL exceeds its cost (``>=`` made ``>``
       in ``arn_rate_regulator``)
     - ``reg_corners`` (920)
     - A lane B read reached AXI that the model refused, a response with
       reason RATE for a request the model accepted, refusal response,
       PSLVERR and register read checks (377 failed)
   * - Lane B accepted when OUTSTANDING + 1 equals LIMIT (``<`` made ``<=``)
     - ``reg_corners`` (920)
     - The refused lane B of the LIMIT 1 pair reached AXI and was answered
       OK, REFUSALS read one low, and REFUSED and PERMITTED at idle differ
       from the model (11 failed)
   * - BURST writes refused only below 2
     - ``reg_corners`` (920)
     - PSLVERR check of the model, the BURST read-back after the refused
       writes and the test's own checks of the write of 2 (16 failed).
       ``reg_registers`` passed on this copy, because its strobe walk never
       wrote a BURST of 0 to 2, and the explicit BURST writes around the
       bound were added to it afterwards.
   * - An enable never fills LEVEL to BURST (``!enable[r]`` made
       ``enable[r]``)
     - ``reg_registers`` (924), ``reg_corners`` (920)
     - The model's read check and the test's own check of LEVEL after the
       enable (2 failed), and responses with reason RATE for requests the
       model accepted (238 failed)
   * - Retirements never lower OUTSTANDING
     - ``reg_corners`` (920)
     - Responses with reason RATE for requests the model accepted, PSLVERR
       on writes that move PARTITION, and register reads (94 failed)
   * - STATS_CLEAR leaves REFUSALS as they are (``|| clear_refusals``
       removed)
     - ``reg_corners`` (920)
     - The model's read check and the test's own check of REFUSALS after
       STATS_CLEAR (4 failed)
   * - REFUSED statistics counter held at 0 (``arn_stats``)
     - ``reg_corners`` (920)
     - REFUSED read and boundary totals at idle against the model (3 failed)
   * - Link credit returned in the cycle the flit leaves the receive buffer
       head, one cycle early (``arn_flit_rx``)
     - ``reg_latency`` (921), ``xlat_commit`` (902)
     - Credit pulse check, a header flit's pulse one cycle after its
       handshake (26 and 6,925 failed)
   * - Refusals decided with reason PERMISSION (``arn_range_matcher``)
     - ``reg_corners`` (920)
     - Refusal response check, answered POISON or FAULT with PERMISSION and
       data flits instead of FAULT, RATE and none (7,415 failed)
   * - Windows loaded one edge after the COMMIT, with the regions
       (``arn_region_table``)
     - ``xlat_flood`` (905), ``xlat_commit`` (902)
     - An AR or AW that passes a request its translation cycle's table
       permits, or that no request of that table may issue, in the loaded
       traffic (325 and 520 failed). In ``xlat_commit`` the zero-load probes
       fail as well.

The open cases of the model were shown to fail on two deliberate test bugs in
a scratch copy of the testbench, each switched on by a plusarg of that copy
only, with the RTL of this repository. The twin rows ran the scratch copy's
version of ``repeated_rtags`` with twins and LIMIT 2, which is the stimulus of
``repeated_rtags_twins``.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Deliberate test bug
     - Test (seeds)
     - Result
   * - The data flits of a response keep exactly the cases that they rule
       out
     - ``repeated_rtags`` (1, 10, 14, 15, 47), with twins (1, 2, 3, 10, 47)
     - Every run failed (1 to 47 errors), first on data flits that fit no
       open case
   * - A case that retires a regulated request of an open retire leaves
       OUTSTANDING as it is
     - ``repeated_rtags`` (1, 10, 14, 15, 47), with twins (1, 2, 3, 10, 47)
     - Seven runs failed (8 to 60 errors) on reads of OUTSTANDING one high.
       ``repeated_rtags`` seeds 1 and 47 and the twin run of seed 2 passed.
       The bug changes a count only when such a retire ends on the
       regulated request, and these three runs were not traced to show that
       none did

Coverage
========

``make test`` builds every simulator with line and user coverage, and
``make coverage`` merges the data of all runs and checks 90% of the lines and
of the branches of the shipped RTL and every cover point bin of the test plan.
The test plan gives the targets, the cover points and the exclusions rule.
This section says how the lines and branches are counted.

Verilator 5.052 has no branch coverage option of its own. With
``--coverage-line`` it gives a counter to every statement block, to each way of
an ``if``, to every ``case`` arm and to each side of a ``?:``, and types some of
the arm counters ``branch`` and the rest ``line``. ``make coverage`` therefore
counts these:

- A line is a ``DA`` record of ``coverage.info``, hit when any counter on that
  line was hit.
- A branch is each counter of an ``if``, ``else``, ``elsif``, ``case``,
  ``cond_then`` or ``cond_else`` arm in the merged data, summed over
  instances.

The ``BRDA`` records that ``verilator_coverage --write-info`` writes are not
used. It makes one for every counter of a source line that holds more than
one, so two statements on one line count as two branches and a ``case`` arm on
a line of its own as none. Without ``--annotate-min 1`` its ``BRH`` also
counts a record as hit only from 10 hits.

Continuous assignments and package functions get no counter, so
``arn_firewall.sv``, ``arn_src_check.sv`` and ``arn_pkg.sv`` have none, and
``build/coverage/summary.txt`` says so. Some arms are never counted as hit and
stay in the figures as misses, because no exclusion is taken for them:

- Verilator never counts an ``if`` or ``case`` arm that returns from a
  function. This affects ``atomic_op`` in ``arn_axi_bridge``,
  ``lines_needed`` in ``arn_req_tracker``, ``final_reason`` in
  ``arn_tracker_tag_state`` and ``candidate_first`` in ``arn_rsp_merger``,
  which is called with constant arguments only and so may be evaluated before
  the run. Together they are 15 lines and 15 branches in the coverage step of
  the two-core ``.ci/run`` of commit 17c5884 (RTL with translation). The
  counters of the function bodies show that the arms run, and every permitted
  atomic opcode reaches ``atomic_op`` (cover point ``cg_opcode``).
- In ``arn_range_matcher`` the implicit ``else`` of the region index check in
  the group resolve is never taken, because 128 and 8 regions are multiples of
  the group size.
- In ``arn_merger_lane_ram`` the implicit ``else`` of the read enable test in
  the lookup beside the read is never taken, because the order-list ways that
  use that lookup read in every cycle.

In that run these three groups are every line and branch that the coverage
summary lists as missed (15 of 2,218 lines and 17 of 707 branches).

Formal proofs
=============

``make formal`` runs every task of every proof file ``dv/formal/*.sby``,
``JOBS`` at a time, and prints a line per proof with its result, engine, kind,
depth, time and property. Beside the proofs it simulates the harness of the
matcher proof in Verilator (``matcher.sim``, see below), started right after
the longest proof, and the deny and response harnesses of the port proofs
(``port.sim``, see `Port harness`_). A proof that fails,
errors or stays undecided fails the target, and so does a failing simulation.
The four units that carry the requirements' invariants and the ownership of
tags, and the bandwidth regulators, are proved alone, where a trace reaches
far enough, and the port proofs check the units together at the depth they
reach.

Every proof task has a wall-clock limit in the ``timeout`` option of its proof
file, and each harness simulation has 720 s for its build and run. A task that
reaches its limit is stopped and reported as TIMEOUT, with a line that names
the limit, and fails the target. So does a task without a ``timeout`` option.
Each limit is about three times the slower of the task's times in two two-job
runs of ``make formal`` on the 8-core machine while other jobs kept its load
average between 3 and 17, at commits d2026f5 and d16a2ae, rounded up to a
whole minute and never below 60 s. The regulator tasks had no limit at commit
d2026f5 and took 4 s and 3 s at d16a2ae. The times depend strongly on the
load. The deny and owner port proofs took 683 s and 667 s in the first run,
which set their limits of 2,100 s and 2,040 s, although SymbiYosys counted
only 220 s and 214 s of process time for them, and 97 s and 94 s in the
second.

Unit proofs
-----------

The properties that a port-level trace is too short to reach are proved on
the unit that carries them, with the unit's inputs constrained by the rules
its neighbours follow in the port. Every such rule is also a concurrent
assertion in simulation, so every simulation of the port checks what the
proofs assume. The rules that the units' own checkers already held (lane
order of decisions and issued records, and the ownership of every retired
tag, fault slot and read line in ``arn_port_checker``) are not repeated, and
the others are in these checkers:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Checker
     - Rules on the inputs of
   * - ``arn_tracker_inputs_checker``
     - ``arn_req_tracker``, bound to ``arn_port``: no more decisions held
       than the queue credits, R and B only for an AXI ID that still owes a
       burst or a write response, and a tag retired only once done
   * - ``arn_matcher_inputs_checker``
     - ``arn_addr_translate`` and ``arn_range_matcher``, bound to
       ``arn_port``: on every request entering translation, start and last
       page equal to the request's window and a malformed reason in range,
       and priority copies and group order equal to the regions of the
       previous cycle
   * - ``arn_region_table_checker``
     - the table interface, bound to ``arn_region_table``: windows, keep
       masks, translation enables and epoch loaded at the edge of an
       accepted COMMIT, regions and identities from the same shadow bank one
       edge later, and the region and stage-1 epochs one and two edges
       behind the epoch
   * - ``arn_bridge_inputs_checker``
     - ``arn_axi_bridge``, bound to ``arn_port``: a record only with room,
       also in reset, never one tag on both lanes, a permitted request well
       formed and with the geometry of its window, and no permitted request on
       a tag that still owes AXI traffic
   * - ``arn_merger_inputs_checker``
     - ``arn_rsp_merger``, bound to ``arn_req_tracker``: allocation lane 1
       only with lane 0 and only while the merger is ready, never two slots of
       one parity in a cycle, a slot allocated again only after it retired, a
       slot index in range, no NOP, a tag allocated without a final status, a
       fault slot with a fault status and a FAULT without data flits, and done
       only for a tag in flight, once, with a valid status, lane 1 only with
       lane 0

The tracker proofs (``dv/formal/tracker.sby``) run ``arn_req_tracker`` at 8
tags, 8 fault slots, 8 read lines and a decision queue of 4. Each proof shows
that a tag, fault slot or read line is taken only while free and never by both
lanes in one cycle, and that every index is in exactly one place (the free
list, the output stage, an owner, or a retirement in flight), with the free
counts of each parity adding up (``arn_formal_tracker_place``, once per
resource). A denied decision may carry reason RATE, so a refused read takes a
fault slot where another denied read takes a tag. The ``axi_id`` proof follows
one tag that the solver picks through its response counts. All four close by
k-induction at depth 1, because the place invariants are themselves asserted
and proved. The harness reads the tracker's output stage through its own copy
of the stage record, which must keep the tracker's field order, regulator
included. Every task therefore asserts from the first step that each field of
the copy equals the same field of the tracker's record (``record_layout``).
This holds in every state when the two agree, so a copy with a field missing,
doubled or moved fails the base case at step 0 rather than leaving the
induction undecided. The proofs leave out every decision field other than
permit, reason (RATE or PERMISSION on a denial), opcode, lines, straddle, data count,
unordered and malformed, the R data and the epoch counters, which are tied
off. They prove no liveness, do not bound the R beats of a burst (only RLAST
is counted), and do not check response status or reason.

The matcher proof (``dv/formal/matcher.sby``) runs the check pipeline of one
port, ``arn_addr_translate`` followed by ``arn_range_matcher`` with
``arn_src_check``, at 4 windows and 8 regions in two groups of four, as port 2.
The harness drives the table interface as the region table does. A COMMIT may
come at any clock edge, also at two edges in a row, which APB cannot produce.
It loads the windows, the translation enables and the epoch at its edge and
the regions and identities one edge later, and the priority copies follow the
regions one more edge later. Window sizes, bases, partitions and enables are
free, and the harness derives the keep masks from the sizes.

The harness translates each request by the specification's window rule with
the windows and enable of its translation cycle. In the next cycle it decides
the translated request from the regions and identity then active, which belong
to the same commit. It carries the expected results in a four-stage pipeline
of its own beside the design and checks the following:

- Every header is counted in its translation cycle under the epoch of that
  cycle's table, and the decision carries the same epoch.
- The translated request and its translation fields after the translation
  register follow the window rule: the lowest-indexed hit, the page bits
  above the size from ``out_base`` and those below from the request, and no
  translation of a malformed request or on a port with translation off.
- Every decision of both lanes follows the access rule with its reasons in
  the order SOURCE, PARTITION, TRANSLATE, NO_MATCH, STRADDLE, PERMISSION, and
  carries the translated address.
- Each lane looks up its regulator by the translated request's partition in
  the compare cycle and carries the result. In the decision cycle exactly the
  permitted requests that a regulator governs are checked, with that
  regulator and the request's line count as cost. A checked request that is
  not accepted is refused with reason RATE, and the decision's regulator is
  valid only on a governed request that stays permitted.

The regulator lookup result and the answer of each check are free inputs of
the harness, so the proof does not check which regulator governs a request or
whether a check should be accepted. The lookup rests on the regulator unit
testbench, and the regulator proof below bounds the levels and counts behind
each answer. The cost is checked against the request's ``lines`` field, which
the harness leaves free, so whether that field counts the lines the request
touches is not checked here.

The proof closes by k-induction at depth 1 with invariants on the valid flags,
carried fields (the regulator included) and group winners of each stage, and
the invariant that a translated request stays inside the address space. The
harness holds its own copies of the matcher's carry and group winner records,
and ``record_layout`` asserts from the first step that each of their fields
equals the matcher's own, as in the tracker proofs. It
leaves out the malformed reason (taken from the unpacker), requests past the
top of the address space as received, the region compare of headers that are
denied before the match, and ``arn_region_table`` itself, whose load timing
and keep masks are asserted in simulation by ``arn_region_table_checker``. The
invariants name internal signals of ``arn_range_matcher``, so renaming them
breaks the proof.

Every check of the matcher proof is written once, through a macro that gives
SymbiYosys an immediate assertion of one expression and simulation a
concurrent assertion, and every input rule becomes an assumption or a
concurrent assertion in the same way. ``matcher.sim`` builds the harness in
Verilator with ``ARN_FORMAL_SIM`` defined and runs it for 200,000 cycles on
random requests and tables with pages mostly in the lowest 16, a COMMIT in one
cycle of four, about half the lookups finding a regulator, about one check in
four refused, and a reset every 40,000 cycles
(``dv/formal/arn_formal_matcher_sim.sv``). It fails on any assertion and when
some reason, RATE included, never occurs. In ``make formal`` at commit
d16a2ae it gave 199,363 decisions with every reason, 1,490 of them refused with
RATE and 2,636 permitted through a window.

The bridge proofs (``dv/formal/bridge.sby``) run ``arn_axi_bridge`` with 8
tags and its AR, AW and disposition queues and write data buffer cut to two
entries, because with queues of four the bounded run had not finished step 9
after five minutes. The harness keeps, for each tag, the bursts and W beats
that its permitted request still owes and its turn on its channel. R and B are
tied off, because the bridge only registers them, and a tag may be issued
again as soon as it owes no AXI traffic, which is earlier than the tracker
frees it.

The ``permit`` and ``drop`` proofs close by k-induction at depth 5, with these
invariants asserted and proved beside them (define ``BRIDGE_INVARIANTS``).
Induction alone closes at depth 1. The depth is 5 so that the base case from
reset reaches the step at which each deliberate test bug below fails, and such
a fault gives a failing trace instead of an undecided induction.

- Every queue bank holds at most one record with its pointers at zero, and the
  banks fill in turn from the read bank (``arn_formal_bridge_queue``, bound
  into every ``arn_bridge_queue``).
- A pending second burst belongs to the record at the head of its queue and
  has the ID on AR or AW.
- The queued records and the bursts on AR and AW carry different tags, and
  each matches the bursts that its tag still owes.
- The forwarded records of the disposition queue, and a W beat whose record
  has already left it, match in decision order the writes that still owe W
  beats, with the number of beats owed, and no two of these writes share a
  turn.
- The beat count stays below the data count of the head record, and the flits
  of the queued records end at the harness count of declared flits.
- A buffered flit carries the mark exactly when it is the marked flit. While
  the marked flit is buffered, it is claimed exactly when a queued record
  covers it, and with that record's permit. Every flit declared ahead of the
  buffer has its record's permit in the harness history.

The invariants that read only the bridge are also concurrent assertions in
simulation: the pointer rule in ``arn_fifo_checker``, the bank turn in
``arn_bridge_queue_checker``, and the second burst, beat count and write data
pointers in ``arn_axi_bridge_checker``. The others compare the bridge with
the harness record of issued requests, which rests on the input rules that
``arn_bridge_inputs_checker`` asserts. ABC PDR, run on ``permit`` without
these invariants, proved two of its three assertions within seconds but had
not decided the third after three minutes.

With queues of two the proofs build every queue from flops, so the deep
address queue (``arn_bridge_addr_queue``, used above 16 entries) is in no
proof. It is checked in simulation by ``arn_bridge_addr_queue_checker``, which
asserts these rules:

- No pop while the queue is empty, no more entries than its depth, and no
  more in the flop front than the front depth. The front count is zero
  exactly when the front is empty.
- The entry count equals the front, the transfer in flight and the back store
  together, and the back count equals the distance between its write and
  read positions.
- A push enters the front only while the back store is empty, and the two
  pushes of a cycle go to the same side.
- A transfer reads only from a back store that holds an entry, the front
  takes its word in the next cycle, and it never reads a word written in its
  own cycle.

``arn_port_checker`` asserts that the bridge's issue ready is high in every
cycle after reset, because the address queues hold the burst of every tag and
the disposition queue more records than the link can frame ahead of a full
write data buffer. The bridge's own checker cannot assert it, because the
bridge unit testbench issues records on tags still in flight, which the room
flags then hold off. The port proofs bind no checker, so the rule is checked
in the top-level tests and in ``port.sim``.

The drop proof marks one data flit that the solver picks with a one in bit 0,
and every other flit is zero, which is all the proofs read of W data. The
harness notes the permit of the record that claims the marked flit, whether
the record is issued before or after the flit arrives. The bounded proof
numbered every flit in five bits instead, which does not hold without a
bound, because a flit held on W while 32 others are dropped shares its number
with a later flit.

The bridge has no regulator. A refused request reaches it as a record without
permit, as a denied one does, and the ``permit`` and ``drop`` proofs assume
nothing of such records, so they cover refusals at any number of regulators.
The ``bursts`` proof is bounded at 10 cycles. The cover task ``reach`` shows
that a trace of 10 cycles holds four finished requests, two of them from lane 1
and one split at a page, and one dropped data flit, and that the marked flit
can reach W and can be dropped. It also shows the marked flit dropped under a
well-formed WRITE record of legal geometry without permit, which is what a
refused write gives the bridge, once with that record's tag still owing AXI
traffic to a permitted request, because a refusal takes no tag. Address, length
and fields are checked on one tag that the solver picks. None of the proofs
checks the strobes, WLAST or the line-to-beat mapping of W, or the R and B
path. The invariants name internal signals of ``arn_axi_bridge``,
``arn_bridge_wdata`` and their queues, so renaming them breaks the proofs.

The merger proofs (``dv/formal/merger.sby``) run ``arn_rsp_merger`` with its
order table and slot memory at 8 tags and 8 fault slots, with 2 order-list
sets of 1 way and 1 overflow entry (2 in the fault proof, so that the four
keys of one header flit never fill a set, a case the specification exempts
from the bound). Keys are drawn from eight pairs of source and stream, four in
each set. The response link takes a flit whenever a free input is high, in any
pattern. Each property follows one or two allocations that the solver chooses
and tells their responses apart by a label in the requester tag. The proofs
are bounded:

- ``order`` (depth 10): of two ordered allocations of one key, the later one
  never leaves while the earlier one is pending.
- ``once`` (depth 10): a response of the followed slot leaves only while the
  slot is allocated and unanswered, once per allocation, and for a tag only
  after its done, and the slot retires only once answered.
- ``answer`` (depth 15): once the followed allocation is complete and every
  earlier one has been answered, at most 5 cycles with the link ready and no
  response flit valid pass before its response header flit leaves. With
  ``once`` this gives exactly one answer per allocation, as long as the link
  takes flits and every tag gets its done.
- ``fault`` (depth 15): a fault slot allocated with nothing earlier pending
  on its key is answered within 5 cycles, every cycle counted, from its
  allocation to the handshake of its response header flit, at zero load with
  the link always ready and no data flits. This is the merger's part of the
  stage budget (allocation in cycle 7, or 8 for the second pair, and the
  response header flit valid by cycle 12, or 13), so a fault path with nothing
  earlier on its stream never waits on fabric responses. Zero load means that
  nothing else is pending or allocated but the other headers of the fault's
  flit. The harness takes a tag's done no earlier than 3 cycles after its
  allocation (``MinDoneLatency``), the smallest gap the specification allows,
  because AR or AW is valid 2 cycles after the allocation and AXI5 answers no
  earlier than the cycle after the address handshake. The same rule is a
  concurrent assertion of ``arn_merger_inputs_checker`` in simulation. Depth
  9 is the least that reaches an overrun from reset, and with the bound
  lowered to 4 the task fails at step 6. Step 16 did not finish within 10
  minutes.
- ``fault_idle`` (depth 16): the same bound counted only in cycles with the
  link ready and no response flit valid, with link backpressure and data
  flits. With other keys' done tags competing for the pick, a fault can see 6
  such cycles, which the specification allows, because it gives the bound at
  zero load and for the oldest request only.

The cover task shows that these depths reach four answers on one list,
appends on both lanes and at the tail of a list, a slot freed and allocated
again, a fault answered without an order list, and a lookup repeated after a
stale read. The read data buffer is
cut, so data flits carry free values that no property reads beyond counting
them. Every register and RAM entry that reset leaves undefined starts at zero,
so the proofs do not show that the merger is independent of the initial RAM
contents. The second answer of a freed and reallocated tag needs depth 13, so
``order`` and ``once`` (depth 10) see a tag freed and allocated again but not
answered again. At depth 13 those two had not passed step 10 after 20 minutes,
and PDR stalled at frames 7 to 9 after 15 to 25 minutes, so the merger proofs
stay bounded. A later PDR run of ``once`` had proved one of its assertions and
reached frame 8 when it was stopped at 5 minutes of CPU time. K-induction of
``order`` at depth 1 fails from a state in which the response flit already
carries the label of the later allocation before that allocation is chosen, so
an unbounded proof needs invariants on every label held in the merger (slot
memory, event queues and flit packer) and then on the order of its lists.

The regulator proof (``dv/formal/rate.sby``) runs ``arn_rate_regulator``
alone at 2 regulators. Lookups, checks, retires, register reads and writes,
clears and resets are free in every cycle, within the port's rules: a check
names a regulator below 2 with a cost of 1 to 3, and a retire names a
regulator below 2 and never retires more requests than the harness counts as
accepted and not yet retired on it. The 1,024 tags of the port are not
assumed, so a count can climb to the largest LIMIT. The ``regulator`` task
closes by k-induction at depth 1 and proves these for each regulator:

- ``level_in_burst``: LEVEL is at most BURST. LEVEL is unsigned, so a charge
  below zero would show as a wrap above BURST.
- ``pair_left``: when both lanes of a pair are accepted by one regulator, its
  LEVEL is at least the sum of their costs, so lane B is never accepted on a
  level that lane A's cost emptied.
- ``count_exact``: OUTSTANDING equals the harness count of accepts less
  retires, which is kept wider than the register and never exceeds 2,047.

One invariant is asserted and proved beside them: BURST is at least 3. It
and the properties name internal signals of ``arn_rate_regulator``, so
renaming them breaks the proof.
The cover task ``reach`` (depth 8) shows that a pair can empty a level
exactly (step 2), that lane B can be refused on the level that lane A used
(step 2), that BURST can be lowered under a pair that its regulator accepts
(step 3), and that one regulator can accept two requests and retire two in
one cycle (step 4). The proof does not show that an allowed request is
accepted, and it leaves out REFUSALS, lookups and read data, which rest on the
unit testbench. The same three properties and the invariant are concurrent
assertions of ``arn_rate_regulator_checker``, which is bound in every
simulation.

Port harness
------------

The port proofs (``dv/formal/port.sby``) check one ``arn_port`` at the proof
size (8 regions, 4 windows, 8 tags, 8 fault slots, 8 read lines, 2 order-list sets of 2
ways with 2 overflow entries, receive and write data buffers of 4, a decision
queue of 8, and AR and AW queues of 10 entries in flops), with every RAM
wrapper on its flop model. The request link, the
AXI5 subordinate, the response link and the region table are driven from free
inputs under the specification's rules:

- A flit is held until it is taken.
- R beats and B responses come only for outstanding IDs, with RLAST on the
  last beat of each burst, and a B only after the last W beat of its burst.
- The active table changes only by a COMMIT, which the harness may issue in
  any cycle and which is refused while the next epoch is busy. It loads the
  windows and the translation enable of the port at its edge, and the regions
  and the identity one edge later.
- Translation is not tied off. Every COMMIT brings free windows and a free
  translation enable for the port.

Each proof follows one request that the solver picks. The harness numbers the
headers in request order and places the number in the requester tag and in the
cache and QoS fields, which the port echoes on the response and on AR or AW.
The data flits of the followed request carry a one in bit 0 and every other
data flit is zero. The expected outcome is computed in the harness from the
specification's malformed-header checks, address translation and access
decision, never from the RTL. A header accepted before a COMMIT may be
translated and compared under either table, so a request counts as permitted
when a table active between its acceptance and its AR or AW permits it. The
harness also keeps the translated start pages of the tables that permit it. Its
first burst must go to one of those pages at the header's byte offset, and a
second burst to the start of the page after the first.

The deny and response harnesses build the port with two regulators and write
their registers through the port's regulator window as the register block
does, one word in at most every other cycle, with every byte strobe set. The
solver chooses in each cycle whether to write, which regulator, which of
CONTROL, RATE, BURST and LIMIT, and the ENABLE bit. Every other value comes
from settings chosen at reset for each regulator (partition, rate, burst of 3
or more, limit), so a word only ever holds its reset value or its setting. A
partition then changes only on the first CONTROL write, before the regulator
was ever enabled, and no write is refused, which the deny proof asserts.

The harness finds the followed request's lookup and decision cycles from
``rx_credit_return`` as the specification gives them (section Decision cycle),
counting flits and pulses from reset. From the settings it has written, it
takes the governing regulator in the lookup cycle and judges the decision with
the settings of the decision cycle:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Verdict
     - Condition
   * - must refuse
     - The governing regulator's LIMIT is 0, so a permitted request is refused
   * - must accept
     - LIMIT is 6 or more and the level was loaded from a burst of 18 or more
       when the regulator was last enabled, with no lower burst written since.
       With at most six requests of at most three beats in a trace, such a
       regulator accepts every permitted request
   * - either
     - Any other governed request, whose outcome depends on the other requests
       of the trace and is not predicted

The deny proof adds three checks. The followed request reaches AR or AW only
after its decision cycle and never when it must be refused. A W beat carries
its data only when it is permitted, is no READ, has passed its decision cycle
and need not be refused. No regulator write is answered with an error.

The response proof accepts FAULT with reason RATE and no data flits, for any
opcode, only from a request that a regulator governs and that need not be
accepted, and OK or FABRIC_ERROR only from a request that need not be refused
and whose fabric responses are in. Every response leaves after the request's
last AR or AW. A request that must be refused is complete from its handshake,
whether it is refused or denied, so the progress bound is also checked for it,
counted from the handshake as for a malformed request and checked once the
verdict is known in the lookup cycle (``refusal_progress``).

The cover task ``port.reach`` runs the deny harness to depth 11 and reaches a
request that must be refused and that every table it could see permits (step
7), governed and must-accept requests on AR or AW, and the followed request's
data on W (step 10). The order and owner proofs build the port with one
regulator that is never enabled.

Every check and cover of the deny and response harnesses is written once,
through a macro that gives SymbiYosys an immediate assertion or a cover
statement and simulation a concurrent assertion or a hit count, as in the
matcher harness. ``port.sim`` builds both harnesses in Verilator with
``ARN_FORMAL_SIM`` defined, with the checkers of ``rtl/arn_checkers.f``
bound, and drives them from one random stream for 200,000 cycles, in traces of
64 cycles that each start with a reset and a new followed request
(``dv/formal/arn_formal_port_sim.sv``). Headers use two partitions, which
every regulator setting also uses, a COMMIT is offered in one cycle of four
and a regulator write in one of two. The run fails on any assertion and when
a cover is never hit. Beyond those of the deny harness it requires a RATE
answer, one from a regulator that need not refuse (a refusal by level or
count), a RATE answer checked against the progress bound, and an OK answer to
a governed request. In ``make formal`` at commit d16a2ae it ran 3,125 traces
and gave 79 RATE answers, 59 of them from a regulator that need not refuse and
11 checked against the progress bound, and 330 OK answers to governed
requests.

.. list-table:: Proofs in ``make formal BUILD=<folder> JOBS=2`` at commit 789c224
   :header-rows: 1
   :widths: 40 8 16 7 8 8 8

   * - Property
     - Unit
     - Kind
     - Depth
     - Result
     - Time
     - Limit
   * - ``tracker.tag``: a tag is taken only while free, never by both lanes,
       and every tag is in exactly one place
     - tracker
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 8 s
     - 60 s
   * - ``tracker.fault``: the same for fault slots
     - tracker
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 9 s
     - 60 s
   * - ``tracker.line``: a read line is taken only while free, never twice in a
       cycle, and every line is in exactly one place
     - tracker
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 128 s
     - 480 s
   * - ``tracker.axi_id``: an AXI ID is reused only after every response of its
       previous request has arrived and left
     - tracker
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 11 s
     - 60 s
   * - ``matcher.decision``: every decision of both lanes follows the access
       rule, translation included, under the windows of its translation cycle
       and the regions of the same commit, and carries the translated address
     - translation stage and range matcher
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 51 s
     - 180 s
   * - ``bridge.permit``: no AR, AW or W beat for a request not issued as
       permitted
     - bridge
     - k-induction (smtbmc, bitwuzla)
     - 5
     - pass
     - 9 s
     - 60 s
   * - ``bridge.bursts``: each permitted request gives its bursts in decision
       order, two with one ID at a page crossing
     - bridge
     - bounded (smtbmc, bitwuzla)
     - 10
     - pass
     - 77 s
     - 300 s
   * - ``bridge.drop``: no data flit of a denied or malformed request reaches W
     - bridge
     - k-induction (smtbmc, bitwuzla)
     - 5
     - pass
     - 10 s
     - 60 s
   * - ``bridge.reach``: a trace of 10 cycles finishes four requests, two from
       lane 1, one split, and drops a flit, others send or drop the marked
       flit, and a refused write drops it
     - bridge
     - cover
     - 10
     - pass
     - 30 s
     - 120 s
   * - ``merger.order``: responses of an ordered key leave in allocation order
     - merger
     - bounded (smtbmc, bitwuzla)
     - 10
     - pass
     - 86 s
     - 300 s
   * - ``merger.once``: a slot is answered only while allocated and unanswered,
       once per allocation, a tag only after its done
     - merger
     - bounded (smtbmc, bitwuzla)
     - 10
     - pass
     - 93 s
     - 420 s
   * - ``merger.answer``: a complete allocation with every earlier one answered
       leaves within 5 idle link cycles
     - merger
     - bounded (smtbmc, bitwuzla)
     - 15
     - pass
     - 80 s
     - 180 s
   * - ``merger.fault``: a fault with nothing earlier on its key leaves within
       5 cycles of its allocation at zero load, with the link always ready
     - merger
     - bounded (smtbmc, bitwuzla)
     - 15
     - pass
     - 70 s
     - 240 s
   * - ``merger.fault_idle``: a fault with nothing earlier on its key leaves
       within 5 idle link cycles at zero load
     - merger
     - bounded (smtbmc, bitwuzla)
     - 16
     - pass
     - 101 s
     - 240 s
   * - ``merger.cover``: the depth reaches four answers on one list, appends on
       both lanes and at the tail, reuse and a fault without a list
     - merger
     - cover
     - 12
     - pass
     - 21 s
     - 120 s
   * - ``port.deny``: a request reaches AR or AW only if it is well formed and
       a table active between its acceptance and the transfer permits it, on
       the channel of its opcode, with its first burst at a page that such a
       table translates it to and at the header's byte offset, its second at
       the start of the next page, and no more bursts than its geometry gives.
       With two regulators, a request that must be refused never reaches AR,
       AW or W, and its data never reaches W
     - port
     - bounded (smtbmc, bitwuzla)
     - 11
     - pass
     - 91 s
     - 2,100 s
   * - ``port.response``: every response header belongs to an accepted
       request. The tracked request is answered at most once, with opcode,
       requester tag, source and stream echoed and status, reason and dcount
       as specified, and within the bound of the specification (Flow control
       and freedom from deadlock). A refusal is FAULT with reason RATE and no
       data flits, only from a governed request, and one that must be refused
       is answered within the bound. Response flits are framed as specified and
       hold valid and header fields while stalled, and RREADY and BREADY stay
       high
     - port
     - bounded (ABC ``bmc3``)
     - 16
     - pass
     - 171 s
     - 780 s
   * - ``port.order``: no later ordered response of the tracked request's key
       leaves before it, in an earlier cycle or in an earlier slot of the same
       header flit
     - port
     - bounded (ABC ``bmc3``)
     - 16
     - pass
     - 87 s
     - 360 s
   * - ``port.owner``: a tag, fault slot or read line is taken only while free
       and freed only while owned, never by both lanes in one cycle, and an AXI
       ID is reused only after the response of its previous request has left
     - port
     - bounded (ABC ``bmc3``)
     - 14
     - pass
     - 82 s
     - 2,040 s
   * - ``port.reach``: a request that must be refused is decided, governed and
       must-accept requests reach AR or AW, and the followed request's data
       reaches W
     - port
     - cover
     - 11
     - pass
     - 46 s
     - 240 s
   * - ``rate.regulator``: every level stays within 0 and its burst, lane B
       is never accepted on a level that lane A emptied, and every outstanding
       count is exact
     - bandwidth regulator
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 2 s
     - 60 s
   * - ``rate.reach``: a pair empties a level, lane B is refused on the level
       lane A used, BURST is lowered under an accepted pair, and two accepts
       meet two retires
     - bandwidth regulator
     - cover
     - 8
     - pass
     - 2 s
     - 60 s
   * - ``matcher.sim``: the checks and input rules of ``matcher.decision`` as
       concurrent assertions over 200,000 random cycles, with every reason
       reached
     - translation stage and range matcher
     - simulation (Verilator)
     - none
     - pass
     - 5 s
     - 720 s
   * - ``port.sim``: the checks of ``port.deny`` and ``port.response`` as
       concurrent assertions over 200,000 random cycles, with every cover hit
     - port
     - simulation (Verilator)
     - none
     - pass
     - 21 s
     - 720 s

The results, depths and times are those of ``make formal BUILD=<folder>
JOBS=2`` at commit 789c224, run on the 8-core machine while other jobs kept
its load average at about 13. Each time is the wall-clock time of the task
from the start of SymbiYosys, or for ``matcher.sim`` and ``port.sim`` of the
Verilator build and run. Each task took less than half of its limit. The
target took 10 min 52 s and 1,108 CPU seconds (user and system time of
``/usr/bin/time -v make formal``). Its C++ compiles came from the compiler
cache that an earlier run of the same sources had filled. In that run, at
commit d16a2ae, the two simulations took 27 s and 224 s and the target
1,153 CPU seconds in 14 min 4 s. Before the regulators, in the two-core
``.ci/run`` of commit 17c5884, the deny proof took 36 s and the response
proof 65 s. The deny proof moved from Yices to Bitwuzla, because Yices had
not finished step 10 after 10 minutes once the harness translated.

The port proofs are bounded and close nothing by induction. The first AR or AW
can appear in step 10 and the first response in step 13, so the deny proof
sees the first one or two requests issued, and the response and order proofs
see the first response flits. To keep the solvers within time, each proof
leaves this out:

- Addresses, region pages and window bases lie in the lowest 16 pages, window
  sizes in 0 to 7 (every size from 4 up acts alike on these pages), and
  sources in 0 to 15. Only header
  slots 0 and 1 are used, so the second pair of a flit is not exercised, and a
  trace carries at most six requests. The requester tag, cache and QoS fields
  carry the request number and are not free.
- ``arn_region_table`` is not in the proofs. The harness takes its place on the
  table interface, loads the regions one edge after the windows, delays the
  priority copies as the interface expects and refuses a COMMIT as the
  specification does.
- Data flits are zero but for bit 0 of the followed request's flits, and R
  data is zero. Only the deny proof reads payload beyond the header fields,
  that one bit on W, so the tools cut the rest of the data path.
- The response proof checks the status and reason of a fabric or malformed
  response exactly, but for a denied request only that it is POISON or FAULT
  with an access reason (SOURCE to PERMISSION, or TRANSLATE). It checks the progress bound for malformed requests
  and for permitted ones whose fabric responses are in, but not for
  well-formed denied ones, because telling those apart needs the access
  decision, which only the deny proof carries.
- The ownership proof checks AXI IDs at the link, and tags, fault slots and
  read lines through a checker bound to the port's allocation and retirement
  interfaces (``arn_formal_owner_check``). The same rules run in simulation as
  concurrent assertions in ``arn_port_checker``. Both, and the tracker
  proofs, keep the owners in ``arn_owner_track``, one instance per resource.
- The regulators are checked only through the verdicts above. No proof checks
  LEVEL, OUTSTANDING or REFUSALS, the update rule, the pair rule of lanes A
  and B, the timing of settings writes or the write refusals, and a refusal
  by level or count is accepted but not predicted. Writes carry full strobes
  and only the settings chosen at reset, no register is read, and STATS_CLEAR
  is never written. The order and owner proofs see no refusal.

Yosys with ``read_slang`` turns a variable that is never driven into an
independent free value at each place it is read, so an ``anyseq`` or
``anyconst`` attribute does not give one shared value. The harnesses therefore
take every free choice from top-level inputs. The deny and response harnesses
load the tracked request and the regulator settings from inputs in the reset
cycle, so that their simulation can pick new ones at each reset, and the
other harnesses pick the tracked request with a register that holds its own
unset initial value.

Deliberate test bugs
--------------------

Each property was shown to fail. A fault of one line (two for the window
prefix of ``arn_addr_translate``) was applied to a copy of the RTL outside the
repository and the proof run on it. These are deliberate test bugs, and the
faulty copies are not kept. The step is the cycle after reset in which the
counterexample fails. A proof by induction that meets such a fault ends
undecided, which fails ``make formal``, and a bounded run from reset then gave
the failing trace of the table. The bridge copies were run from reset at 10
cycles with and without ``BRIDGE_INVARIANTS``, to give both the first invariant
to fail and the step at which the property itself fails. The matcher copies
were run from reset at 8 cycles with SymbiYosys continuing past each failure,
to give the same two figures, and each of them also fails ``matcher.sim``.

These faults are not part of ``.ci/run``, so no row comes from the run of
the proof table. The rows were measured on three states of the RTL:

- The tracker and merger rows were run on the release 1.0 RTL (commit
  b06347b). Both units have changed since, to carry each request's regulator,
  and these rows have not been run on the RTL with regulators.
- The port and matcher rows, and the lowered response bound below the table,
  were run on the RTL of commit 07dd877, which already has the translation
  stage. The range matcher (its next-page bits) and the bridge (its queue
  record types) have changed since, and these rows have not been run on the
  RTL of commit 745b807.
- The three bridge rows were run again on the RTL with translation (commit
  745b807), after the bridge and its proof took their queue record types from
  the package, and each failed at the step the table gives.
- The six regulator rows of ``port.deny`` and ``port.response`` were run on
  the RTL with regulators (commit 0bbde60) with the regulator harness. The
  copies with the matcher fault and the tracker fault also fail ``port.sim``,
  where the bound checkers of ``arn_range_matcher`` and ``arn_port`` fire
  first. Of the checks added with the regulators, ``answered_after_axi`` has
  not been shown to fail.

ABC reports the failing frame of a ``bmc3`` run in its log, but SymbiYosys
then stops with an error in ``yosys-witness`` while it converts the trace,
also on the release 1.0 tree, so ``make formal`` shows such a run as ERROR
and no trace is written. The steps of the ``port.response``, ``port.order``
and ``port.owner`` rows are ABC's frames, and each failing assertion is the
one behind the output number that ABC gives. The assertions of the response
harness carry names, and ``model/design_aiger.ywa`` lists them in output
order.

.. list-table::
   :header-rows: 1
   :widths: 14 46 28 12

   * - Proof
     - Fault applied to the copy
     - Assertion that failed
     - Step
   * - ``port.deny``
     - ``arn_axi_bridge``: the AW queue no longer checks the permit bit
       (``aw_push[lane] = issue.valid[lane] && req[lane].opcode != OP_READ;``)
     - The tracked request reaches AW although no table permits it
     - 10
   * - ``port.deny``
     - ``arn_addr_translate``: the translated page is not written into the
       address (``translated_req[lane].addr[ADDR_W-1:PAGE_OFFSET_W] =
       request.addr[ADDR_W-1:PAGE_OFFSET_W];``)
     - The tracked request's first burst is at no page that a permitting
       table translates it to
     - 10
   * - ``port.deny``
     - ``arn_range_matcher``: the regulator's verdict is not applied
       (``decision[lane].permit = table_decision[lane].permit;``)
     - A request that must be refused reaches AR or AW (``refused_off_axi``)
     - 10
   * - ``port.deny``
     - ``arn_rate_regulator``: lane A ignores LIMIT
       (``&& lane_outstanding[0] < lane_limit[0]`` removed from ``pass_first``)
     - The data of a request that must be refused reaches W
       (``refused_data_off_w``)
     - 10
   * - ``port.deny``
     - ``arn_rate_regulator``: a CONTROL write that changes PARTITION is
       always refused (``&& access_outstanding != '0`` removed)
     - A legal regulator write is answered with an error
       (``rate_write_taken``)
     - 1
   * - ``port.deny``
     - ``arn_axi_bridge``: every data flit is forwarded
       (``disposition_forward[lane] = 1'b1;``)
     - The followed request's data reaches W although it was not permitted or
       must be refused (``refused_data_off_w``)
     - 10
   * - ``port.response``
     - ``arn_req_tracker``: a refused READ is answered like a denied one, POISON
       with its lines (``&& candidate[lane].reason != RSN_RATE`` removed)
     - The refusal's response carries data flits (``data_count``)
     - 13
   * - ``port.response``
     - ``arn_req_tracker``: a refusal takes a tag instead of a fault slot
       (``&& candidate[lane].reason != RSN_RATE`` added to ``need_fault`` and
       to the record's ``fault``, two lines)
     - A request that must be refused is not answered within the bound
       (``refusal_progress``)
     - 14
   * - ``port.response``
     - ``arn_merger_flit_packer``: the response queue is never popped
       (``assign response_pop_count = '0;``)
     - The tracked request is answered a second time
     - 14
   * - ``port.order``
     - ``arn_req_tracker``: every request is taken as unordered
       (``alloc_record[lane].ordered = 1'b0;``)
     - A later response of the tracked request's key leaves first
     - 13
   * - ``port.owner``
     - ``arn_req_tracker``: both lanes get slots of the same parity
       (``slot_odd[1] = slot_odd[0];``)
     - One tag is allocated on both lanes in one cycle
     - 8
   * - ``tracker.tag``
     - ``arn_req_tracker``: lane 1's retired tag is returned with lane 0's
       upper bits (``retire_tag[lane][TagW-1:1]`` read as
       ``retire_tag[0][TagW-1:1]``)
     - A tag is no longer in exactly one place
     - 9
   * - ``tracker.fault``
     - ``arn_req_tracker``: the same for retired fault slots
       (``retire_fault[lane][FaultW-1:1]`` read as
       ``retire_fault[0][FaultW-1:1]``)
     - A fault slot is no longer in exactly one place
     - 7
   * - ``tracker.line``
     - ``arn_req_tracker``: the second lane's read lines start at the head
       (``head == line + int'(need_lines[0])`` changed to ``head == line``)
     - A read line is no longer in exactly one place
     - 4
   * - ``tracker.axi_id``
     - ``arn_tracker_tag_state``: a tag is done without its write responses
       (``&& (b_received_r == expected_r[b_tag])`` removed)
     - A tag is done while responses are still owed
     - 6
   * - ``matcher.decision``
     - ``arn_range_matcher``: the group resolve reads the live priority
       instead of its stage copy (``table_in.priority_stage1[g*GroupSize+i]``
       changed to ``table_in.region[g*GroupSize+i].priority_level``)
     - ``first_groups`` (induction), and from reset the decision itself
       (``decision_rule``)
     - 3 (invariant), 5 (decision)
   * - ``matcher.decision``
     - ``arn_addr_translate``: the highest-indexed window wins (``<< 1`` and
       ``<< span`` changed to ``>> 1`` and ``>> span`` in the prefix OR of the
       hits below each window)
     - ``translated_request`` and ``translated_fields``, then
       ``decision_rule``
     - 2 (invariant), 5 (decision)
   * - ``matcher.decision``
     - ``arn_addr_translate``: the translated page keeps one bit too many
       (``table_in.window_keep[w]`` changed to
       ``{table_in.window_keep[w][PAGE_W-2:0], 1'b1}`` in the selected mask)
     - ``translated_request``, then ``decision_rule``
     - 2 (invariant), 5 (decision)
   * - ``matcher.decision``
     - ``arn_range_matcher``: TRANSLATE only when some region hits, so
       NO_MATCH comes first (``&& hit[lane] != '0`` added to the TRANSLATE
       condition)
     - ``first_carry``, then ``decision_rule``
     - 3 (invariant), 5 (decision)
   * - ``matcher.decision``
     - ``arn_range_matcher``: the decision carries the epoch of the compare
       cycle instead of the translation cycle (``req_in.epoch`` changed to
       ``table_in.epoch``)
     - ``first_carry``, then ``decision_rule``
     - 3 (invariant), 5 (decision)
   * - ``bridge.permit``
     - ``arn_axi_bridge``: the AR queue no longer checks the permit bit
       (``issue.permit[lane] &&`` removed from ``ar_push``)
     - The queued tag and queued burst invariants (induction), from reset the
       bursts owed by a queued read, and without the invariants AR for a
       request not issued as permitted
     - 2 (invariant), 3 (AR)
   * - ``bridge.bursts``
     - ``arn_axi_bridge``: the second burst of a page crossing takes the first
       page (``req[lane].start_page + 1'b1`` changed to
       ``req[lane].start_page``)
     - The tracked request's second burst has the wrong address
     - 4
   * - ``bridge.drop``
     - ``arn_axi_bridge``: every data flit is forwarded
       (``disposition_forward[lane] = 1'b1;``)
     - The marked flit and declared flit invariants (induction), from reset
       the permit of a declared flit, and without the invariants a data flit
       of a denied request on W
     - 2 (invariant), 3 (W)
   * - ``merger.order``
     - ``arn_merger_order_table``: a second append to a new key in one cycle
       opens its own list (``assign chain = 1'b0;``)
     - A done tag leaves before the tag ahead of it on its key
     - 6
   * - ``merger.once``
     - ``arn_rsp_merger``: a slot is emitted without being done
       (``assign emit_valid = emit_pending;``), and, as a second fault, the
       response queue is never popped (``assign response_pop_count = '0;``)
     - A tag is answered before its done, and a slot is answered and retired
       a second time
     - 7, 7
   * - ``merger.fault``, ``merger.fault_idle``, ``merger.answer``
     - ``arn_rsp_merger``: allocation events never compete for the pick in
       their first cycle
     - A lone fault waits 6 cycles with the link idle
     - 7

The ``rate.regulator`` rows below were run on the RTL of commit 153bd72,
each by the k-induction task, which ends undecided, and by a bounded run of 8
cycles from reset, which gives the step. The two rows of ``threshold_held`` name an
assertion that left the proof with the register of BURST less RATE in commit
bcdd5d3. No row has been run again on the later RTL.

.. list-table::
   :header-rows: 1
   :widths: 14 46 28 12

   * - Proof
     - Fault applied to the copy
     - Assertion that failed
     - Step
   * - ``rate.regulator``
     - ``arn_rate_regulator``: the checked lanes keep the old cap and
       threshold when BURST is lowered in their cycle
     - ``level_in_burst``
     - 4
   * - ``rate.regulator``
     - ``arn_rate_regulator``: lane B of a pair compared with its own cost
       only
     - ``pair_left``
     - 2
   * - ``rate.regulator``
     - ``arn_rate_regulator``: two accepts count as one
     - ``count_exact``
     - 3
   * - ``rate.regulator``
     - ``arn_rate_regulator``: two retires count as one
     - ``count_exact``
     - 4
   * - ``rate.regulator``
     - ``arn_rate_regulator``: the update takes lane B's lone check in a pair
     - ``count_exact``
     - 3
   * - ``rate.regulator``
     - ``arn_rate_regulator``: a RATE write keeps the old RATE in the
       threshold
     - ``threshold_held``
     - 2
   * - ``rate.regulator``
     - ``arn_rate_regulator``: the reset value of BURST less RATE is 2 beats
     - ``threshold_held``
     - 1
   * - ``rate.regulator``
     - ``arn_rate_regulator``: BURST 2 taken without PSLVERR
     - ``burst_legal``
     - 2
   * - ``rate.regulator``
     - ``arn_rate_regulator``: lane B of a pair checked against LIMIT without
       lane A's count
     - ``count_exact`` (induction). No failure within 8 cycles from reset,
       because the count must first reach 2,046.
     - none

A refused lane A that still charges lane B refuses requests that should be
accepted, and the proof passes on that copy, because it checks no acceptance
of an allowed request. The unit testbench catches it.

With the bound lowered from 12 to 11 cycles in a copy of the response
harness, the response proof fails in step 13 on the RTL of commit 07dd877, so
a lone malformed request does use all 12 cycles.

The record layout checks of the tracker and matcher harnesses were shown to
fail on deliberate test bugs, applied to copies of the harness of commit
3e12742 outside the repository. The faulty copies are not kept. A second regulator field after the first, or the
regulator moved ahead of the epoch, in the tracker's stage record copy makes
``tracker.tag`` fail ``record_layout`` in the base case at step 0. The same
two faults in the matcher's carry copy make ``matcher.decision`` fail
``record_layout`` at step 0, and with the doubled field ``matcher.sim`` stops
at its first clock edge.

No proof here includes ``arn_region_table``, so a fault that loads the regions
at the same edge as the windows is left to simulation, where
``arn_region_table_checker`` asserts the edge of each load.

Mutants
=======

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv`` to a
copy of the tree and runs the test named for it, a unit testbench or a
top-level test on its first seed. The table gives each fault as id, file,
line, kind (control or data), old text, new text and test. Its lines were
drawn with ``shuf`` by ``dv/mutants/draw.py``, which picks each fault from a
fixed list of operators. A row leaves the table only if it does not build or
its line is gone, and a later draw only adds rows.

A fault counts as caught when its test fails on a check, an assertion or its
cycle watchdog, which the run log must show. A build error, a run past 900 s
or a run that stops without such a line (a crash) is never counted as
caught. A survivor must be proved equivalent by eqy
(``dv/mutants/equivalent.tsv``) or waived with its reason
(``dv/mutants/waivers.tsv``, at most two). Otherwise the target fails.

Each fault is applied to its own copy, and through ccache its build compiles
only the groups of C++ files that the changed line reaches. The faults of the
tests with the longest builds start first (the top-level rows, then
``range_matcher``), so that the rows of one test build side by side.
``MUTANT_JOBS`` sets how many copies run at a time (by default one per core).
Each copy also reserves memory out of what the machine has available at the
start, less 2 GB: 5 GB for a top-level row and 3 GB for a unit row. A copy
starts only when its reservation fits, the next row in order that fits going
ahead of a top-level row that does not. A top-level build with two jobs peaks
at about 4.3 GB (1.4 GB of Verilator holding the translated design while two
compiler jobs of up to 1.4 GB run), so five of them side by side with the
former grouping needed about 32 GB. Each fault reports its build, run and proof times, and the summary
gives the number of compilations that the cache answered. A fault whose
copy does not build is built once more alone after the others, and its first
build log is printed, so that a machine short of memory or disk is told apart
from a fault that does not compile. A fault that fails both builds counts as
failed. The mutants are built with the flags of ``make test``, so that the
files a fault does not reach come from the compiler cache of its unit build.
Verilator would group the generated C++ files by the number of build jobs,
which differs between ``make test`` and the mutant copies, so every unit build
groups them in eight (``--output-groups 8``) and the top-level build in 16
(``--output-groups 16``). A top-level mutant in ``arn_port`` then rebuilds in
about 92 CPU seconds with 39 of its 40 compilations from the cache, against
about 250 with one group per job, and a ``range_matcher`` mutant in 27 against
77 with two groups. The full builds cost about 8% more CPU time in more groups
(516 against 478 CPU seconds for the top level).

A survivor listed in ``dv/mutants/equivalent.tsv`` is compared with the
design by ``dv/mutants/equiv.sh`` in the mutated module of port 0 alone,
flattened below it, at the proof size with 4 windows. eqy matches the
registers and outputs of the two netlists by name and cuts the module into
partitions at the matched nets, with all bits of a net in one partition
(``join *``). Each partition is proved by k-induction of depth 5 in
SymbiYosys (smtbmc with Yices) for any common value of its matched inputs. A
pass therefore means that the mutant has the same outputs and matched
registers as the design in every cycle after the same reset. Note that eqy
does not compare a bit whose value in the design is undefined, such as a
register without reset that has not been written since reset. A partition
that is not proved within depth 5 and 300 s fails the mutant. A row of
``dv/mutants/equivalent.tsv`` may name, in a third column, modules that stay
black boxes on both sides. Their inputs are still compared, so the row's line
must lie outside them. M35 keeps the log RAMs of the logger as black boxes,
because each of their 2,048 words would otherwise be a partition of its own.

Before the mutant is proved, the script runs the same proof on the probe
module ``dv/mutants/arn_equiv_probe.sv`` against itself and against five
faults of its own, each selected by a parameter set to one. The identical
module must pass and every fault must give a counterexample. Otherwise the
mutant is reported as not proved. The probe takes about 6 s and 11 CPU
seconds.

.. list-table:: Probe faults
   :header-rows: 1
   :widths: 25 55 20

   * - Parameter
     - Change
     - Expected
   * - (none)
     - identical module
     - pass
   * - ``HeldInverted``
     - next state of the flop with reset and enable inverted
     - fail
   * - ``SampledInverted``
     - next state of the flop without reset or enable inverted
     - fail
   * - ``ResetChanged``
     - reset value of the held flop set to one
     - fail
   * - ``EnableChanged``
     - enable of the held flop inverted
     - fail
   * - ``GatedInverted``
     - combinational output inverted
     - fail

The ``sat`` strategy of eqy must not be used for these proofs. It calls the
Yosys ``sat`` command with ``-set-init-undef`` and ``-set-def-formal``, and
with Yosys 0.69 no trace of any length satisfies both options once the
problem holds a register without an initial value. The base case and the
induction step then hold for any property, so a partition with a register
always passes, while a partition of combinational logic is still checked. An
earlier version of the script used this strategy and passed the four register
faults of the probe module. M16, M18 and M56 were proved again with the
current script, each on its own copy of the sources with its fault applied.
Two register faults were run as well and must fail: M26 (the reset value of
``beat`` set to all ones, which its test kills) and the next state of
``req_out.valid`` inverted in ``arn_addr_translate`` on a scratch copy. The
earlier script passed the second one. For a failed partition the script
prints the path of its counterexample trace. The times below include the
probe.

.. list-table:: Mutant proofs (two eqy jobs on a shared eight-core machine)
   :header-rows: 1
   :widths: 10 30 15 15 15 15

   * - Mutant
     - Module
     - Partitions
     - Result
     - Wall time
     - CPU time
   * - M16
     - ``arn_bridge_wdata``
     - 158
     - pass
     - 148 s
     - 260 s
   * - M18
     - ``arn_req_tracker``
     - 552
     - pass
     - 225 s
     - 354 s
   * - M56
     - ``arn_addr_translate``
     - 42
     - pass
     - 30 s
     - 46 s
   * - M35
     - ``arn_viol_logger``, log RAMs as black boxes
     - 56
     - pass
     - 110 s
     - 188 s
   * - M87
     - ``arn_regs``
     - 38
     - pass
     - 121 s
     - 87 s
   * - M90
     - ``arn_rsp_merger``, RAMs as black boxes
     - 688
     - fail (``emit_regulator``)
     - 311 s
     - 697 s
   * - M26
     - ``arn_bridge_wdata``
     - 158
     - fail (``beat``)
     - 136 s
     - 294 s
   * - ``req_out.valid`` inverted
     - ``arn_addr_translate``
     - 42
     - fail (``req_out.valid``)
     - 28 s
     - 52 s

The table holds 80 rows, 40 in control logic and 40 in data paths. M51 to M62
were drawn only from the lines that address translation added or changed since
release 1.0 (``draw.py --since b06347b``), six in control logic and six in data
paths. M63 to M74 were drawn in the same way from ``arn_rate_regulator.sv``
alone (``draw.py --since cde4b12``), six in control logic and six in data
paths, M75 to M78 after the regulator's write path was restaged, and M80 to
M83 and M93 to M95 after its check was restructured; each runs against the
``rate_regulator`` unit testbench. M85 to M92 were drawn from the regulator
lines outside ``arn_rate_regulator.sv`` (section Regulator rows below). M96
to M99, two in control logic and two in data paths, were drawn from
``arn_bridge_addr_queue.sv`` and run against the ``axi_bridge`` unit
testbench, whose full-size bridge builds that queue. The
rows of existing lines were moved to the lines that now hold them
(``draw.py --relocate``). These rows need a note:

- M03 and M40 apply the same fault to the same line of ``arn_regs.sv`` (the
  reset test of its register process), so the table holds 79 distinct faults.
  Both rows stay, because a row leaves only when it does not build or its line
  is gone.
- M41 set the reserved bits of PARAMS to ones until PARAMS [31:28] took the
  number of regulators and that line was gone. It now sets the field to
  ``NumRegulators`` instead of ``NumRegulators`` - 1.
- M16 (``arn_bridge_wdata``) and M18 (``arn_req_tracker``) survive their tests
  and are proved equivalent by eqy. Both change only the bound of a loop in
  combinational logic.
- M35 (one more pass of the loop that selects the drop counter of each
  record) was killed before the drop counter select was given a case over
  every reason code. It now survives its test, because the extra pass writes
  past the end of the select array, which changes nothing, and it is proved
  equivalent by eqy with the log RAMs as black boxes.
- M43 (one more read-line index copied into the allocation record) survives
  and is waived, because the response flit packer reads only as many line
  entries as the data count.
- M47 (the reset value of the matcher's decision valid set to one) gives a
  decision in the cycle after reset ends that no request made. The
  ``range_matcher`` unit testbench of the check pipeline now checks that no
  decision is valid in the first cycle after reset, beside the assertion of
  ``arn_range_matcher_checker`` that every decision follows a request on its
  lane.
- M56 (the size check of ``arn_addr_translate`` with ``&&`` for ``||``)
  survives, because no legal ``NumWindows`` reaches the check. It is proved
  equivalent by eqy, and the netlists that eqy reads for the design and the
  mutant differ only in their source locations.
- M59 (the load flag of the regions and identities set in reset) survives and
  is waived, so both waivers are now used. In the first cycle after reset the
  active regions and identities copy the shadow bank, which still holds its
  reset values, and these equal the reset values of the active copies. No
  output changes, but eqy cannot prove it, because the flag itself differs in
  that cycle.
- M62 (one window too many in the compare loop of ``arn_addr_translate``) is
  rejected by slang for its index out of range, but Verilator builds it with
  warnings, and an assertion of ``arn_addr_translate_checker`` in the
  ``range_matcher`` unit testbench kills it.
- M71 set the reset value of the regulator's registered refusal indices to
  ones. It survived: the refusal valid bits are reset, so an index is read only
  after a decision cycle has loaded it, and no output changed, but eqy compares
  the indices themselves, which differ in the first cycle after reset, so it
  could not prove the fault equivalent, and both waivers are used. The
  indices are data qualified by those valid bits, so their reset was taken out
  of the design; the row's line is gone and the row left the table.
- M63, M64, M66 and M69 left the table because the staged register writes of
  the regulator removed their lines (the partition and burst checks and the
  write select of the old write decode, and the burst clamp select). M75 to
  M78 were then drawn from the lines changed since ``153bd72``
  (``draw.py --since 153bd72 5``, which found four lines with an operator of
  the list), two in control logic and two in data paths.
- M72 (the charge of the old refill function) and M73 (the update's pick of
  lane B's pair check) left the table, because the restructured check of
  commit bcdd5d3 removed their lines. M79 to M83 were then drawn from the
  lines changed since ``d2026f5`` (``draw.py --since d2026f5 8``, which found
  one control line with an operator of the list, so it added five rows). The
  test of a lowered BURST in commit 67bf973 removed the line of M79 (the spill
  compare with ``>=`` for ``>``), so M79 left the table too, and three rows
  were drawn in the same way (``draw.py --since d2026f5 4``). The draw
  numbered them M84 to M86, and they were renumbered M93 to M95 when the
  table was merged with the rows of the next section. M80 to M83 and M93 to
  M95 are one fault in control logic and six in data paths.
- M78 (no PSLVERR for a short BURST) sits on one of two identical lines. The
  relocation for commit bcdd5d3 moved it to the other one, in the partition
  refusal, and the relocation for commit 67bf973 moved it back to the line it
  was drawn from.
- On commit 67bf973 the ``rate_regulator`` unit testbench kills all 16
  regulator rows (M65, M67, M68, M70, M74 to M78, M80 to M83 and M93 to
  M95, numbered M84 to M86 in that run). M80, M82, M93 and M95 are stopped by
  an assertion of ``arn_rate_regulator_checker``
  before a check of the testbench fails, and the other twelve fail a check of
  the testbench first.
- M74 (one regulator too many in the refusal counter loop) writes past the
  end of the counters. Verilator builds it, and the ``rate_regulator`` unit
  testbench kills it at 2 regulators on a wrong REFUSALS count of regulator 0.
- M87 (the regulator count check of ``arn_regs`` with ``&&`` for ``||``)
  survives, because no legal ``NumRegulators`` reaches the check, as with M56.
  It is proved equivalent by eqy in ``arn_regs``.
- M90 (the regulator of a fault slot's response set to all ones instead of
  zero) survived its test at first. The flit packer of the merger clears the
  valid bit of the regulator returned at a retirement unless the slot is a
  tag, and the regulator reads the index only under that bit, so no output of
  the block changes. eqy matches ``emit_regulator`` by name, which holds the
  changed value, and found a counterexample in that partition (the proof
  table above). The merger's bound checker now asserts that a response of a
  fault slot carries no regulator, because a fault slot never holds a
  regulator count, and the ``rsp_merger`` unit testbench then stops on that
  assertion at cycle 27 (run on commit ded897e with the assertion added).
- M91 (one lane too many in the refusal loop of ``arn_port``) writes past the
  end of the refusal flags. Verilator builds it, and in its simulation the
  violation logger received a record with a reason code that the log does
  not take, so the logger checker stopped ``reg_latency`` at cycle 283.

Regulator rows
--------------

M85 to M92 were drawn over the lines that the regulator work added or changed
outside ``arn_rate_regulator.sv``, with one test named for each file:

.. code-block:: bash

   python3 dv/mutants/draw.py --since cde4b12 8 \
       rtl/arn_port.sv:top-reg_corners \
       rtl/arn_range_matcher.sv:unit-range_matcher \
       rtl/arn_req_tracker.sv:unit-req_tracker \
       rtl/arn_rsp_merger.sv:unit-rsp_merger \
       rtl/arn_merger_flit_packer.sv:unit-rsp_merger \
       rtl/arn_regs.sv:unit-region_table \
       rtl/arn_stats.sv:unit-stats

The draw found 28 free lines with an operator of the list, 6 of them in
control logic. The pool holds every line that ``git diff`` reports as changed,
so it includes two lines of the region compare whose only change was their
alignment. ``arn_stats.sv`` has no such line, and ``arn_firewall.sv``, which
steers the regulator window to the ports, was not drawn from. The draw
numbered the rows M79 to M86, and they were renumbered M85 to M92 before the
table was committed, so that M79 to M84 stay free for rows of
``arn_rate_regulator.sv``.

Each row was then given the shortest test that meets its line with a
regulator in play. The ``range_matcher`` unit testbench governs no request
(its regulator lookup answers with no regulator), so it only sees M85, which
changes the reason of ungoverned decisions as well. ``arn_port.sv`` has no
unit testbench. Of ``reg_corners``, ``reg_latency``, ``reg_reset``,
``reg_commit`` and ``reg_registers``, ``reg_latency`` has the shortest run
with both permitted and refused requests (under a second). M86 runs against
``reg_reset`` instead, because it needs a denied or malformed request, and
every request of ``reg_latency`` and ``reg_corners`` is either permitted or
refused.

The rows were run by ``make mutants`` on a copy whose table held only these
rows (``MUTANT_JOBS=2``), on the RTL of commit d2026f5. The compiler cache
was first filled by building the unchanged top-level testbench and the three
unit testbenches, as ``make test`` fills it. The machine had eight cores
shared with other jobs, at a load of about 14. The CPU time is that of the
build and the run together, and of the proof for M87, which was run by
``dv/mutants/equiv.sh`` on the row's copy of the sources.

.. list-table:: Regulator rows outside the regulator
   :header-rows: 1
   :widths: 8 26 12 18 24 12

   * - Row
     - Line
     - Test
     - Result
     - Caught by
     - CPU time
   * - M85
     - ``arn_range_matcher.sv`` 315 (control)
     - ``unit-range_matcher``
     - killed (build 107 s)
     - matcher checker, RATE without a refusal, cycle 85
     - 99 s
   * - M86
     - ``arn_port.sv`` 194 (control)
     - ``top-reg_reset``
     - killed (build 458 s)
     - port checker, record valid against the denials, cycle 431
     - 369 s
   * - M87
     - ``arn_regs.sv`` 95 (control)
     - ``unit-region_table``
     - proved equivalent (build 9 s, eqy 121 s)
     - eqy
     - 8 s and 87 s
   * - M88
     - ``arn_port.sv`` 205 (control)
     - ``top-reg_latency``
     - killed (build 442 s)
     - logger checker, reason code of a record, cycle 19
     - 302 s
   * - M89
     - ``arn_regs.sv`` 155 (data)
     - ``unit-region_table``
     - killed (build 80 s)
     - register file checker, regulator read strobe, cycle 55
     - 63 s
   * - M90
     - ``arn_rsp_merger.sv`` 677 (data)
     - ``unit-rsp_merger``
     - survived, no proof (build 44 s, run 2 s), then killed by the
       checker assertion added for it
     - merger checker, fault slot emitted with a regulator, cycle 27
     - 41 s
   * - M91
     - ``arn_port.sv`` 193 (data)
     - ``top-reg_latency``
     - killed (build 440 s)
     - logger checker, reason code of a record, cycle 283
     - 331 s
   * - M92
     - ``arn_range_matcher.sv`` 303 (data)
     - ``top-reg_latency``
     - killed (build 469 s)
     - matcher checker, regulator check valid, cycle 281
     - 370 s

Every killed run ended within a second. The whole ``make mutants`` run of
these rows took 1,047 s and 1,598 CPU seconds, and the compiler cache
answered 86 of 99 compilations. With the proof of M87, the rows add about
1,690 CPU seconds to ``make mutants``, and the four top-level rows take 1,372
of them, because each rebuilds the part of the top-level testbench that its
line reaches. M90 adds no proof, because it is not listed in
``dv/mutants/equivalent.tsv`` and is now killed by its test.

The eleven rows of ``arn_rate_regulator.sv`` (M65 to M78) were run once in
the same way on the same commit. The ``rate_regulator`` unit testbench killed
all of them, each build took 6 to 40 CPU seconds, the longest run was M65 with
11 CPU seconds, and the run took 152 s and 156 CPU seconds in all.

Protocol models
===============

``make model`` runs two Murphi models of the protocol between the request
tracker and the response merger with the rumur model checker. It needs the
``rumur`` package and is not part of CI. The message model describes one port
as messages between the requester, the tracker and merger, and the fabric. The
pipeline model follows the tracker and the merger cycle by cycle. The document
Protocol models beside the models in ``dv/model`` gives their sizes, every
property they check and every rule they depend on.

The pipeline model starts at the translation stage. A header reads its windows
and translation enable, takes the epoch and is counted in its translation
cycle, and reads its identity and regions in the region compare one cycle
later. An accepted COMMIT loads the windows, the enables and the epoch at the
end of its access cycle and the identities and regions at the next edge. The
model keeps the epoch of each header as the table it read, and it checks these
commit properties:

* the region compare reads identities and regions of the same table as the
  windows of its header,
* the per-epoch counters equal the headers in flight of each epoch, from the
  translation cycle until the response header leaves,
* commit-done is never set while a header of an older epoch is in flight.

The message model has no clock and decides and counts a header in one step.
The two-part load does not change it, because every request reads one table
and is counted when it reads its windows.

Neither model was changed for the bandwidth regulators. A refused request is
answered from a fault slot in the order of its key and counted under its
epoch like a denied one, and both models choose every decision freely, so
their faults stand for refusals. The document Protocol models gives the
reasons and two deliberate test bugs that check them.

Planted faults
--------------

You can check that the commit properties catch a fault by planting it in a
copy of ``arn_pipeline.m``. These were run, and each fails within a second:

.. list-table::
   :header-rows: 1

   * - Fault planted
     - Error reported
   * - Header counted at its region compare, under the epoch taken at
       translation
     - Invariant "epoch counters match requests in flight", at the end of the
       first translation cycle
   * - The same, with that invariant removed
     - Invariant "commit done only after older epochs retire". A lone read
       translated in the COMMIT access cycle of an idle port is still in the
       decision queue, ahead of its AR, when commit-done is set.
   * - Identities and regions loaded with the windows
     - Assertion "request read windows and regions of two tables", at the
       region compare of a read translated in the access cycle

What the models leave out
-------------------------

The models cover one port at the smallest sizes at which requests meet: two
sources on one stream folded onto one set with one way, two tags, one fault
slot, two lines and four epochs. Note these limits of the commit part:

* Table contents, translation, the decision and response packing are not
  modelled. A header is checked only for the table it reads.
* The priority stages (cycles 4 and 5), the unpacker and the receive buffer are
  left out. A header enters the decision queue at the end of its region
  compare.
* COMMIT is written only while exactly one header is in flight, and never in
  the cycle after an accepted COMMIT, as APB spacing requires. At cycle level
  the commit rules are therefore checked with at most one request in an older
  epoch. The message model writes COMMIT at any point.
* Commit-done is modelled for one port, not as the AND over four ports.
  PENDING is not modelled.

Results
-------

The figures below come from one ``make model`` run with rumur 2025.02.02,
pinned to one core with ``taskset -c 2`` on an 8-core machine whose other
cores were running a layout job. The verifiers start one thread per core of
the machine, so eight threads shared that core. Time is the verifier's own
wall time as rumur reports it. The whole target took 317 s of wall time and
242 s of CPU time, and generating and compiling both verifiers took about
16 s of it. The CPU time is below the wall time, so the core was shared for
part of the run. An earlier run on the same core, before two comments of the
models were reworded, took 228 s of wall time and 228 s of CPU time, with the
verifiers at 80 s and 137 s. The state and rule counts equal those of the last
run before the regulators were added, because the models did not change.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Rules fired
     - Time
   * - ``arn_order.m``
     - No error found
     - 1,433,376
     - 5,760,887
     - 109 s
   * - ``arn_pipeline.m``
     - No error found
     - 448,684
     - 1,508,412
     - 192 s

Most of the run time is the liveness check after the states have been
explored.
