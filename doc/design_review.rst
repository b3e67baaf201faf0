=========================
Arnsberg-FW design review
=========================

The architecture plan was read against concrete cases, worked step by step:
operations that meet on the same state, full queues, and errors and commits in
mid-operation. The table records each fault that such a case showed, its
severity, and the fix it got, which the interface specification now carries.
Cases 13 to 16 came from a code review of the response path, cases 17 to
20 were worked through when the violation logger was specified, and cases 21
and 22 came from the first synthesis of a whole port. Case 23 came from a code
review of the port's intake, and cases 24 to 33 from a review of the intake
change that fixed it. Case 34 came from the synthesis figures of a whole port,
and case 35 from the change that registers the merger's head bits. Cases 36
to 40 came from a review of the address translation plan, which was worked
again after translation was given its own stage (cycle 2) ahead of the region
compare. Case 41 came from a code review of the formal proofs, and cases 42
to 46 from a review of the bandwidth regulator plan.
The last column names the test that shows the fix holds. Top-level tests are
listed in ``dv/tb/tests.txt`` and unit testbenches are under ``dv/unit/``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An ATOMIC_LOAD heads a stream while AWREADY stays low for 600 cycles,
       and younger two-line reads of that stream take every read line when
       their AR issues. The atomic then finds no line, and no line frees until
       its own response has left, so the port hangs.
     - High (deadlock)
     - Read lines are reserved together with the tag at the decision, in
       decision order.
     - Top-level test ``aw_backpressure``
   * - 2
     - A request compared under the old table in the COMMIT cycle was counted
       three stages later. Commit-done rose while that request was still on
       its way to AXI.
     - High (isolation)
     - A header is counted in its compare cycle, under the epoch it was
       compared with.
     - Top-level test ``commit_sweep``
   * - 3
     - RLAST for one tag, B for another and two allocations arrive in one
       cycle, and a split write's two B responses arrive back to back. A
       context RAM with one write port drops an update, and the tag never
       completes.
     - High (hang)
     - Changing per-tag state is kept in flops with separate allocation, R and
       B update ports and same-tag forwarding. Fixed context is banked or
       duplicated for two writes and two reads per cycle.
     - Test ``same_cycle`` of the ``req_tracker`` unit testbench, and
       top-level tests ``tracker_collisions`` and ``throughput``
   * - 4
     - 256 denied requests queued behind a read with a 1,500-cycle latency
       used every fault slot. A denied request on an idle stream then waited
       for that unrelated read.
     - Medium (fault waits on fabric)
     - 1,024 fault slots per port. The stall that remains once that many
       faults are waiting is specified as port flow control.
     - Top-level test ``fault_bypass``
   * - 5
     - A COMMIT written while an earlier commit was still draining was
       ignored, so a revoked region went on granting access.
     - High (isolation)
     - Every accepted COMMIT loads the active bank. The epoch is 2 bits with
       four counts per port, commit-done means that every older epoch has
       drained, and PSLVERR is returned only when the next epoch is still
       busy.
     - Top-level tests ``two_commits`` and ``commit_inflight``, and
       ``commit_refused`` for the PSLVERR rule
   * - 6
     - Two sources on one port used the same requester tag and stream, and
       their responses were identical. The switch could not route them apart,
       so one tenant's data could reach the other.
     - High (isolation)
     - The response header carries the source ID, and ordering is kept per
       source and stream. Case 10 later keyed the order lists by the exact
       source and stream.
     - Top-level test ``equal_tags``
   * - 7
     - Hit bits were registered under the old table, COMMIT landed, and the
       resolve stages read the new priorities and permissions. The result
       permitted a write that both tables deny.
     - High (isolation)
     - The compare stage registers hit, cover and grant bits per region, and
       the first resolve stage reads the pairwise order and levels that the
       region table registers from the compare cycle's bank.
     - Top-level test ``commit_priority_swap`` and the commits around the
       compare stage in the ``range_matcher`` unit testbench. The tables of
       ``commit_sweep`` keep one priority order, so that test cannot see a
       mixed decision
   * - 8
     - A 16-byte AtomicCompare at an address ending in 0xFF8 is legal in
       AXI5. Lines taken from the address give two lines and a page straddle,
       so the request was faulted.
     - Medium (legal request refused)
     - Lines, pages and strobes of an AtomicCompare come from its aligned
       window, and ALIGN checks half the length.
     - Top-level test ``compare_sizes`` and the ``hdr_unpack`` unit testbench
   * - 9
     - A header flit with two denied headers and a permitted write in slot 2
       brought AW valid at cycle 11, over the 10-cycle target.
     - Medium (latency target)
     - A tighter stage budget, with AR or AW valid at cycle 8 for slots 0 and
       1 and at cycle 9 for slots 2 and 3. The translation stage later added a
       cycle to both, giving cycles 9 and 10.
     - Top-level test ``latency`` against the 10-cycle target, and top-level
       test ``xlat_latency`` against the stage budget
   * - 10
     - Unrelated streams shared one folded order list. A fault on an idle
       stream waited up to a fabric round trip behind another tenant's read.
     - High (fault waits on fabric)
     - Order lists are keyed by the exact source and stream in a
       set-associative table. A fault that finds its set full is answered
       without a list, and a permitted request that finds its set full
       stalls intake.
     - Top-level tests ``fault_bypass_same_set``, ``full_set_fault`` and
       ``full_set_permitted``, and the full-set tests of the ``rsp_merger``
       unit testbench
   * - 11
     - Commit-done set by the drain of an earlier commit could be read as
       the newest commit's, while requests checked under the table it
       replaced were still in flight.
     - High (isolation)
     - An accepted COMMIT clears COMMIT_DONE in the same cycle, and it is set
       only when every older epoch has drained.
     - Top-level test ``commit_done_overlap`` and the ``region_table`` unit testbench
   * - 12
     - AW was issued before its write data had arrived. One stalled link then
       held an open write at a shared subordinate and blocked the writes of
       other ports.
     - High (deadlock across ports)
     - AW is held until every data flit of the write is inside the block.
     - Top-level tests ``aw_waits_data`` and ``aw_before_w_fabric``, and the
       ``axi_bridge`` unit testbench
   * - 13
     - One peer streams 64-byte writes on a single key at about 0.65 per
       cycle. The merger queued the successor of each emitted response before
       picking it, so the key drained at one response every two cycles and the
       port fell short of 97% of offered load.
     - Medium (throughput target)
     - The successor of a response in the emission stage competes for the
       pick in that same cycle, so a key whose responses are complete drains
       at one per cycle.
     - Top-level tests ``throughput_one_stream`` and
       ``throughput_one_stream_writes``, and the single-key drain test of the
       ``rsp_merger`` unit testbench
   * - 14
     - Nine keys with slow ordered requests fold to one order-list set. A
       permitted request of a tenth key stopped the port for about one fabric
       round trip, which one requester could cause on purpose to slow every
       other tenant of its link. Faults queued on the full set left about
       three cycles apart, so a third one missed the 14-cycle target.
     - High (isolation between tenants)
     - A 32-entry fully associative overflow table is searched beside the set.
       A set conflict has no effect until the set and the overflow table are
       both full, which needs at least 40 live ordered keys.
     - Top-level tests ``set_conflict_isolation``, ``full_set_fault_latency``,
       ``full_set_fault`` and ``full_set_permitted``, and the overflow and
       full-set tests of the ``rsp_merger`` unit testbench
   * - 15
     - The order-list table holds 61,440 flops per port, and its allocation
       path (set fold, 256-way set select, key compare, way pick, tail
       compare, taken) ran unregistered into the write enables of every way
       and into the intake hold registers. It had never been timed.
     - Medium (timing at 480 MHz)
     - Set writes are registered and land one cycle later, and the lookup
       reads them through an overlay until then. The hold registers load from
       a flop enable, and lane 1 picks its way without waiting for lane 0.
       Zero-load latencies are unchanged.
     - Top-level tests ``latency`` and ``throughput_key_space``, and the
       ``rsp_merger`` unit testbench. The table itself was later moved into
       register files (case 21)
   * - 16
     - The merger's slot RAM kept four copies of every entry (two write lanes
       times two read ports), about 650 kbit of context per port and more
       than the read data buffers of the whole block.
     - Low (area)
     - The tracker hands out the two slots of one cycle, tags or fault slots,
       with opposite parity, so the context RAM is split into an even and an
       odd bank of half the depth with one copy per read port.
     - Test ``context pairs across the parity banks`` of the ``rsp_merger``
       unit testbench, test ``slot_parity`` of the ``req_tracker`` unit
       testbench, and the slot RAM checker in every top-level test
   * - 17
     - Eight violations of one reason arrive in the cycle after the log
       fills. A drop counter that adds one per cycle would count one of them.
     - High (exact drop counts)
     - Each reason's counter adds the number of its records that did not fit
       in that cycle, 0 to 8, and saturates.
     - Top-level test ``log_flood`` (four ports at eight records per cycle)
       and the ``viol_logger`` unit testbench
   * - 18
     - The log has one free entry, a LOG_POP completes, and a batch of eight
       records reaches the logger in the same cycle. If the pop's entry were
       counted free at once, records already placed in the pipeline could
       overwrite an unread entry.
     - High (log entry lost)
     - Fullness counts every record in flight, and a pop frees its entry for
       records from the next cycle on, so that batch does not see it.
     - Top-level test ``log_drain`` and the ``viol_logger`` unit testbench
   * - 19
     - LOG_CLEAR is written while a batch is between the fit decision and the
       bank write. The batch would then enter the emptied log with the old
       write pointer.
     - Medium (wrong log contents)
     - A clear discards every record at the port boundary in its cycle or
       earlier that is not yet added, and keeps their drops counted.
     - Top-level test ``log_drain`` and the ``viol_logger`` unit testbench
   * - 20
     - The first entry is written into an empty log and software reads
       LOG_ENTRY at once. A register file returns the old word when one
       address is read and written in one cycle, so the read would show stale
       data.
     - Medium (wrong log contents)
     - An entry is counted in LOG_COUNT one cycle after its bank write, and
       the banks of the oldest and the next entry are read in every cycle.
     - Top-level tests ``log_first_error`` and ``log_drain``, and the
       ``viol_logger`` unit testbench
   * - 21
     - With the order-list keys and tails in flops, one port synthesized to
       968,843 cells and 124,016 flops, and ABC spent an hour on the table
       alone. A set lookup had to read its row in the cycle the allocation
       arrived, so the table could not sit in a register file.
     - Medium (area and timing at 480 MHz)
     - The merger registers each allocation pair into a lookup stage and
       reads both sets in the cycle before, from flops only. Keys and tails
       sit in register files, one copy per way, write lane and read lane, with
       a table of the lane that last wrote each way. The lookup lays the
       writes of the two cycles in between over the row, and a pair that waits
       reads its sets again. A fault response takes 11 cycles instead of 10.
     - Top-level tests ``order_set_pressure``, ``order_tail_race``,
       ``order_full_churn`` and ``latency``, the lookup hazard and intake
       tests of the ``rsp_merger`` unit testbench, the order-table checker
       (shadow of every decision) in every run, and the pipeline model of
       ``make model``
   * - 22
     - After buffering, every failing path of the port (1,275 endpoints,
       worst -567.8 ps) ran from the next-pointer read of the slot in the
       emission stage through the done check of its successor and the pick
       into the read ports of the context and next-pointer RAMs. A register
       in that loop would halve the rate at which one key drains.
     - Medium (timing at 480 MHz)
     - The successor is picked without its done check, which is made one
       cycle later in its emission stage, where a successor that is not done
       is dropped and its done queues it later. The pick is worked out for
       every pattern of successors beside the RAM read. The lane table and
       the forward of the next-pointer RAM are read in the emission stage,
       and allocation events are registered and compete for the pick before
       they join their queue. Rates and zero-load latencies are unchanged.
     - ``make synth-merger``, top-level tests ``throughput_one_stream``,
       ``throughput_one_stream_writes`` and ``latency``, the ``rsp_merger``
       unit testbench, and the pipeline model of ``make model``
   * - 23
     - A peer sends 64-byte reads and writes, half each and 64-byte aligned,
       with four headers in every header flit, so one header flit and two
       data flits carry four requests. The link offers 0.81 flits per cycle.
       The head of the receive buffer held each header flit for two cycles,
       one per pair of headers, and its data flits left only after it, so the
       port took at most 3 flits in 4 cycles (0.75 flits per cycle, 92.6% of
       offered load).
     - High (throughput target missed)
     - The unpacker takes a whole header flit in one cycle, issues the first
       pair and registers the unpacked third and fourth header, which it
       issues in the next cycle while the head moves on to the data flits.
       Intake is limited by flits, header checks and AXI channels, each on its
       own.
     - The ``intake_rate_4h_2w`` phase of the ``hdr_unpack`` unit
       testbench, which sends the failing case with its data flits at the
       link rate (1.000 flits per cycle, 0.752 on the unpacker before the
       change), the ``unpacker_rate`` phases of the ``flit_rx`` unit
       testbench, top-level test ``intake_one_line``, which offers this
       traffic at 0.81 flits per cycle on ports 0 and 1 and fails below 97%
       of it, and top-level test ``log_flood``, in which the flooding port
       now takes 0.809 flits per cycle instead of 0.643
   * - 24
     - The intake section said that the write data of each header is in the
       write data buffer when its decision reaches the bridge. Four permitted
       256-byte writes in one header flit with their eight data flits back to
       back put slot 3 in the AW queue at cycle 7, while its data flits are
       accepted at cycles 7 and 8. With a slow link the gap has no bound, so
       a bridge built on the sentence would send W beats of the next write.
     - Medium (wrong rule in the specification, the bridge already waited)
     - The specification states the bridge's rule. Data flits and decisions
       meet in either order, the entries of a decision are sent or dropped
       only once they are in the buffer, and AW waits until the write's last
       data flit is in the buffer.
     - Top-level tests ``aw_waits_data`` and ``aw_backpressure``, and the
       bridge checker's assertions against an AW loaded before its data and a
       disposition retired without its flit, in every run
   * - 25
     - The latency was to be measured on a permitted request in slot 2 or 3
       behind denied ones with data following back to back. Three denied
       three-line writes ahead of a permitted one-line write in slot 3 put its
       data flit at cycle 10, so its AW cannot be valid before cycle 11.
     - Low (unmeetable case in the specification)
     - The measured case is a permitted read behind denied one-line writes.
       The specification states that a write's AW also waits for its own data
       flits, which can take it past the stage budget, and the case is listed
       among the known issues.
     - Top-level test ``latency`` for the read case, and top-level test
       ``write_behind_data`` for the rule that the write's AW waits for its
       own data flit
   * - 26
     - A fault as the fourth header of a flit, behind three permitted reads of
       other keys, is decided one cycle after the first pair and is eligible
       at cycle 9, so a response valid by cycle 11 fails at cycle 12. The
       14-cycle target holds.
     - Low (wrong figure in the specification)
     - The specification gives cycles 8 and 11 for the first two headers of a
       flit and 9 and 12 for the third and fourth. With the translation stage
       these are cycles 9 and 12, and 10 and 13.
     - The ``hdr_unpack`` unit testbench checks that the second pair issues
       exactly one cycle after the first. Top-level tests
       ``second_pair_fault_latency`` and ``second_pair_fault_chain`` measure
       a fault in the second pair on an idle key, and each fails above 13
       cycles
   * - 27
     - With WREADY held low and the write data buffer full of permitted data,
       a header flit with a malformed read that declares three data flits,
       followed by a header flit with a denied read, leaves the denied read
       behind the first dropped data flit. Its POISON waits for WREADY, which
       the flow-control section did not list.
     - Medium (fault waits on W)
     - The specification lists a full write data buffer among the stop
       conditions and gives the progress argument. The RTL is unchanged, and
       the case is listed among the known issues.
     - Top-level test ``wdb_full_faults``
   * - 28
     - The unpacker was said to stop when the decision queue has no room for
       every header of the flit. Read as free entries, two four-header flits
       taken while the tracker waits for a tag pass a queue with four free
       entries and overflow it.
     - Low (wording, the RTL counts credits)
     - The specification defines the credits that the unpacker already kept.
       One credit per queue entry, a flit's credits spent when the flit is
       taken and returned as entries leave the queue, so headers in the
       pipeline and in the unpacker's register are counted.
     - The ``credit_exhaustion`` phase of the ``hdr_unpack`` unit testbench,
       and the overrun assertions of the unpacker and tracker checkers in
       every run
   * - 29
     - The rate table said four requests per three cycles for a half read,
       half write mix. With each slot a read or a write at random, 1 flit in
       16 has no data and still takes two cycles, so a header flit takes
       3.0625 cycles. For writes that cross a page the flits bind, not AW.
     - Low (wrong figures in the specification)
     - The specification gives the cycles of a header flit with *D* data
       flits, the random mix at 0.98 flits per cycle, and AR for reads and
       flits for writes that cross a page.
     - The ``intake_rate`` phases of the ``hdr_unpack`` unit testbench and
       the ``unpacker_rate`` phases of the ``flit_rx`` unit testbench for
       fixed mixes, and top-level test ``intake_random_mix`` for the random
       mix
   * - 30
     - The throughput conditions gave no ready rate for the AXI channels. The
       64-byte half mix at 0.81 flits per cycle needs 0.54 AR and 0.54 W beats
       per cycle, so the target fails when ARREADY or WREADY is high less than
       about 56% of cycles.
     - Medium (target not verifiable)
     - The specification gives the ready probability of 0.8 for AR, AW and W,
       and the same rate for R and B beats, which the throughput tests use.
     - Top-level tests ``throughput`` and ``log_flood``
   * - 31
     - The intake timing was given only for an empty buffer. Whether a flit
       accepted while the head leaves is at the head in the next cycle, and
       whether a header flit can share a check cycle with the second pair of
       the flit ahead, were not stated.
     - Low (missing rule)
     - The specification states both. A flit accepted while the buffer is
       empty and the head empty or leaving is at the head in the next cycle,
       and a header flit never shares a cycle with the second pair ahead.
     - The ``bypass_latency``, ``throughput`` and ``unpacker_rate`` phases of
       the ``flit_rx`` unit testbench, the head refill assertions of its
       checker, and the ``intake_rate_4h_0w`` phase of the ``hdr_unpack``
       unit testbench
   * - 32
     - Under load the commit rule let a header accepted before the access
       cycle see either table. With the second pair one cycle behind, the
       headers of one flit often split across the two tables, and a checker
       that does not know the switch keeps request order must accept slot 3
       on the old table after slot 2 on the new.
     - Low (missing rule)
     - The specification states that compare cycles follow request order on
       each port.
     - Top-level test ``commit_latency``, which checks that every header of
       a port after the first one checked against the new table is checked
       against it too
   * - 33
     - The intake section said a flit frees its receive buffer entry when it
       leaves the head. The receiver frees it when the flit moves to the head,
       which holds one flit beyond the 64 credits, and returns the credit one
       cycle later.
     - Low (wrong rule in the specification)
     - The specification states the receiver's rule.
     - The ``buffer_full`` phase of the ``flit_rx`` unit testbench and the
       credit assertions of its checker
   * - 34
     - The full-size port met 480 MHz after synthesis and pre-placement
       buffering by +39 ps and the merger by +45 ps, without wires. A port is
       never placed at full size here, so placement could take that margin and
       more.
     - Medium (timing)
     - A wire allowance: the worst setup slack after buffering at the slow
       corner must be at least 300 ps for the port, the merger, the range
       matcher and the shared units, or zero or more after global placement
       of the unit at full size with estimated wire parasitics.
     - ``make synth-port``, ``make synth-merger``,
       ``make synth-range_matcher`` and ``make synth-shared``
   * - 35
     - The head bit that a lookup decides is written to the slot state one
       cycle late. A request appended behind a tail that is emitted in the
       next cycle is handed the head in that same cycle. When the registered
       write of allocation lane 1 was applied after the hand-off of emission
       port 0, the tag lost its head bit, and its emission failed the
       merger's head-bit assertion.
     - High (a list would stall)
     - Hand-offs are applied after every registered head write, and a done
       in the write cycle reads the registered value.
     - The ``rsp_merger`` unit testbench (phase ``overflow use and release``
       failed with the wrong order) and the head-bit assertions of the merger
       checker in every run
   * - 36
     - Translation by an offset added modulo 2\ :sup:`40`. A window that maps
       downward (input page 0x80000 to output page 0x10000) carries out of the
       40-bit add, so a wrap check on the carry denies every request of it,
       and without the check a window mapping upward past the top wraps to
       page 0 unnoticed.
     - High (isolation)
     - Windows are naturally aligned powers of two, and translation replaces
       the page bits above the size, so there is no add and no wrap.
     - Top-level test ``xlat_windows`` (sizes 2\ :sup:`0` and 2\ :sup:`40`,
       base bits below the size set, windows mapping downward, upward and
       into the top page), the check-pipeline cases of the
       ``range_matcher`` unit testbench and the ``matcher.decision`` proof
   * - 37
     - Port identities loaded with the regions, later than the windows, but
       read in the window stage. A request whose window stage falls in the
       COMMIT access cycle reads the new windows, the old partition mask and
       the new regions, and is permitted although each table alone denies it.
       The same skew sends untranslated addresses to new regions when a
       commit turns translation on.
     - High (isolation)
     - Each part of the active bank loads at the edge of the stage that reads
       it: windows and translation enables at the end of the COMMIT access,
       identities and regions one edge later, and the identity check stays in
       the region compare stage. The matcher's checker asserts that every
       request reads one table.
     - Top-level test ``xlat_commit`` (windows, identities, enables and
       regions rewritten and committed under traffic, every request decided
       and addressed by exactly one table, commits turning translation on
       and off), the ``region_table`` unit testbench and the epoch assertions
       of the range matcher checker
   * - 38
     - The epoch taken at the window stage but counted at the region compare.
       On an idle port a read whose window stage falls in the COMMIT access
       cycle is not yet counted when the old epoch's counts read zero, so
       COMMIT_DONE is raised before its AR.
     - High (isolation)
     - A request is counted in its translation cycle, the first in which it
       reads the table.
     - Top-level test ``xlat_commit`` (COMMIT in each cycle from three before
       to three after the translation stage of a lone header and of a third
       header, COMMIT_DONE only after the response of every request counted
       under the old epoch)
   * - 39
     - A base-limit window compare with a 40-bit magnitude compare, a 64-way
       one-hot, an AND-OR and a 40-bit add in two cycles of 2.08 ns, estimated
       at 2.0 and 1.85 ns after the 300 ps allowance, and a further stage would
       put the third and fourth header at cycle 11.
     - High (timing, latency)
     - Power-of-two windows make the compare a masked equality and the
       translation a multiplexer, in one stage.
     - ``make synth-port`` (+369.6 ps after buffering at the slow corner,
       against the 300 ps wire allowance) and top-level test ``xlat_latency``
   * - 40
     - The log entry holds the received address and the window index only.
       After a later commit moves the window, software cannot tell which
       address the region table judged.
     - Medium (diagnosis)
     - The entry adds the translated page and grows to 192 bits.
     - Top-level test ``xlat_log`` (an entry read after a commit that moved
       its window) and the ``viol_logger`` unit testbench
   * - 41
     - The SymbiYosys proofs were bounded at 10 to 15 cycles on one port. The
       first AR or AW can appear in step 9 and the first response in step 12,
       so no trace held a second request on a stream, a second header pair, a
       reused tag or a full order set.
     - Medium (verification strength)
     - The tracker, the check pipeline and the bridge's permit and drop rules
       are proved alone by k-induction. The merger proofs (10 to 16 cycles)
       and the bridge's burst order (10 cycles) stay bounded, and their cover
       tasks reach four answers on one list, a full order set, a reused slot
       and four finished bridge requests. The rules each unit proof assumes
       on its inputs are also concurrent assertions in every simulation of
       the port. The port proofs stay bounded at 11 to 16 cycles on slots 0
       and 1, so they still hold no second header pair, and a reused merger
       tag is not answered again within the depth of ``merger.order`` and
       ``merger.once``.
     - ``make formal`` (19 proofs and the simulation of the matcher harness),
       with a deliberate test bug shown to fail each property on a copy of
       the RTL
   * - 42
     - One tenant offers 1.5 one-line reads per cycle far above its rate,
       behind its own accepted reads at the 400-cycle mean AXI model. Each
       refusal holds a fault slot until the earlier reads of its key are
       answered, about 950 on average and 1,190 at the peak, which with other
       tenants' denials empties 1,024 fault slots. Intake stops and the other
       tenants get about half their load.
     - High (isolation)
     - 2,048 fault slots, shared by denials and refusals and sized for two
       per cycle over the order wait. The specification states that one key
       drains one response per cycle, so more than one refused or denied
       request per cycle on one ordered stream backs up into the fault slots
       without bound.
     - Top-level test ``reg_isolation`` (one tenant offering 1.2 to 1.5
       reads per cycle over eight ordered streams, first one-line reads far
       above its rate, then three-line reads above a limit of 32, and the
       other two tenants of the port keeping 97% of their offered load) and
       ``reg_corners`` (2,400 refusals of one ordered stream at two per cycle
       behind a 4,000-cycle read, which fill the 2,048 fault slots, so that
       the link takes no flit in the last 1,000 cycles before that read is
       answered, with every response in stream order)
   * - 43
     - BURST is written from 64 down to 2 while LEVEL is 64, and a pair of
       three-line reads is accepted in that cycle. min(64.5, 2) - 6 wraps the
       30-bit level to about 16,380 beats, and the regulator stops limiting.
       Topping up before the charge also puts a 30-bit add, a compare and a
       subtract in series, about 2.7 ns.
     - High (conformance, timing)
     - Charge first, then cap: min(LEVEL - cost + RATE, BURST), with BURST -
       RATE held in a register so that the add and the compare run side by
       side. A BURST write clamps LEVEL.
     - ``rate_regulator`` unit testbench (BURST written below the level in
       the cycle of an accepted pair, every level kept within 0 and BURST),
       the proof ``rate.regulator`` of ``make formal`` (every level within 0
       and BURST in every cycle) and top-level test ``reg_corners`` (BURST
       lowered from 64 to 3 beside a pair of three-line reads, in each cycle
       from 3 before to 5 after their lookup). With BURST - RATE in a
       register the regulators kept only +210.6 ps after buffering
       (``make synth-regulator``, commit 9879560), because the lane select
       stood in front of the update. Each regulator now precomputes LEVEL +
       RATE and its spill over BURST from its own registers and forms the
       candidate levels of both lanes, so the check only selects. That gives
       +328.1 ps (``make synth-regulator``, commit 67bf973), and the port
       keeps +327.1 ps (``make synth-port``, commit 66c3869, before that
       change).
   * - 44
     - A burst of 2 never accepts a three-line request, and a burst of 3
       accepts 78% of the rate at random sizes. A 16-bit rate tops out just
       under one beat per cycle, below the 1.06 beats per cycle that a lone
       tenant's mix moves on R and W, so a regulator set only for its limit
       cuts the throughput target to about 94%.
     - High (no over-policing), medium (throughput)
     - A BURST below 3 is answered with PSLVERR. RATE has 17 bits, up to two
       beats per cycle. The no-over-policing target is stated for a burst of
       at least 6 beats.
     - Top-level tests ``reg_registers`` and ``reg_corners`` (the refused
       BURST write), ``reg_throughput`` (every tenant at the largest rate)
       and ``reg_no_overpolicing`` (burst of 6)
   * - 45
     - A read is decided one cycle later because its header flit waited in
       the receive buffer, and its regulator refills across the three-beat
       threshold in that cycle, so it is accepted instead of refused. The
       testbench sees only the flit handshake and cannot tell which is right
       under load.
     - Medium (verifiability)
     - A header flit's link credit returns in the cycle after the unpacker
       takes it, and the specification gives every header's lookup and
       decision cycle relative to that pulse. This replaces the credit rule
       of case 33.
     - The regulator model of the top-level testbench fixes every decision
       cycle from the credit pulse, and the scoreboard fails any response
       whose RATE refusal differs from its prediction. Regulators are enabled
       under load in ``reg_reset``, ``reg_conformance``,
       ``reg_no_overpolicing``, ``reg_isolation``, ``reg_throughput``,
       ``stats_traffic``, ``stats_clear`` and ``reset_stats``. The
       ``random`` tests enable no regulator.
   * - 46
     - Software moves regulator 0 from partition 5 to 9 with 64 requests
       outstanding. A partition-5 read looked up before the write and decided
       after it is charged to partition 9, which is then refused for hundreds
       of cycles because of partition 5's outstanding requests.
     - Medium (legal requests refused, one tenant affects another)
     - ENABLE and PARTITION are read in the lookup cycle, RATE, BURST and
       LIMIT in the decision cycle, each from a cycle the specification
       gives. A PARTITION change while OUTSTANDING is not zero is answered
       with PSLVERR.
     - Top-level test ``reg_corners`` (every setting written in each cycle
       around a request's lookup and decision, the refused PARTITION write
       with requests outstanding) and the ``rate_regulator`` unit testbench
       (settings written beside lookups and checks, PARTITION writes refused
       with requests outstanding and beside the last retire)
