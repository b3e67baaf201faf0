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
       ``ram_macro``
     - 900 s
   * - ``log_flood`` and ``intake_one_line``
     - 393 s and 420 s
     - 1,200 s and 1,260 s
   * - ``log_drain``
     - 39 s
     - 180 s
   * - The other tests of the long list in ``dv/run_tests.sh``
     - not measured one by one
     - 1,200 s
   * - Every other top-level test
     - at most 24 s (``order_full_churn``) in the 13 runs measured
     - 120 s

The other tests of the long list run shorter than ``log_flood`` in the order
that ``make test`` prints, so they take its limit. Give a new test that runs
longer than about 30 s a line of its own.

You can run one unit testbench with ``make unit-<name>`` and one top-level test
with ``make top-run TEST=<name> SEED=<seed>``. Pass ``BUILD=<folder>`` to keep
your builds apart from others.

A run named in ``dv/known_failures.txt`` (``top-<test>-<seed>`` or
``unit-<name>``) is expected to fail. Its failure is reported but does not fail
``make test``, and a listed run that passes fails the target, so that the list
is updated. Every listed run appears in the section Known issues of the
README.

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
       at their addresses, and accesses across the end of reset
   * - ``req_tracker``
     - Same-cycle allocation, R and B updates, slot parity, tag, read-line
       and fault-slot exhaustion, backpressure and random traffic
   * - ``axi_bridge``
     - Zero-load latency, throughput, atomics, AW held until the write's data
       is in the buffer, AW stalls, random traffic with slow fabric and slow
       data, and reset in mid-traffic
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
   * - ``stats``
     - The statistics counters at 6 bits, so that they wrap, with clears and
       resets in mid-run
   * - ``ram_macro``
     - The RAM wrapper on the register file models of ``dv/macros/``, in nine
       shapes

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
the longest proof. A proof that fails,
errors or stays undecided fails the target, and so does a failing simulation.
The four units that carry the requirements' invariants and the ownership of
tags are proved alone, where a trace reaches far enough, and the port proofs
check the units together at the depth they reach.

Every proof task has a wall-clock limit in the ``timeout`` option of its proof
file, and the harness simulation has 240 s for its build and run. A task that
reaches its limit is stopped and reported as TIMEOUT, with a line that names
the limit, and fails the target. So does a task without a ``timeout`` option.
Each limit is about three times the task's time in a two-job ``make formal``
on the 8-core machine while other jobs kept its load average at about 16, and
rounded up to a whole minute. In that run the proofs took 3 to 8 times as long
as in the pinned two-core run of the table below (``tracker.line`` 535 s,
``port.response`` 494 s and ``port.order`` 281 s, with limits of 1,620 s,
1,500 s and 900 s), and the harness simulation took 78 s.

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
that a tag, fault slot or read line is taken only while free and never by
both lanes in one cycle, and that every index is in exactly one place (the
free list, the output stage, an owner, or a retirement in flight), with the
free counts of each parity adding up (``arn_formal_tracker_place``, once per
resource). The ``axi_id`` proof follows one tag
that the solver picks through its response counts. All four close by
k-induction at depth 1, because the place invariants are themselves asserted
and proved. They leave out every decision field other than permit, opcode,
lines, straddle, data count, unordered and malformed, the R data and the epoch
counters, which are tied off. They prove no liveness, do not bound the R
beats of a burst (only RLAST is counted), and do not check response status or
reason.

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

The proof closes by k-induction at depth 1 with invariants on the valid flags,
carried fields and group winners of each stage, and the invariant that a
translated request stays inside the address space. It leaves out the
malformed reason (taken from the unpacker), requests past the top of the
address space as received, the region compare of headers that are denied
before the match, and ``arn_region_table`` itself, whose load timing and keep
masks are asserted in simulation by ``arn_region_table_checker``. The
invariants name internal signals of ``arn_range_matcher``, so renaming them
breaks the proof.

Every check of the matcher proof is written once, through a macro that gives
SymbiYosys an immediate assertion of one expression and simulation a
concurrent assertion, and every input rule becomes an assumption or a
concurrent assertion in the same way. ``matcher.sim`` builds the harness in
Verilator with ``ARN_FORMAL_SIM`` defined and runs it for 200,000 cycles on
random requests and tables with pages mostly in the lowest 16, a COMMIT in
one cycle of four and a reset every 40,000 cycles
(``dv/formal/arn_formal_matcher_sim.sv``). It fails on any assertion and when
some reason never occurs. In the two-core ``.ci/run`` of commit 17c5884 (RTL
with translation) it gave 199,778 decisions with every reason, 3,130 of them
permitted through a window.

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

The drop proof marks one data flit that the solver picks with a one in bit 0,
and every other flit is zero, which is all the proofs read of W data. The
harness notes the permit of the record that claims the marked flit, whether
the record is issued before or after the flit arrives. The bounded proof
numbered every flit in five bits instead, which does not hold without a
bound, because a flit held on W while 32 others are dropped shares its number
with a later flit.

The ``bursts`` proof is bounded at 10 cycles. The cover task ``reach`` shows
that a trace of 10 cycles holds four finished requests, two of them from lane
1 and one split at a page, and one dropped data flit, and that the marked flit
can reach W and can be dropped. Address, length and fields are checked on one
tag that the solver picks. None of the proofs checks the strobes, WLAST or the
line-to-beat mapping of W, or the R and B path. The invariants name internal
signals of ``arn_axi_bridge``, ``arn_bridge_wdata`` and their queues, so
renaming them breaks the proofs.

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

Port harness
------------

The port proofs (``dv/formal/port.sby``) check one ``arn_port`` at the proof
size (8 regions, 4 windows, 8 tags, 8 fault slots, 8 read lines, 2 order-list sets of 2
ways with 2 overflow entries, receive and write data buffers of 4, a decision
queue of 8), with every RAM wrapper on its flop model. The request link, the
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
headers in request order and places the number in the requester tag and in
the cache and QoS fields, which the port echoes on the response and on AR or
AW. The expected outcome is computed in the harness from the specification's
malformed-header checks, address translation and access decision, never from
the RTL. A header accepted before a COMMIT may be translated and compared under
either table, so a request counts as permitted when a table active between its
acceptance and its AR or AW permits it. The harness also keeps the translated
start pages of the tables that permit it. Its first burst must go to one of
those pages at the header's byte offset, and a second burst to the start of
the page after the first.

.. list-table:: Proofs in the two-core ``.ci/run`` of commit 17c5884 (RTL with translation)
   :header-rows: 1
   :widths: 40 8 16 7 8 8

   * - Property
     - Unit
     - Kind
     - Depth
     - Result
     - Time
   * - ``tracker.tag``: a tag is taken only while free, never by both lanes,
       and every tag is in exactly one place
     - tracker
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 6 s
   * - ``tracker.fault``: the same for fault slots
     - tracker
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 6 s
   * - ``tracker.line``: a read line is taken only while free, never twice in a
       cycle, and every line is in exactly one place
     - tracker
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 89 s
   * - ``tracker.axi_id``: an AXI ID is reused only after every response of its
       previous request has arrived and left
     - tracker
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 6 s
   * - ``matcher.decision``: every decision of both lanes follows the access
       rule, translation included, under the windows of its translation cycle
       and the regions of the same commit, and carries the translated address
     - translation stage and range matcher
     - k-induction (smtbmc, bitwuzla)
     - 1
     - pass
     - 31 s
   * - ``bridge.permit``: no AR, AW or W beat for a request not issued as
       permitted
     - bridge
     - k-induction (smtbmc, bitwuzla)
     - 5
     - pass
     - 4 s
   * - ``bridge.bursts``: each permitted request gives its bursts in decision
       order, two with one ID at a page crossing
     - bridge
     - bounded (smtbmc, bitwuzla)
     - 10
     - pass
     - 56 s
   * - ``bridge.drop``: no data flit of a denied or malformed request reaches W
     - bridge
     - k-induction (smtbmc, bitwuzla)
     - 5
     - pass
     - 5 s
   * - ``bridge.reach``: a trace of 10 cycles finishes four requests, two from
       lane 1, one split, and drops a flit, and others send or drop the marked
       flit
     - bridge
     - cover
     - 10
     - pass
     - 10 s
   * - ``merger.order``: responses of an ordered key leave in allocation order
     - merger
     - bounded (smtbmc, bitwuzla)
     - 10
     - pass
     - 43 s
   * - ``merger.once``: a slot is answered only while allocated and unanswered,
       once per allocation, a tag only after its done
     - merger
     - bounded (smtbmc, bitwuzla)
     - 10
     - pass
     - 60 s
   * - ``merger.answer``: a complete allocation with every earlier one answered
       leaves within 5 idle link cycles
     - merger
     - bounded (smtbmc, bitwuzla)
     - 15
     - pass
     - 29 s
   * - ``merger.fault``: a fault with nothing earlier on its key leaves within
       5 cycles of its allocation at zero load, with the link always ready
     - merger
     - bounded (smtbmc, bitwuzla)
     - 15
     - pass
     - 31 s
   * - ``merger.fault_idle``: a fault with nothing earlier on its key leaves
       within 5 idle link cycles at zero load
     - merger
     - bounded (smtbmc, bitwuzla)
     - 16
     - pass
     - 35 s
   * - ``merger.cover``: the depth reaches four answers on one list, appends on
       both lanes and at the tail, reuse and a fault without a list
     - merger
     - cover
     - 12
     - pass
     - 11 s
   * - ``port.deny``: a request reaches AR or AW only if it is well formed and
       a table active between its acceptance and the transfer permits it, on
       the channel of its opcode, with its first burst at a page that such a
       table translates it to and at the header's byte offset, its second at
       the start of the next page, and no more bursts than its geometry gives
     - port
     - bounded (smtbmc, bitwuzla)
     - 11
     - pass
     - 36 s
   * - ``port.response``: every response header belongs to an accepted
       request. The tracked request is answered at most once, with opcode,
       requester tag, source and stream echoed and status, reason and dcount
       as specified, and within the bound of the specification (Flow control
       and freedom from deadlock). Response flits are framed as specified and
       hold valid and header fields while stalled, and RREADY and BREADY stay
       high
     - port
     - bounded (ABC ``bmc3``)
     - 16
     - pass
     - 65 s
   * - ``port.order``: no later ordered response of the tracked request's key
       leaves before it, in an earlier cycle or in an earlier slot of the same
       header flit
     - port
     - bounded (ABC ``bmc3``)
     - 16
     - pass
     - 50 s
   * - ``port.owner``: a tag, fault slot or read line is taken only while free
       and freed only while owned, never by both lanes in one cycle, and an AXI
       ID is reused only after the response of its previous request has left
     - port
     - bounded (ABC ``bmc3``)
     - 14
     - pass
     - 35 s
   * - ``matcher.sim``: the checks and input rules of ``matcher.decision`` as
       concurrent assertions over 200,000 random cycles, with every reason
       reached
     - translation stage and range matcher
     - simulation (Verilator)
     - none
     - pass
     - 16 s

The results, depths and times are those of the formal step of ``.ci/run`` at
commit 17c5884, pinned to two cores (``taskset -c 0,1``) and run with two
jobs, where the 19 proofs and the simulation took 5 min 16 s together. That
commit holds the RTL of commit 745b807, the RTL with translation.
The deny proof moved from Yices to Bitwuzla, because Yices had not finished
step 10 after 10 minutes once the harness translated.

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
- Data flits and R data are zero. No property reads payload beyond the header
  fields, so the tools cut the data path.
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

Yosys with ``read_slang`` turns a variable that is never driven into an
independent free value at each place it is read, so an ``anyseq`` or
``anyconst`` attribute does not give one shared value. The harnesses therefore
take every free choice from top-level inputs and pick the tracked request with
a register that holds its own unset initial value.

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
  b06347b). Those units and their proofs have changed only in comments since.
- The port and matcher rows, and the lowered response bound below the table,
  were run on the RTL of commit 07dd877, which already has the translation
  stage. The range matcher (its next-page bits) and the bridge (its queue
  record types) have changed since, and these rows have not been run on the
  RTL of commit 745b807.
- The three bridge rows were run again on the RTL with translation (commit
  745b807), after the bridge and its proof took their queue record types from
  the package, and each failed at the step the table gives.

ABC reports the failing frame of a ``bmc3`` run in its log, but SymbiYosys
then stops with an error in ``yosys-witness`` while it converts the trace,
also on the release 1.0 tree, so ``make formal`` shows such a run as ERROR
and no trace is written. The steps of the ``port.response``, ``port.order``
and ``port.owner`` rows are ABC's frames, and each failing assertion is the
one behind the output number that ABC gives.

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

With the bound lowered from 12 to 11 cycles in a copy of the response
harness, the response proof fails in step 13 on the RTL of commit 07dd877, so
a lone malformed request does use all 12 cycles.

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
tests with the longest builds start first (``range_matcher`` leads), so that
the rows of one test build side by side. ``MUTANT_JOBS`` sets how many copies
run at a time (by default one per core, but at most one per 3 GB of available
memory). Each fault reports its build, run and proof times, and the summary
gives the number of compilations that the cache answered. A fault whose
copy does not build is built once more alone after the others, and its first
build log is printed, so that a machine short of memory or disk is told apart
from a fault that does not compile. A fault that fails both builds counts as
failed. The mutants are built with the flags of ``make test``, so that the
files a fault does not reach come from the compiler cache of its unit build.
Verilator would group the generated C++ files by the number of build jobs,
which differs between ``make test`` and the mutant copies on a two-core
machine, so every unit build groups them in two (``--output-groups 2``).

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

The table holds 52 rows, 28 in control logic and 24 in data paths. M51 to M62
were drawn only from the lines that address translation added or changed since
release 1.0 (``draw.py --since b06347b``), six in control logic and six in data
paths. These rows need a note:

- M03 and M40 apply the same fault to the same line of ``arn_regs.sv`` (the
  reset test of its register process), so the table holds 51 distinct faults.
  Both rows stay, because a row leaves only when it does not build or its line
  is gone.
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

The figures below come from one ``make model`` run, pinned to two cores with
``taskset -c 6,7`` on an 8-core machine that was also running a synthesis or
layout job. The verifiers still start one thread per core of the machine on
which they were generated, so eight threads shared the two cores. Run time is
the verifier alone. Generating and compiling both verifiers took about 15 s
more, and the whole target took 179 s of wall time and 243 s of CPU time.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Rules fired
     - Wall time
     - CPU time
   * - ``arn_order.m``
     - No error found
     - 1,433,376
     - 5,760,887
     - 56 s
     - 85 s
   * - ``arn_pipeline.m``
     - No error found
     - 448,684
     - 1,508,412
     - 110 s
     - 146 s

Most of the run time is the liveness check after the states have been
explored.
