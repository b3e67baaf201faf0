=========
Test plan
=========

Arnsberg-FW is verified in simulation at two levels. The hardest units have
testbenches of their own under ``dv/unit/``, and the whole block runs in the
top-level testbench under ``dv/tb/``. There a transaction-level reference model
of the interface specification predicts every response, AXI transfer, log entry
and counter, and a scoreboard compares them with what the block does. Each port
is driven by a flit source, an AXI5 memory model with random latency,
reordering, errors and backpressure, and a response sink with random
``tx_ready``, and one APB4 requester writes and reads the registers. The
top-level tests and their seeds are listed in ``dv/tb/tests.txt``.

Top-level tests
===============

Every top-level test ends with each accepted request answered and each
credit returned, and the scoreboard checks every response, AXI transfer, log
entry and counter read on the way. The table gives what each test drives and
what it checks beyond that. The tests that compare a figure with the
specification follow in `Top-level measurements`_.

The statistics model checks the RESPONSES and FABRIC_ERROR events at each port
boundary in every cycle of every top-level test. It predicts their cycle and
count from the ports alone, by the timing in section Statistics of the interface
specification. A response header flit taken on ``tx_flit`` adds its headers,
which retire two per cycle, oldest first. The R beat or B that completes a
request with an SLVERR or DECERR gives one fabric error three cycles later. A
mismatch in either direction fails the test. Decisions cannot be seen at the
ports, so their events are only checked against each other and, at idle,
against the reference model totals.

The regulator model predicts the outcome of every permitted request from the
credit pulse of its header flit, and the scoreboard compares each response
and AXI transfer with it in every test (verification guide, section Regulator
model). The same pulse gives each request's translation cycle. From then on
the scoreboard, the log model and the table checks of the translation tests
judge the request's response, AXI bursts and log record by the one table in
force in that cycle, in loaded runs as well as at zero load.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Test (seed)
     - Stimulus
     - Also fails when
   * - ``smoke`` (1)
     - Port 0 with a permissive table, 300 requests, a few of them malformed
     -
   * - ``all_ports`` (2)
     - 400 requests on every port with a permissive table
     -
   * - ``registers`` (3)
     - Reads of the control registers, writes to ID and PARAMS, 200 identity
       and region writes with random strobes, each read back, reads of
       reserved and unmapped words, five commits and a COMMIT write with bit
       0 clear
     - A read differs from the register model, or the COMMIT write without
       bit 0 raises PSLVERR
   * - ``random`` (4, 5, 6)
     - A random table of 16 overlapping regions over 64 pages, restricted
       port identities, four sources, three partitions, eight streams, 15%
       unordered, malformed headers, 4% fabric errors, response backpressure
       and three commits of a changed table at a quarter, half and three
       quarters of the traffic, 1,500 requests per port. About 5% of the
       requests take the requester tag of their source's previous request.
     - Fewer than three changed tables are committed, or no request is sent
       under the tag of an outstanding request of its source
   * - ``stress`` (21, 22)
     - Eight sources on 64 streams, 10% unordered and 10% malformed, a
       300-cycle mean fabric latency with EXOKAY and errors, responses taken
       in 40% of cycles, 2,500 requests per port, about 5% of them under the
       requester tag of their source's previous request
     - No request is sent under the tag of an outstanding request of its
       source
   * - ``overlap_equal_priority`` (6)
     - Five overlapping regions, four of them at one priority and the lowest
       index of those disabled, with reads, writes and swaps in every overlap
     - The lower index does not win among equal priorities, the disabled
       region wins, or fewer than all 156 requests are answered with the
       expected reason
   * - ``straddle_write`` (7)
     - Writes across a page boundary that one region covers, that the winner
       covers on the first page only or on the second page only, and that no
       region covers on the second page, then reads of the written windows
     - The first kind is not permitted in two bursts or the others not denied
       with STRADDLE, or a request does not cross a page
   * - ``denied_between`` (8)
     - 20 flits of a slow permitted read, a denied write or read and a
       permitted write on one ordered key
     - The three responses leave out of request order, the three headers are
       not taken in one flit, or the slow read is answered less than its
       200-cycle fabric delay after the flit
   * - ``commit_inflight`` (9)
     - 1,024 reads of port 0 held at the fabric for 3,000 cycles, a COMMIT
       that refuses reads, then 16 probe reads
     - Fewer than 1,024 reads are outstanding at the commit or one is
       answered before its access cycle, a probe is not denied with
       PERMISSION, COMMIT_DONE is read as set while an old read is out, or
       ``irq`` rises before or more than 24 cycles after the last old-table
       response header
   * - ``two_commits`` (10)
     - Two commits 60 cycles apart, each with reads held at the fabric, the
       first table denying writes and the second denying reads, then probes
     - A read of the middle epoch is decided after the second commit, a
       probe sees the wrong table, or COMMIT_DONE is set before both older
       epochs drain
   * - ``commit_sweep`` (11)
     - 48 rounds of a lone write with a COMMIT 3 cycles before to 3 cycles
       after its compare cycle, between two tables that grant opposite
       operations
     - An offset from -3 to 3 is not reached
   * - ``commit_priority_swap`` (44)
     - 64 rounds of a lone write with a COMMIT 3 cycles before to 3 cycles
       after its compare cycle, in slot 0 or 3, alternating between two
       tables that both deny it. The tables swap the priorities of a
       writable and a read-only region, and a third region covers the page
       in only one of them, so that a decision mixing the hit, grant or
       priority bits of the two tables permits the write.
     - An offset from -3 to 3 is not reached in either direction, or a write
       is not denied with PERMISSION
   * - ``aw_backpressure`` (12)
     - AWREADY held low with an ATOMIC_LOAD heading a key and 600 two-line
       reads behind it, then released
     - An AW handshake happens while AWREADY is held low, or the reads do not
       run out of read lines around the atomic's own (fewer than 1,022 or all
       1,024 held)
   * - ``fault_bypass`` (13), ``fault_bypass_same_set`` (14)
     - A read held 4,000 cycles at the fabric with 600 denied writes of its
       key behind it, then a denied write on an idle key of another set or
       of the same set
     - Fewer than 601 requests are outstanding, or the idle-key fault takes
       more than 14 cycles or leaves after the slow read
   * - ``equal_tags`` (15)
     - Two sources with the same requester tag and stream, each with a region
       of its own, and reads of the other source's region
     -
   * - ``compare_sizes`` (16)
     - AtomicCompare of every size at both halves of its window, at line and
       page ends, then every store and load operation at every size, each
       followed by a read of its line
     -
   * - ``commit_done_overlap`` (17)
     - A commit with 64 old reads out, a second commit while the first
       drains, a W1C clear of COMMIT_DONE and a commit with nothing
       outstanding
     - COMMIT_DONE is read as set, or is never read, after the reads of the
       first commit drained and while those of the second are out
   * - ``aw_waits_data`` (18)
     - A 256-byte write on port 0 whose data flits are held back while the
       other ports write
     - Port 0 presents AW before its last data flit is taken
   * - ``reset_mid`` (19)
     - Reset with traffic on every port, a flit on port 0 and an APB read of
       ID in the first cycle after it, then 300 requests per port
     - A port has nothing outstanding at the reset, the flit is not taken in
       the first cycle or not answered, or the read does not complete in the
       next cycle with the ID value
   * - ``latency`` (20)
     - At zero load, a read and a write alone in each slot, a read in slot 2
       or 3 behind denied one-line writes, and a fault in each slot with
       nothing pending
     - AR or AW is valid after more than 10 cycles, or the fault response
       after more than 14
   * - ``full_set_fault`` (23), ``full_set_permitted`` (24)
     - Eight keys of one set held by slow reads, then a ninth and tenth key
       of that set, denied or permitted, in consecutive flits and in one
       flit, with more requests on held and new keys
     - A fault of a new key takes more than 14 cycles or leaves after a held
       read, or a permitted read of a new key is answered after a held read
   * - ``list_reuse_race`` (25)
     - A fault in slot 0 and a read of its key at every later position of
       three header flits, the read held back 0 to 10 cycles in the last pass
     - The read leaves before the fault
   * - ``same_cycle_pair`` (26)
     - Two headers of one idle key decided in one cycle, the older read the
       slower one at the fabric
     - The two leave out of request order
   * - ``commit_refused`` (27)
     - A read held across three accepted commits, then a fourth COMMIT, probes
       and a later COMMIT
     - The fourth COMMIT is accepted or changes the epoch or COMMIT_DONE,
       PENDING does not follow the held read, or a probe sees the wrong table
   * - ``aw_before_w_fabric`` (28)
     - A memory model that takes W only after its AW, three-line writes one
       or four per flit, with reads between, and then slow AWREADY and WREADY
     - A write does not get three W beats or is not answered OK
   * - ``tracker_collisions`` (29)
     - Fabric responses timed so that a last R beat and a B of other tags
       arrive in one cycle while a header pair is decided, and the two B of a
       split write on consecutive cycles
     - Either collision does not happen
   * - ``throughput`` (30)
     - The throughput conditions of the interface specification on every port
       for 100,000 cycles, with a commit every 5,000 cycles
     - A port takes less than 97% of offered load
   * - ``throughput_one_stream`` (811), ``throughput_one_stream_writes`` (812)
     - The same with every request of a port on one source and ordered
       stream, the second with 64-byte writes only
     - As ``throughput``, or with writes only, a port takes 0.5 requests per
       cycle or fewer on its key
   * - ``throughput_key_space`` (813)
     - The same with source and stream drawn from all 2\ :sup:`18` keys
     - As ``throughput``
   * - ``throughput_full_flits`` (32)
     - The same with four headers in every header flit
     - As ``throughput``
   * - ``intake_one_line`` (31)
     - The same with 64-byte reads and writes, two of each per flit, and
       responses taken in every cycle, ports 2 and 3 offered a flit in every
       cycle
     - As ``throughput``, with ports 2 and 3 judged on the flits taken per
       cycle
   * - ``key_space_scale`` (819)
     - The throughput mix over all keys, four headers per flit, a fabric
       latency of 1,400 to 2,200 cycles, 30,000 cycles
     - A port has 1,000 or more requests in flight in fewer than half of the
       cycles, or never uses its overflow table
   * - ``set_conflict_isolation`` (814)
     - Twelve keys of one set each hold a slow read with a denied write and a
       fast read behind it, beside the traffic of another tenant of the port
     - The other tenant's latency or rate falls outside a margin of its run
       alone
   * - ``full_set_fault_latency`` (815)
     - Three denied requests in one flit on idle keys of a set held by 8 or
       10 slow keys
     - A fault takes more than 14 cycles or leaves after a held read
   * - ``order_set_pressure`` (816)
     - Random ordered traffic on 10 to 39 keys per port folded onto one or
       two sets, against the same keys spread over many sets
     - The folded run takes less than 97% of offered flits or falls outside a
       margin of the spread run, or fewer than two ports put more live keys
       in one set than it has ways
   * - ``order_tail_race`` (817)
     - Header pairs of one or two keys in bursts, the gap swept so that the
       last response of a list leaves in every cycle around the append of
       the next request
     - A cycle of the race window is not reached
   * - ``order_full_churn`` (818)
     - A set and the overflow table filled with slow reads, then 3,000 flits
       in phases of 40 below, at and above the bound of 40 live keys, and
       up to 1,200 more flits in phases above the bound until 20 stalls are
       seen
     - Fewer than 20 stalls or too few full-table faults, a stalled port
       takes its next request late after an entry frees, or an idle-key
       fault of the set misses its bound
   * - ``commit_latency`` (33)
     - Flits of two reads in every cycle or of four reads in every second
       cycle over two halves of the table, and a COMMIT in the middle that
       swaps the half whose reads are permitted
     - A header is checked against the old table after one on the new, a
       burst has no header on the old table, no commit splits the headers of
       one flit across the two tables, a permitted read's AR is off its
       stage-budget cycle, or the first decision under the new table comes
       more than 8 cycles after the access
   * - ``stats_traffic`` (701)
     - A random table and identities with every outcome on every port, a
       regulator that polices partition 1 on every port, counter reads during
       traffic, and an ordered SLVERR or DECERR read held behind a slow read
       of its key
     - A counter differs from the statistics model, or a port saw no event
       of a kind, REFUSED included
   * - ``stats_clear`` (702)
     - STATS_CLEAR in mid-traffic with full strobes, with PSTRB 0 and as a
       write with bit 0 clear, with reads around it
     - A counter differs from the model or is not 0 after a clear at idle,
       or a port saw no event of a kind since reset, REFUSED included
   * - ``register_map`` (703)
     - A read of every word of the map at reset and after writes to every
       unmapped word and RO register, every strobe pattern on the RW
       registers, every region word, COMMIT_DONE through W1C, PSTRB and
       ``irq``, the WO registers, a refused COMMIT, and every walked RW
       register written at a byte offset of 1 to 3 and read back at another
       offset and at the word, with ID and PARAMS read at each offset
     - A read differs from the reset table or the register model, or an
       access at a byte offset does not act on its whole word
   * - ``reset_stats`` (704)
     - Reset in mid-traffic, and counter reads back to back from the first
       cycle after it
     - A port has nothing outstanding at the reset, a counter is not 0
       after it, or a port saw no event of a kind after it, REFUSED included
   * - ``log_flood`` (601)
     - Port 0 violates on every request at a flit per cycle while ports 1 to
       3 carry the throughput mix, then all four ports flood
     - Ports 1 to 3 take less than 97% of offered load, or no cycle carries
       eight records
   * - ``log_full_timer`` (602)
     - A full log with the coalescing timer running and a record dropped in
       its last cycle, four times, the last time with a LOG_CLEAR bit 0 in
       that cycle, and one free entry and two records in the timer's last
       cycle, so that the log fills and drops in that cycle
     - TIMER and DROP do not rise together, ``irq`` stays low, the clear
       leaves an entry or the first error behind or loses the drop, LOG_COUNT
       is not 2,047 in the timer's last cycle and 2,048 after it, the drops do
       not grow by one, or TIMER is set again with no entry added
   * - ``log_first_error`` (603)
     - First errors on lane 1 behind a permitted lane 0, on two ports in one
       cycle, among eight records in one cycle and after a LOG_CLEAR during
       traffic
     - FIRST_STATUS or FIRST_ENTRY differs from the expected record, or a
       LOG_CLEAR bit 1 clears it
   * - ``log_drain`` (604)
     - Pops while violations arrive in bursts, a pop of the empty log with a
       record in flight, pops in and one cycle before a full batch, and
       clears with records in flight
     - LOG_COUNT or the drop counts differ from the log timing rules
   * - ``log_coalesce`` (605)
     - THRESHOLD, TIMER and DROP with partial strobes, thresholds of 6 and
       2,048 and above, W1C in the cycle of an event, the timer across pops,
       COAL_TIMER changes, 1 and 0, THRESHOLD meeting the timer, and a
       LOG_CLEAR bit 0 in the timer's last cycle that discards a record
       which would have set THRESHOLD
     - IRQ_STATUS or ``irq`` differs from the log model, or that clear does
       not leave TIMER set alone with an empty log and a timer that starts
       afresh at the next entry
   * - ``log_reset`` (606)
     - Reset in a flood with records in flight, reads from the first cycle
       after it, then a new flood
     - The log is empty or no request is outstanding at the reset, a logger
       register is not 0 after it, or the new flood is not captured as a first
       error
   * - ``unordered_bypass`` (46)
     - On every port, six ordered reads held 2,000 cycles at the fabric, each
       followed on its own key by a flit of four unordered requests (a
       permitted read, a read with no region, a write and an ATOMIC_LOAD on a
       read-only region) and by an ordered read with no region
     - An unordered request is not answered while the held read of its key
       is still outstanding
   * - ``repeated_rtags`` (47)
     - Port 0, one source on two streams, 48 rounds of eight requests, each
       round under one of three requester tags, each request in a line of its
       own and ordered or unordered at random: permitted reads, writes and
       ATOMIC_LOADs, denied writes and swaps, and reads with no region. The
       first permitted read of each round is held 100 to 400 cycles at the
       fabric in partition 2, under a regulator that never refuses, and every
       fourth round adds two unordered writes on one stream whose responses
       are identical. Each round also holds a read or write of partition 1,
       which a regulator at LIMIT 0 refuses, and ends with a read of the
       other regulator's OUTSTANDING.
     - Requests under one tag never overlap on one ordered key, on two
       streams or out of request order, the overlapping requests hold no
       permitted read, permitted write, denied or refused request, no
       refusal leaves ahead of an older request of its tag, or no held read
       is passed by an ungoverned response with its header fields
   * - ``repeated_rtags_twins`` (22)
     - ``repeated_rtags`` with an ungoverned unordered twin of each held read,
       at the same address and under the same tag, whose response and data
       flits are the same as the held read's, and LIMIT 2 on the held reads'
       regulator
     - As ``repeated_rtags``, or no read of OUTSTANDING drops an open case of
       the regulator model, or no decision depends on open cases
   * - ``wide_fields`` (45)
     - Regions at indices 42, 85, 99 and 127 on pages at the top of the
       40-bit page space, across the carry from BASE_LO to BASE_HI and at
       address bit 51, port identities that bar partition 200 and, on port
       3, sources below 0x800. Random traffic on every port over those pages
       and over their aliases with the upper page bits clear, with sources
       up to 0xFFF, all 64 streams and partitions up to 0xFF. Every log entry
       is then read and popped.
     - A violation record or a log entry read differs from the model, no
       request above address 2\ :sup:`44` is permitted, no entry has an
       address above 2\ :sup:`44` or a region of index 64 or above, or a
       denial reason from SOURCE to PERMISSION is never logged
   * - ``xlat_windows`` (901)
     - Translation on every port, with windows that hit and miss, a disabled
       window, a partition mismatch, overlapping windows of one partition, a
       request across two windows (with and without adjacent outputs), a
       straddle inside a window and from its last page, sizes 2\ :sup:`0`
       and 2\ :sup:`40`, base bits below the size set, windows mapping
       downward and upward, and a translated address in the top page. Sizes
       41 to 62 sit on windows 16 to 37, each alone in its partition with
       every ``in_base`` bit unlike the page it must hit, and each is reached
       by a permitted READ or WRITE and by a read that no region holds.
     - A response, AR or AW address, or log entry differs from the model, or
       a case ends with another reason than its own
   * - ``xlat_commit`` (902)
     - Windows, identities, enables and regions rewritten and committed under
       random traffic, COMMIT in each cycle around a lone read's translation
       cycle, commits that turn translation on and off, and commit latency
     - A request is decided or addressed by neither table, COMMIT_DONE rises
       before the response of the lone read, the new table governs later
       than 8 cycles after the COMMIT access, or no header reaches its
       translation cycle in the first cycle after a COMMIT that turns
       translation on or off
   * - ``xlat_latency`` (903)
     - At zero load with translation on, a lone permitted request in every
       slot, a read in slot 2 or 3 behind TRANSLATE-denied writes, and faults
       including TRANSLATE
     - AR or AW later than cycle 9 (slots 0 and 1) or 10 (slots 2 and 3), or
       a fault's response later than cycle 12 or 13 and the 14-cycle target
   * - ``xlat_throughput`` (904)
     - The throughput mix over 100,000 cycles on every port with translation
       on, random windows, 20% violating including TRANSLATE misses, and a
       commit every 5,000 cycles that moves windows
     - A port below 97% of offered load
   * - ``xlat_flood`` (905)
     - The violation flood with TRANSLATE misses on the flooding port. Once
       the log is half full, a COMMIT moves every window, which changes the
       translated page of the SOURCE denials on ports 1 to 3.
     - Another port below 97%, an entry lost before the log fills, a popped
       entry that differs in any field from every entry the tables the
       request may have read give, no popped entry that only the table
       before that COMMIT gives or none that only the table after it gives,
       a drop counter (DROP_COUNT_TRANSLATE included) that differs from the
       model or is not zero after LOG_CLEAR bit 1, or a statistics counter
       that differs from the model at idle (TRANSLATE counted as DENIED)
   * - ``xlat_log`` (906)
     - Log entries with translation fields, an entry read after a commit that
       moved its window, a TRANSLATE entry, FIRST_ENTRY4 and 5, and read-back
       of windows and translation enables, unmapped window addresses included
     - A field, word or register read differs from the model
   * - ``xlat_reset`` (907)
     - Port 0 floods with TRANSLATE misses until the log is full and at
       least 100 of them are dropped. Reset follows in mid-traffic with
       translation on, with an APB access and a flit in the first cycle after
       reset, then a commit with translation on every port and traffic on
       every port.
     - DROP_COUNT_TRANSLATE differs from the log model or reads zero just
       before the reset, a request after reset is translated or denied with
       TRANSLATE instead of NO_MATCH, a register or drop counter is not at its
       reset value, or after the new commit a port has no request permitted at
       its translated address or none denied with TRANSLATE
   * - ``xlat_stage_timing`` (908)
     - At zero load on every port, first with translation off and then on
       through one window of 64 pages: a lone read and a lone write in every
       slot, a flit of four reads and writes, and faults (a page without a
       window, NO_MATCH and PERMISSION) alone in every slot and as third or
       fourth header behind reads
     - AR or AW is not valid exactly at cycle 9 (first pair) or 10 (second
       pair) at the translated address, a fault's response is later than
       cycle 12 or 13, or a fault takes a different number of cycles with
       translation on than with it off. Both figures of that last comparison
       come from the block, so it can fail the test but adds no passed check.
   * - ``xlat_commit_edge`` (909)
     - On port 0, COMMIT in each cycle from 3 before to 3 after the
       translation cycle of a lone read and of a third header, each commit
       switching between two tables that decide the read differently: the
       translation enable turned on and off, a moved window together with a
       partition mask that bars the read, and a window enabled together with
       a moved region
     - The response, AR address or log entry of the read is not that of the
       table its translation cycle reads, or COMMIT_DONE is read as set
       before the last response under the old table or later than the
       specification allows
   * - ``xlat_corners`` (910)
     - Translation on ports 0 and 2 and off on ports 1 and 3. Each port
       first sends, one at a time, straddles from the last page of a window
       that lies inside a larger one, requests on a page that a lower window
       of another partition holds, a straddle whose translated second page
       alone lies in a higher-priority region, and translated atomics
       (ATOMIC_STORE, an ATOMIC_COMPARE at the upper half and a denied
       ATOMIC_LOAD). The ports without translation send the same addresses.
       Random traffic of 200 requests a port with straddles and sources
       outside the identity follows, and every log entry is then popped.
     - A response, AR or AW address (both bursts of a split included) or log
       entry differs from the case table or from the model, a port without
       translation has a write permitted on the read-only received pages, a
       translating port has a PERMISSION denial, or the window fields of an
       entry are set on a port without translation or never set on one with
       it
   * - ``xlat_ports`` (910)
     - Every port has its own source range, port 3 bars partition 1, and four
       windows cover part of the traffic pages. Two phases of 150 requests a
       port run with the translation enables 1100 and then 1010 on ports 0
       to 3. The test also runs on the gate-level netlist
       (``make gate-smoke``).
     - The answer of a request at the ports (status, reason and the page of
       its first AR or AW) differs from the model under its own port's
       identity and enable. The test names any other port whose identity or
       enable would give the answer seen. It also fails, without counting a
       passed check, when a port shows none of an outcome its enables allow,
       or when no answer that matches the model would have changed had its
       port read the enable or identity of another port.
   * - ``write_behind_data`` (43)
     - At zero load, a permitted one-line write in slot 3 behind three denied
       writes of one to three lines (three lines each in the first of 12
       rounds), every data flit back to back
     - The write's data flit is not behind the others, AWVALID is not after
       its last data flit, or more than its one AW and W beat reach AXI. The
       cycles from the flit to AWVALID are printed and not judged against
       the zero-load bound that the interface specification gives for this
       case.
   * - ``reg_corners`` (920)
     - Port 0 with one region per partition. Two three-line reads on one
       regulator with the level for one, lane A refused for its level beside
       an accepted lane B, a pair that takes both counts of LIMIT 2 before a
       third header, and a pair at LIMIT 1 whose lane B is refused for the
       count that lane A took. LIMIT 0 on each of the six opcodes, RATE 0,
       and BURST writes below 3, also through strobes. ENABLE set and
       cleared, PARTITION moved to and from the request's partition, RATE,
       BURST and LIMIT, each written 3 cycles before to 5 cycles after a
       request's lookup cycle (BURST below the level of a pair of three-line
       reads). A PARTITION move with a request outstanding, a disable and
       enable with two requests outstanding at LIMIT 2, two regulators on one
       partition, a refusal between two permitted reads of one ordered key
       behind a slow read, and 2,400 refusals of one ordered key at two per
       cycle behind a 4,000-cycle read, with a request of another tenant
       behind them. STATS_CLEAR at the end.
     - A response differs from the outcome that the test works out from the
       rule of its case, a write offset from -3 to 5 is not reached, a
       regulator write is refused or accepted against its rule, a read-back
       differs from the case's figure, fewer than 2,048 or more than 2,064
       refusals are decided at the peak of the overload, the link takes a
       flit less than 1,000 cycles before the slow read is answered, or
       REFUSALS is not 0 after STATS_CLEAR
   * - ``reg_reset`` (922)
     - Every port with a regulator for partition 1 (a quarter beat per
       cycle, BURST 12, LIMIT 24) and one for partition 2 (half a beat per
       cycle, BURST 6), random traffic on partitions 0 to 2 and a 200-cycle
       mean fabric latency. Reset once every port has a partly drained
       level, requests outstanding on both regulators and a refusal counted,
       with a header flit and a read of REGULATOR_BURST set up for the first
       cycle after it, then 200 requests a port with a regulator.
     - A port's regulators are not busy at the reset, the read does not
       complete in the second cycle with 3, the header is not taken in the
       first cycle or not answered with NO_MATCH, or a regulator register of
       any port differs from its reset value after the reset
   * - ``reg_commit`` (923)
     - Four reads held 300 to 450 cycles at the fabric on four keys, each
       with six refused reads and writes of its key behind it, and a COMMIT
       of the same table once every refusal is decided. IRQ_STATUS is polled
       until the last refusal is answered.
     - A refusal is not decided under the old table or is answered before
       the COMMIT, COMMIT_DONE is read as set while a refusal is out, or it
       is clear 24 cycles after the last old-table response
   * - ``reg_registers`` (924)
     - PARAMS, every regulator word of every port at reset, CONTROL, RATE,
       BURST and LIMIT of every regulator through all sixteen strobe
       patterns, writes to LEVEL, OUTSTANDING, REFUSALS and the reserved
       word, reads of the words after port 3, a write and read at byte
       offsets, BURST 0 to 3 on every port, and LEVEL after an enable, a
       BURST write and a disable
     - PARAMS is not 0xF4040080, a read differs from the reset value or the
       merged write, PSLVERR does not follow the BURST rule, a write to an RO
       word changes it, or LEVEL is not BURST after the enable or the new
       BURST after the clamp
   * - ``reg_ports`` (925)
     - One region for each of partitions 0 to 4, and regulators 0 and 1 of
       every port set to their own partitions, rates, bursts and limits, so
       that no two ports govern the same pair of partitions. Two phases of
       200 random requests a port on partitions 0 to 4, with a fabric latency
       of 40 cycles on average and every regulator changed between the
       phases. Every word of regulators 0 and 1 of every port is read after
       the settings, in sweeps 40 cycles apart while the traffic runs and at
       idle. The test also runs on the gate-level netlist
       (``make gate-smoke``).
     - A response, a regulator read or a write's PSLVERR differs from the
       regulator model, REFUSALS of a regulator or REFUSED of a port differs
       from the refusals answered, or a statistics counter differs from the
       model at idle. It also fails, without counting a passed check, when a
       regulator did not both accept and refuse, when the replay of a port's
       requests under the settings written to another port refuses no
       different request, or when no read of a port's settings or of its
       LEVEL, OUTSTANDING and REFUSALS differs from the same word of another
       port

Top-level measurements
======================

The top-level tests below measure a figure that the interface specification
gives. Like every other test, they check each response against the reference
model, and they also compare their figure with the specification's number.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Test (seed)
     - Stimulus
     - Fails when
   * - ``wdb_full_faults`` (36)
     - Port 0 with WREADY low from the start. Nine header flits of four
       permitted two-line writes on one key put 72 data flits on the link,
       more than the 64-entry write data buffer holds. Denied reads and
       writes, malformed headers of every kind and permitted reads on idle
       keys follow, with one denied read on the writes' key, until the
       receive buffer is full and the link has no credit. WREADY stays low
       for 400 more cycles and is then high in every cycle.
     - A flit is taken, a W beat passes or a request is answered while WREADY
       is low. A response of a header behind the full buffer is valid before
       the first W beat. A fault or poison on an idle key is valid later than
       its stage budget (12 cycles, 13 for the third and fourth header),
       counted from the latest cycle in which the intake rules let its header
       flit leave the head of the receive buffer, plus the cycles in which
       other response flits leave. A flit is not taken after the release, or
       a request stays unanswered for 20,000 cycles.
   * - ``ar_stall_faults`` (48)
     - Port 0 with ARREADY low and every other channel ready. Single header
       flits offered back to back carry 128 permitted 64-byte reads on 24
       ordered keys of partition 1. Eight faults on idle keys follow the
       first 24 reads (a denied write with its data flit, a denied read, reads
       of length 0, a reserved opcode, a read with a data flit and a read of
       300 bytes), and one more follows every eighth read after that.
       ARREADY rises once every flit is taken and every fault answered, or
       after 1,000 cycles.
     - An AR handshake happens, or ARVALID is low, before the release. A flit
       is not taken, or the link has a flit to send and no credit, while
       ARREADY is low. A fault is not answered while ARREADY is low, or its
       response header is valid after more than 12 cycles with ``tx_valid``
       low. The count starts at the handshake of the header flit, or at its
       credit pulse less 2 cycles when that is later, or at the handshake of
       the data flit. A read is not answered OK after the release.
   * - ``aw_stall_faults`` (49)
     - The same with AWREADY low and 128 permitted one-line writes, each
       followed by its data flit. WREADY stays high.
     - As in ``ar_stall_faults`` for AW, and also when fewer than 128 W beats
       pass while AWREADY is low, within 16 cycles after the last flit is
       taken.
   * - ``second_pair_fault_latency`` (35)
     - Single header flits on an idle port. Slots 0 and 1 hold two permitted
       or two denied headers on two keys, and slot 2, slot 3 or both hold a
       fault (a denied write or a malformed header) on an idle key, beside a
       permitted read or an empty slot.
     - A fault in slot 2 or 3 is valid more than 13 cycles after its flit, or
       a denied header in slot 0 or 1 more than 12 cycles after it.
   * - ``second_pair_fault_chain`` (37)
     - The same, with both headers of slots 0 and 1 on one key.
     - A fault in slot 2 or 3 is valid more than 13 cycles after its flit, or
       the denied header in slot 0 more than 12 cycles after it.
   * - ``wdb_full_toggle_pattern`` (39), ``wdb_full_toggle_random`` (40)
     - Port 0 with WREADY low until the link is held off. Nine header flits of
       four permitted two-line writes on one key overfill the write data
       buffer. Behind them wait denied reads and writes, malformed headers,
       permitted reads, one denied read on the writes' key, and 150 header
       flits that each carry one permitted two-line write and up to three of
       the others, all on idle keys. WREADY then toggles, high in 5 cycles of
       a fixed 12-cycle pattern or at random in 35% of cycles, until every
       flit is taken.
     - A flit is taken, a W beat passes or a request is answered while WREADY
       is still low, or a response of a header behind the full buffer is valid
       before the first W beat. A fault or poison on an idle key is valid later
       than the bound of ``wdb_full_faults``, counted from the W beats as they
       were taken. Fewer than 40 W beats are taken while the link is held off,
       or the W beats do not match the permitted lines. Faults whose header
       flit follows the last W beat are not judged, and the test prints how
       many.
   * - ``commit_most_tags`` (38)
     - Port 0 holds 1,008 reads with a fabric latency of at least 3,000
       cycles. A train of 40 single-header flits alternates reads and
       one-line writes, and a COMMIT that swaps read and write permission
       falls into it.
     - Fewer than 1,000 or more than 1,023 requests are in flight at the
       commit. A probe accepted in or after the access cycle, or after a probe
       that saw the new table, sees the old one. The first probe under the new
       table is decided more than 8 cycles after the access cycle.
       TABLE_STATUS.PENDING is clear while old reads are out, or set after
       they drained. COMMIT_DONE is read as set while an old read is out, or
       ``irq`` rises before or more than 24 cycles after the last old-table
       response header.
   * - ``commit_twins`` (41)
     - Sixteen header flits, each with a two-line read and a one-line write
       and followed by the write's data flit, so a header flit is taken every
       second cycle. Every read is identical to the others and so is every
       write (same key, address, length, cache and QoS, other requester tag
       and data), and
       a twin's fault is valid only after the next twin's AR or AW. A COMMIT
       falls into the train. It first denies what the old table permitted and
       then, in a second train, permits what the old table denied. A read of
       the written lines follows.
     - A twin sees the old table after one that saw the new table, or the read
       and write of one flit see different tables. The COMMIT does not split
       the train, the AR, AW and W counts differ from the permitted twins, or
       no AXI ID had to move between twins while a twin was judged without
       the table of its credit pulse. Every response and W beat is checked
       against the twin that owns it.
   * - ``reset_first_cycle`` (42)
     - A reset while idle, then a reset with traffic on every port, AXI
       transactions open and a COMMIT draining. In the first cycle after each
       reset, every port is offered a header flit (a read, a one-line write
       with its data flit, an atomic and a malformed read) and the APB
       requester sets up a write (IRQ_ENABLE, then a shadow region register).
     - A port takes its flit later than the first cycle, the APB write does
       not complete in the second cycle or does not read back, a header is
       not answered with NO_MATCH or DCOUNT, TABLE_STATUS is not 0, or
       LOG_COUNT is not 4. Before the second reset, a port has nothing
       outstanding or no AXI transaction open, or PENDING is clear.
   * - ``intake_random_mix`` (34)
     - Every port is offered a flit in every cycle for 20,000 cycles. Each
       header flit holds four 64-byte headers, each a read or a write at
       random. Responses are taken in every cycle, and the other throughput
       conditions apply (AXI ready at 0.8, 400-cycle mean latency, one source
       in five violating, a commit every 5,000 cycles).
     - Fewer than 0.975 flits per cycle leave the receive buffer, counted by
       credit returns (0.98 at the two decimals the specification gives), or
       the header flits drawn do not give 0.98 by the specification's cycle
       count.
   * - ``reg_latency`` (921)
     - Port 0 at zero load with partition 1 refused (LIMIT 0) and partition 2
       accepted by a regulator of its own. In each slot a lone refused read
       or write and a lone accepted read and write, and in slots 2 and 3 a
       refusal behind accepted reads of other keys and an accepted read
       behind refusals.
     - A lone refusal is valid later than cycle 12, a refusal as third or
       fourth header later than cycle 13, a lone accepted read has ARVALID
       later than cycle 9, or any accepted AR or AW is later than cycle 10
   * - ``reg_conformance`` (931)
     - Every port carries permitted traffic of four partitions for 100,000
       cycles, each under its own regulator (rates of 0.01 to 0.07 beats per
       cycle and bursts of 3 to 400 beats, combined differently on each
       port). The mix is reads, writes and atomics of 1 to 256 bytes at 0.81
       flits per cycle with the AXI model of the throughput target.
     - In some window of *T* cycles a regulator accepts more than RATE x *T* /
       2\ :sup:`16` + BURST beats. A tenant is offered less than twice RATE x
       *T*, or is never refused, or is accepted less than half of RATE x *T*.
   * - ``reg_no_overpolicing`` (932)
     - The throughput conditions on every port for 100,000 cycles, all
       traffic in one partition under a regulator with a burst of 6 beats
       and a rate of 0.08 to 0.2 beats per cycle
     - The beats accepted with a decision cycle in the run are fewer than
       97% of RATE x *T* / 2\ :sup:`16`, or fewer than three times RATE x *T*
       are offered.
   * - ``reg_isolation`` (933)
     - Port 0 carries partitions 1 (under a loose regulator) and 2 (not
       regulated) on the throughput mix, and partition 3 floods it with
       one-line reads over eight ordered streams. Half the header flits hold
       four of these reads, and the others one request of the other tenants
       and three of these reads. After 50,000 cycles partition 3
       switches to three-line reads, its RATE rises from 0.1 to 0.6 beats
       per cycle and its LIMIT drops from 1,024 to 32.
       Responses are taken in every cycle, the rest is the AXI model of the
       throughput target with a commit every 5,000 cycles.
     - Partition 1 or 2 keeps less than 97% of its offered load (the link's
       share of the flits it wanted to send times the share of requests not
       refused), or a denial of theirs with nothing earlier pending on its
       stream is valid more than 14 cycles after its flit. Partition 3 is
       offered fewer than 1.2 or more than 1.5 requests per cycle in a phase,
       is never refused in a phase, exceeds the window bound of
       ``reg_conformance`` under either rate (the phases split at the first
       decision cycle under the new rate), or has more than 32 accepted
       requests unanswered 2,000 cycles into the second phase.
   * - ``reg_isolation_handshake`` (935)
     - As ``reg_isolation``
     - As ``reg_isolation``, or one of the same denials takes more than 14
       cycles from the handshake of its header flit to that of its response
       header flit, every cycle counted
   * - ``reg_throughput`` (934)
     - The throughput conditions on every port for 100,000 cycles, the
       traffic spread over four partitions, each under a regulator at the
       largest rate (2\ :sup:`17` - 1), a burst of 64 and a limit of 2,047
     - As ``throughput``, or a request is refused

The fault count of ``ar_stall_faults`` and ``aw_stall_faults`` counts the
cycles that the progress bound of the interface specification counts (section
Flow control and freedom from deadlock). That bound starts only once a request
is the oldest one outstanding on its port, which these faults never are while
the address channel is held low, so the tests start the count at the fault's
own header flit instead. They rely on the rule of the same section that a
fault waits for a fabric response that its own key does not require only when
a tag, read line, fault slot or order-list entry has run out. The 128
permitted requests on 24 keys are far from every one of these limits.

The regulator tests take their figures from the link alone, through a monitor
that frames the request and response flits of each port. A request is
accepted when its response has status OK or FABRIC_ERROR and refused when it
is FAULT with reason RATE. Its decision cycle is counted from the credit pulse
that returns its header flit, as section Decision cycle of the interface
specification gives it, and its cost is the lines it touches (1 for an
atomic). The window bound is checked over all windows at once: with *G*\
(*k*) = 2\ :sup:`16` times the beats decided before cycle *k* less RATE x *k*,
the worst window ending at cycle *j* is *G*\ (*j* + 1) less the lowest *G*
before it, so one pass over the decision cycles finds the worst window of
the run. The fault latency of ``reg_isolation`` is counted from the credit
pulse plus the 2 cycles that the pulse lags the handshake at zero load, and
the cycles in which other response flits leave are not counted, as section
Latency and throughput of the interface specification gives it for the
isolation target. ``reg_isolation_handshake`` counts it from the header
flit's handshake with every cycle included, as that section defines latency
at zero load.

Coverage
========

``make test`` builds every simulator with Verilator line and user coverage
(``--coverage-line --coverage-user``), and each unit testbench and top-level
run writes its own data file, ``build/coverage/<run>.dat``. ``make coverage``
then merges them and checks the figures below. Data from unit and top-level
runs count alike. You can build with ``COVERAGE=0`` to leave coverage out, and
``make coverage`` then fails, because the runs leave no data. A top-level test
draws the same stimulus on the same seed in both builds, and so does a unit
testbench as far as ``make draws`` can tell (see the known issues in the
README), so you can repeat a failing run without coverage.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Measure
     - Target
     - Counted from
   * - Lines of the shipped RTL
     - 90%
     - ``DA`` records of ``coverage.info``
   * - Branches of the shipped RTL
     - 90%
     - ``if``, ``elsif``, ``else``, ``case``, ``cond_then`` and ``cond_else``
       counters of the merged data
   * - Cover points
     - every bin
     - Covergroups of ``dv/tb/arn_tb_coverage.svh``

The shipped RTL is every file in ``rtl/`` apart from the bound checker modules
(``rtl/*_checker.sv``) and the interfaces (``rtl/*_if.sv``). Any other line
left out is listed, with its reason, in ``dv/coverage/exclusions.txt``, and so
is a cover point bin that no test can reach. An excluded line or bin that is
hit fails the check, so the list cannot go stale. A run without a data file
also fails it, unless the run is a known failure, which stops before it writes
its data. ``build/coverage/summary.txt`` lists every missed line, branch and
bin, and ``build/coverage/annotated/`` holds the sources with their counts.

Cover points
============

The cover points are covergroups sampled by the testbench monitors: the
scoreboard once it has checked a response, the flit source and the response
sink for header flits, the AXI memory model for handshakes, the APB requester
for register accesses, the log model for log events, and the environment at
reset. Verilator 5.052 returns 0 from ``get_coverage()`` and ignores
``binsof``, so every bin is read from the merged data, and each cross holds
only combinations that the specification allows.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Covergroup
     - Bins
     - Tests that hit its bins
   * - ``cg_outcome``
     - Each of the four slots of a header flit by each response outcome: OK,
       FABRIC_ERROR with SLVERR and DECERR, FAULT with each malformed reason,
       POISON and FAULT with each denial reason other than TRANSLATE, and
       FAULT with RATE (72 bins)
     - ``random`` (seed 4), ``reg_corners`` (seed 920) for RATE
   * - ``cg_opcode``
     - READ, WRITE and the four atomic opcodes, each permitted, denied,
       malformed and refused
     - ``random`` (seed 4), ``reg_corners`` (seed 920) for refused
   * - ``cg_reserved``
     - Each reserved opcode 7 to 15, answered as malformed
     - ``log_coalesce`` (seed 605)
   * - ``cg_amo``
     - ATOMIC_STORE and ATOMIC_LOAD, permitted, with each of the eight ``amo``
       operations
     - ``all_ports`` (seed 2)
   * - ``cg_request_flit``
     - Request header flits with one, two, three and four headers
     - ``all_ports`` (seed 2)
   * - ``cg_response_flit``
     - Response header flits with one, two, three and four headers
     - ``all_ports`` (seed 2)
   * - ``cg_straddle``
     - Page-straddling READ and WRITE, each permitted and denied
     - ``key_space_scale`` (seed 819)
   * - ``cg_commit``
     - Accepted COMMIT with requests in flight, by the new epoch (0 to 3), and
       by the busiest port's requests in flight (1 to 999, 1,000 to 1,023,
       every tag)
     - ``commit_latency`` (seed 33), ``commit_inflight`` (seed 9),
       ``commit_most_tags`` (seed 38)
   * - ``cg_commit_refused``
     - COMMIT refused
     - ``commit_refused`` (seed 27)
   * - ``cg_order``
     - A key that becomes live takes a way of its set, an overflow entry, or
       finds the table full
     - ``key_space_scale`` (seed 819)
   * - ``cg_log``
     - Log full, a record dropped, and a drop in the cycle that the coalescing
       timer expires
     - ``log_full_timer`` (seed 602)
   * - ``cg_irq``
     - THRESHOLD, TIMER, DROP and COMMIT_DONE each read as set from IRQ_STATUS
       while enabled, with ``irq`` high
     - ``log_coalesce`` (seed 605), ``commit_inflight`` (seed 9)
   * - ``cg_axi_resp``
     - OKAY, EXOKAY, SLVERR and DECERR on R and on B
     - ``stress`` (seed 21)
   * - ``cg_stall``
     - AR, AW, W and ``tx_flit`` valid while not ready, and a due R beat or B
       response held back by the memory model
     - ``key_space_scale`` (seed 819)
   * - ``cg_regulator``
     - As the regulator model sees them: a pair accepted by one regulator,
       lane A refused with lane B accepted, lane B refused for what lane A
       took, refusals for the level, for the count, at LIMIT 0 and at RATE
       0, a lookup with two regulators on the partition, a decision against
       a regulator disabled or moved after its lookup, a CONTROL write in a
       lookup cycle and a RATE, BURST or LIMIT write in a decision cycle, an
       enable that fills the level, a BURST write that lowers the level (also
       in the cycle of an accepted pair), a refused BURST and a refused
       PARTITION write, a retirement on a disabled regulator, and STATS_CLEAR
       with refusals counted
     - ``reg_corners`` (seed 920)
   * - ``cg_reset``
     - Reset while idle and while traffic is in flight
     - ``log_reset`` (seed 606)
   * - ``cg_reason``
     - Every reason code of a checked response, TRANSLATE (12) and RATE (13)
       included
     - ``random`` (seed 4), ``xlat_commit`` (seed 902), ``reg_corners`` (seed
       920)
   * - ``cg_window``
     - The translating window's index (0, 1 to 62, 63), its size (one page,
       2 to 2\ :sup:`39` pages, the whole space) and whether other windows
       hit the same request
     - ``xlat_commit`` (seed 902), ``xlat_windows`` (seed 901)
   * - ``cg_translation``
     - TRANSLATE on a straddle across two windows, and a COMMIT in a
       request's translation cycle
     - ``xlat_commit`` (seed 902)

The last column names runs that together hit every bin that was hit, picked
one at a time by the most bins still open, as ``make coverage`` found them.
``build/coverage/summary.txt`` gives the same list after every run.

``commit_inflight`` commits with all 1,024 tags of a port in use (bin
``every_tag``), and ``commit_most_tags`` commits with 1,000 to 1,023 requests
in flight (bin ``most_tags``).

The R and B channels cannot be backpressured, because the block holds RREADY
and BREADY high. Their stall bins count a due response that the memory model
held back. The order-list bins come from the testbench's own allocation of
ways and overflow entries, made by the rules of the specification as each
ordered key becomes live and freed when its last response leaves.

Rate regulator testbench
========================

The ``rate_regulator`` unit testbench drives one port's regulators, at 16
regulators and at 2, from plain classes: a driver, a monitor, a cycle model, a
scoreboard and a random stimulus source. The model holds every register of
every regulator and advances by the update rule of the interface
specification at each clock edge, with register writes applied on top of that
cycle's update. The scoreboard compares these in every cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Compared when
   * - ``lookup_result``
     - Every cycle on both lanes. The index is compared only when valid is
       set.
   * - ``check_accept``
     - On each lane whose ``check_valid`` is set
   * - ``cfg.rdata``
     - In the cycle after each read strobe, against the word held in the
       strobe cycle. A LEVEL word must also be at most BURST.
   * - ``cfg.error``
     - In every write cycle

The stimulus is legal for a port. A retire names a request that its
regulator accepted in an earlier cycle and that has not retired, and a check is
dropped when its acceptance would put more than 1,024 requests (the port's
tags) outstanding. Checks may name any regulator, enabled or not. Lanes
without a valid flag carry random values.

Directed cases run first at each size, each from a reset, and compare the
block with values worked out by hand as well as with the model:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus and expected result
   * - Reset values
     - Every word of every regulator index, with 0 for indices at or above
       ``NumRegulators``. Then the highest regulator enabled on the reset
       RATE and BURST reads LEVEL 3 and, after a check of cost 1, LEVEL 2.
   * - Level for one of two
     - Costs 3 and 2 at LEVEL 4, so lane A is accepted and lane B refused.
       Then costs 2 and 2 at LEVEL 4, both accepted.
   * - Lane A refused, lane B accepted
     - Costs 3 and 2 at LEVEL 2. Lane B refused by OUTSTANDING + 1 at LIMIT 3,
       and lane B on another regulator checked on its own.
   * - LIMIT 0
     - Eight checks, every one refused and counted in REFUSALS, then one pair
       at LIMIT 1
   * - RATE 0 and RATE 1
     - No refill at RATE 0, and exactly one step of 2\ :sup:`-16` per cycle
       at RATE 1
   * - BURST below LEVEL
     - BURST 5 written in the cycle of an accepted pair at LEVEL 100, then 60
       reads of LEVEL beside random traffic, each at most 5 beats
   * - BURST under pairs of three-line requests
     - Costs 3 and 3 accepted beside a write of BURST 2 at LEVEL 64 (refused,
       LEVEL 58) and of BURST 3 at LEVEL 58 (LEVEL 3), at LEVEL 6 with RATE
       1.5 beats (LEVEL 1.5) and at the largest LEVEL (LEVEL 3). BURST
       lowered beside lane A alone and beside lane B alone on the written
       regulator, with the other lane on another regulator. BURST raised
       beside a pair at LEVEL 3. LEVEL of every regulator read afterwards,
       each at most BURST.
   * - BURST below 3
     - Writes of 2, 0 and of a field of 1 under other bits, and a strobed
       byte that merges to 2, each refused with no change
   * - PARTITION with requests outstanding
     - Refused with 2 and 1 outstanding and beside the last retire, accepted
       with none. Writes of ENABLE alone are not refused.
   * - Disable and enable
     - Checks and retires while disabled, refill while disabled, and LEVEL set
       to BURST by the enable, with OUTSTANDING exact throughout
   * - Retires after a disable
     - A disable at LIMIT beside a retire and a refused check, two retires
       while disabled, an enable beside the last retire, then disable, enable
       and disable again with retires between, OUTSTANDING read after each
       step and a PARTITION move once none is outstanding
   * - Two in, two out
     - A pair accepted beside two retires of the same regulator
   * - Shared partition
     - Three regulators (two at size 2) on one partition, the lowest enabled
       one found. Then two regulators on one partition, each charged and
       counted for the requests that name it: a pair on the higher one, lane A
       on the lower and lane B still on the higher, retires of both in one
       cycle, the lower disabled beside a retire and checked after its
       disable, and a PARTITION move refused on the higher with requests
       outstanding
   * - Settings around lookups and checks
     - ENABLE cleared and set with lookups in the setup and access cycles
       of the write, which see the old value, and in the next cycle, which
       sees the new one. PARTITION moved beside lookups of the old and the
       new partition. RATE written beside a check refills at the old rate at
       the end of the access cycle, so costs 2 at LEVEL 1 are refused in the
       setup cycle, the access cycle and the next, and accepted in the one
       after. BURST 3 written beside costs 3 and 3 at LEVEL 8 (both
       accepted) and in the cycle before them (lane A only). LIMIT written
       beside a pair that the old LIMIT accepts, and in the cycle before a
       pair that the new LIMIT splits.
   * - REFUSALS clear
     - Refusals two cycles and one cycle before a clear and in its cycle,
       clears in consecutive cycles and a read set up in the clear cycle
   * - Largest settings
     - RATE 2\ :sup:`17` - 1 and BURST 2\ :sup:`14` - 1, with LEVEL read
       along a refill from 3 beats to the top
   * - LIMIT above 1,024
     - LIMIT 1,025, 1,030 and 2,047, with all 1,024 tags accepted on one
       regulator, then LIMIT 1,024 binding on lane B at the last tag
   * - Other words
     - Writes to LEVEL, OUTSTANDING, REFUSALS and the reserved word ignored
       without PSLVERR, strobed writes of RATE, LIMIT and CONTROL, and
       writes to indices at or above ``NumRegulators``

The random run follows in phases of 2,000 cycles. They are mixed traffic,
scarce settings (low RATE, BURST 3 to 6 and LIMIT 0 to 4), frequent register
writes, and a fill of one regulator at the largest RATE and BURST with a
LIMIT above 1,024 until it holds 1,023 requests or more. One reset is placed in mid-run.
Half of the random BURST writes carry a pair on the written regulator.

Rate regulator cover points
---------------------------

The testbench counts each case below in the random run on its own and fails
when a case is reached fewer than 20 times at 16 regulators or 5 times at 2.
The same cases are sampled into covergroup ``cg_regulator_case``, and
``cg_regulator_check`` crosses the lane, the cost and the result of every
valid check. Both are written to ``unit-rate_regulator.dat``. Note that
``make coverage`` checks only the covergroups of ``dv/tb/arn_tb_coverage.svh``
against its target, so you must read these bins from that file or from the
counts that the testbench prints.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Bin of ``cg_regulator_case``
     - Reached when
   * - ``pair_one_level``
     - Both lanes check one regulator, lane A is accepted and lane B is
       refused while OUTSTANDING + 1 is below LIMIT
   * - ``a_refused_b_accepted``
     - Both lanes check one regulator, lane A is refused and lane B accepted
   * - ``limit_zero``
     - A check meets LIMIT 0
   * - ``rate_zero``
     - A check is accepted at RATE 0
   * - ``burst_below_level``
     - A BURST write clamps LEVEL in a cycle in which its regulator accepts
       a pair
   * - ``burst_refused``
     - A BURST write is refused
   * - ``partition_refused``
     - A CONTROL write is refused
   * - ``partition_moved``
     - A regulator that refused a PARTITION write accepts one
   * - ``disable_outstanding``
     - ENABLE is cleared with requests outstanding
   * - ``enable_outstanding``
     - ENABLE is set with requests outstanding
   * - ``two_in_two_out``
     - One regulator accepts two requests and retires two in one cycle
   * - ``shared_partition``
     - A lookup finds two or more enabled regulators on its partition
   * - ``clear_after_refusal``
     - A clear comes in the cycle after a refusal
   * - ``clear_with_refusal``
     - A clear comes in the cycle of a refusal
   * - ``largest_settings``
     - At the largest RATE and BURST, LEVEL + RATE reaches 2\ :sup:`30`
   * - ``limit_above_tags``
     - A check is accepted at LIMIT above 1,024 with at least 1,008
       outstanding
   * - ``setting_beside_check``
     - An accepted write of RATE, BURST or LIMIT names a regulator that a
       valid check of the same cycle names
   * - ``control_beside_lookup``
     - An accepted CONTROL write changes ENABLE or PARTITION in a cycle with
       a lookup of the old or the new partition
   * - ``retire_disabled``
     - A request retires on a regulator whose ENABLE is clear
   * - ``shadowed_check``
     - A check is accepted on an enabled regulator whose partition a lower
       enabled regulator governs

REFUSALS is never driven to its wrap, which needs 2\ :sup:`32` refusals.

Resets
======

The block has one reset, so each reset test exercises ``rst_n`` on its own.
``reset_mid``, ``log_reset`` and ``reset_stats`` reset in mid-traffic and set
up APB reads in the first cycle after reset, and ``reset_mid`` also offers a
header flit on port 0 in that cycle. ``reset_first_cycle`` adds a reset while
idle, a header flit on every port and an APB write in the first cycle after
each of its two resets, and a reset while a COMMIT drains.

Matching responses to requests
==============================

A response header echoes the source, ``rtag``, stream and opcode of its
request, and the interface specification lets two outstanding requests of one
source share a tag, each answered by the ordering rules. The scoreboard keeps
the outstanding requests of each source and tag in request order. A response
may answer the oldest unanswered ordered request of its key, when that request
carries its tag and opcode, or any unordered request of its tag and opcode on
its stream. The first of these whose expected header and data flits equal the
response is taken, the ordered one first. When none of them fits, another
request under the tag that fits is taken, so that the ordering check reports
it as answered too early. Otherwise the response fails the header check
against the first allowed request, or against the oldest under the tag.

The tag is freed when the header flit leaves, before the data flits arrive, so
each header is first matched on its header alone. Two responses of one flit
that differ only in their data can then be matched crosswise, and the data
flits of each response are matched again among every unanswered request.

Two requests that the rules let the block answer in either order and whose
responses are identical cannot be told apart, and the scoreboard takes the
first. When both hold AXI IDs, the ID of the one taken is freed and the other
is noted beside it. If the block then issues a new burst on an ID that the
scoreboard still holds for that other request, the two requests trade IDs,
because the block answered the other one.

Matching AXI transfers to requests
==================================

The AXI ID of a request is its tag, and the interface specification does not
say which free tag a request takes, so an ID cannot name its request. The
reference model therefore matches each AR or AW to the oldest waiting request
whose next burst has that address and length and whose header gives its
cache, QoS and AWATOP values, because reads and writes issue in decision order
on their channels. The ID then ties the R beats, W burst and B responses to
that request.

Two requests are twins when their transfers cannot be told apart: same port,
opcode, ``amo``, address, length, cache and QoS. Until the credit pulse of its
header flit gives its translation cycle, a header accepted before the access
cycle of a COMMIT can see either table. From its decision cycle on, a twin
that the table of that cycle denies is no longer a candidate for any AR or
AW, so the shift below is needed only for twins judged before that. Compare cycles
follow request order, so the permitted twins are the older ones when the new
table denies and the younger ones when it permits.
In the second case the first AR can belong to a younger twin while an older
twin's POISON is still on its way. The model settles this when a twin is
answered:

* A denied answer for a twin that holds transfers hands them on to the next
  twin, and each later twin passes its own on in the same way.
* A permitted answer for a twin without transfers takes them, by the same
  shift, from the earliest bound twin that the candidate tables may deny.

Until then the owner is open. W beats of an open owner are kept and checked
against the data flits of the owner once it is known, and the model memory is
written from the W beats as they left. R beats need no deferral, because
twins read the same lines. After the shift, the AW of the new owner is checked
again against its own last data flit.

Every W beat is checked when it arrives against the owner and, while the owner
is open, each later twin, and a beat that fits none of them is reported at
that beat. A beat that carries the data of another of those twins is reported
only at the answer, and a transfer that
no twin can own (a denied answer with no later twin without transfers) is
reported as an error. ``commit_twins`` runs both directions with twins whose
W data differ.
