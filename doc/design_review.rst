..
   ============================================================================
   design_review.rst : faults found in the plan and their fixes
   ============================================================================

############################################
Nectarine-FMU Design Review
############################################


1 Findings
==========

The architecture was reviewed before design work by reviewers who had only the
customer's requirements and the plan. Each finding is a fault shown by a
concrete failing case. The first twelve rows come from that review. The last
six are faults found afterwards by reading the plan. The plan was fixed for
each of them, and the fixes are part of the interface specification and the
microarchitecture.

Severity is critical for lost, duplicated or corrupted data and for a hang,
major for a missed target, an unbuildable fix or a wrong count, and minor for a
wrong figure. The last column names the test or run that covers the finding. A
test or run is named with the make target that runs it.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 30 20

   * - Name
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - replay-slot
     - critical
     - All packets miss at 0.5176 packets per cycle. An update needs one
       arbiter grant for its tag check and a second for its replay after the
       fill, 1.035 grants per cycle in all. The backlog grows by about 350
       descriptors per port in 20,000 cycles, and commands, timeout checks
       and flush steps are never granted.
     - Fills and their chains enter ``nfm_exec`` through a replay port that
       bypasses the arbiter. The arbiter carries first passes only.
     - Top level ``NoOverloadAllMiss`` (``make targets``) with an export and a flush issued during the run, the record path sweep at 0.5176 updates per cycle (``make test``), and the record order proof ``nfm_rcache_order`` (``make formal``, bounded at 16 cycles from any cache contents, write-backs included) with ``nfm_rcache_order_checker`` in the record path tests.
   * - full-set-deadlock
     - critical
     - Eight records of one set miss and hold trackers on all eight ways. A
       ninth record of that set stalls the arbiter, and the fills that would
       free a way queue behind it. The record path stops.
     - A miss with no free tracker, no free way or no write-back space waits
       at the tag stage. Fills, replays and write-backs do not pass that
       stage and keep draining. The wait at the tag stage was later replaced
       by the park beside it (hot-set-blocking, room-check-throughput).
     - Record path tests with 14 records of one set and with all 64 trackers busy, and top level ``FullSetFlows`` (``make test``).
   * - stale-cuckoo-path
     - critical
     - Two commands overlap. The younger reads its displacement path, then
       the older deletes or moves a rule on that path outside the younger's
       candidate slots. The younger writes its stale path, which restores a
       deleted rule or overwrites a live one.
     - Each command keeps the addresses it read (candidates, path slots,
       duplicate-check slots, stash entry). At commit they are compared with
       the writes of older commands since the read, and a match makes the
       command read and plan again.
     - Command engine tests ``test_stale_path``, ``test_overlap_stale`` and the random command streams with ``nfm_cmd_visibility_checker`` (``make test``), the write-log proof and the visibility proof ``nfm_cmd_visibility`` bmc (``make formal``, bounded at 10 cycles, first table writes of overlapping commands).
   * - data-bank-conflict
     - critical
     - After reset all sets have the same replacement state, so a sweep over
       sets evicts the same way in each set. With single-port data banked
       by way, all victim reads and fill writes lands in one bank at 1.035
       accesses per cycle. Hot flows that sit in one way do the same with
       hits.
     - The record cache data is one 1R1W memory. The tag stage reads at most
       one line per cycle and ``nfm_exec`` writes at most one.
     - Record path sweep from reset (``make test``), and top level ``NoOverloadSweep`` (``make targets``) and ``HeavyFlows`` (``make test``).
   * - export-credit
     - major
     - A timeout check hits a record that is only in DRAM, so its export
       channel is unknown when the check is issued. The ring fills during the
       export burst, and ``nfm_exec`` must either stall on ``nfm_out`` or drop
       an export whose record has already been reset.
     - ``nfm_out`` keeps export credits per ring, and ``nfm_exec`` claims one
       once the channel is known. Without a credit the record is left
       unchanged. A timeout check is counted and retried on the next pass,
       and a command completes with ring full.
     - Record path credit refusal and timeout retry tests, delivery tests of claims racing deliveries and of rings filling and draining, and top level ``TimeoutExports`` (``make test``).
   * - reset-mid-frame
     - major
     - ``rst_n`` is asserted in the middle of a 24-beat frame. After the
       release the remaining beats are taken as a new frame and classified
       from payload bytes.
     - A port that was in the middle of a frame at reset discards beats up to
       the next ``tlast`` and counts one reset-cut error. ``tready`` is low
       only in reset and a bounded initialization.
     - Receive tests of a reset in mid-frame on each port with a frame in the first cycle after reset, and top level ``ResetMidTraffic`` (``make test``).
   * - table-op-starvation
     - major
     - 200 rule deletes arrive under full traffic. With table operations
       first at the lookup arbiter they hold most slots for about 400 cycles,
       about 200 descriptors back up and the receive queues overflow.
     - Packets come first at the lookup arbiter. A table operation takes an
       idle cycle, or the next slot once it has waited 32 cycles.
     - Lookup test ``table_op_starvation`` (worst wait 32 cycles under full packet load, ``make test``) and top level ``RuleUpdateRate`` (``make targets``).
   * - host-write-rate
     - major
     - Whole delivery of 64-byte wire frames on both ports. A 16-byte header
       and a 60-byte frame take two 64-byte beats, so the host port needs
       1.035 beats per cycle against 1.
     - Entries are packed on 16-byte boundaries, and consecutive entries of
       a ring share beats through a per-ring assembly register. The load
       drops to 0.647 beats per cycle, 0.733 for the worst frame size.
     - Delivery test of 60-byte frames at 0.5176 per cycle (0.647 host beats per cycle, ``make test``) and top level ``WholeDelivery64`` (``make test`` and ``make targets``).
   * - pbuf-read-conflict
     - major
     - Whole delivery of 69-byte wire frames (two beats each). The reader
       moves to a new cell every two beats, in banks chosen earlier by
       writers that cannot wait, and stalls in about 10 % of cycles.
     - The buffer banks are 1R1W. The two writers avoid only each other, and
       the reader never conflicts with them.
     - Packet buffer test of 65-byte frames on both ports at line rate with the reader never stalled (``make test``), and top level ``WholeDelivery69``.
   * - completion-latency
     - major
     - A fence under full traffic waits for a packet that missed in the
       cache, more than 115 cycles. A completion waits behind a whole
       9,000-byte delivery of more than 140 beats. Both miss the 64-cycle
       target.
     - A fence completes once earlier commands are done and its marker has
       passed the record arbiter. Deliveries are written in bursts of at most
       16 beats, and completions go between bursts.
     - Delivery tests of completions under full load and between jumbo bursts, command engine ``test_completion_latency`` on nine fixed seeds (85, 3, 17, 29, 41, 53, 67, 79, 97) with each bound 64 + 64 x moves (``make test``), and top level ``RuleUpdateRate`` on seeds 20261221, 20261222 and 20261223 (``make targets``).
   * - tracker-slack
     - major
     - The all-miss and rule-update targets run together. Trackers are 63.7
       of 64 busy, and a burst of table writes that holds the lookup stream
       leaves freed trackers idle, so the backlog grows by about 150 packets
       in 20,000 cycles.
     - Packets come first at the lookup arbiter, and a FIFO of at least 16
       record updates sits between dispatch and the record arbiter.
     - Top level ``RuleUpdateRate`` at 85 % table load with lookups at full rate (``make targets``).
   * - worst-frame-figure
     - minor
     - The plan took 65-byte wire frames as the worst case for beats, but
       they are 61 bytes without FCS and fit in one beat.
     - The worst case is 69-byte wire frames, 0.4885 beats per cycle per
       port and 0.977 for both.
     - Packet buffer and top level ``WholeDelivery69`` runs with 65-byte frames (``make test``).
   * - held-hit-stale-data
     - critical
     - A hit reads its line and is then held in front of ``nfm_exec`` while a
       chain replay takes the port. Forwarding compares only with the
       operation directly ahead, so the held hit misses the result of an
       earlier operation on its line and writes back stale data.
     - While it is held, the operation watches the write port of
       ``nfm_exec`` and replaces its line data with any newer result for the
       same line.
     - Record path test of a held hit with stale data, the pipeline Murphi model, and the record order proof (``make formal``) with ``nfm_rcache_order_checker``.
   * - cuckoo-path-revisit
     - critical
     - A displacement path passes through one slot twice. The writes from
       the free end then delete one rule and leave another in two slots.
     - The path search rejects a slot that is already on the path.
     - Path proof of ``nfm_cmd_path`` (``make formal``, bounded at 12 cycles), the visibility proof ``nfm_cmd_visibility`` move (``make formal``, bounded at 18 cycles, every write of a one-move path in the whole engine, and the stash task at 12 cycles for a background stash move), the no-revisit assertion and ``nfm_cmd_visibility_checker`` in the command engine tests.
   * - flush-pending-fill
     - major
     - An update waits for a DRAM fill when a flush starts. The flush walk
       passes its set before the fill returns and skips the line, and a
       reset after the flush completes loses the update.
     - At the flush point the flush notes the busy trackers and the
       operations in flight, and walks only after they have written their
       lines. Completion waits for the B responses of its write-backs.
     - Record path tests of a flush while updates wait for fills and of the exact flush point (``make test``).
   * - exact-table-capacity
     - major
     - Four ways of 8,192 slots cannot hold 32,768 rules. There are only
       32,768 slots, and in each way about e^-4 of them are the slot of no
       key at all, so adds fail before the required count is reached.
     - Four ways of 10,240 slots, with 32,768 rules an 80 % load. The index
       is (h x 5) >> 3 of a 14-bit hash.
     - Top level ``RuleUpdateRate`` at 85 % load of 40,960 slots (``make targets``).
   * - parse-window-depth
     - major
     - A frame with Ethernet, two VLAN tags, four MPLS labels, IPv6 and four
       short extension headers puts TCP at bytes 110 to 130, beyond the
       128-byte window, so a supported header stack cannot be parsed.
     - The window is 256 bytes, the first buffer cell. A header that ends
       beyond byte 256 is flagged as truncated, and the specification states
       the limit.
     - Parser tests of the window limit, with TCP starting at bytes 214 to 254 (``make test``).
   * - reset-frame-state
     - major
     - With a single reset no flop can remember across it that a port was in
       the middle of a frame, so the reset-mid-frame fix cannot be built.
     - A power-on reset input ``por_n`` clears the per-port in-frame flags,
       which ``rst_n`` leaves alone.
     - Receive tests of a reset in mid-frame, with the in-frame flag held by ``por_n`` (``make test``).


2 Findings from Tests and Synthesis
===================================

The faults listed below were found after the review, by tests, synthesis and
the formal checkers. The changes to the command order and to the record
commands alter the architecture. They are specified in the Nectarine-FMU
Interface Specification (sections 6.4, 7 and 13). Those sections were later
read against the requirements apart from the design work, and a randomized
top-level test (``RuleRace``) was written from them alone. The three faults
with failing cases from that reading are rows below, and its other points are
listed in section 4.

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 30 20

   * - Name
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - command-order-latency
     - major
     - Rule commands complete in ring order. A command behind an add whose
       path has three to five moves completes 4 to 25 cycles after its own
       bound of 64 cycles from fetch.
     - Rule commands on different rules take effect and complete in any
       order. Commands on one rule keep ring order, and exact add
       completions report their moves.
     - Command engine ``test_completion_latency`` on nine seeds with ``a_key_order`` of ``nfm_cmd_visibility_checker`` (``make test``), top level ``RuleUpdateRate`` on three seeds (``make targets``).
   * - record-range-blocks-commands
     - major
     - An export of 65,536 records holds the command commit point while it
       issues its operations, so a rule add behind it completes 135,981
       cycles after fetch.
     - Record ranges and flushes issue beside the commit stage, in ring order
       among themselves.
     - Command engine ``test_rules_beside_export`` and top level ``RuleCommandsBehindExport`` (``make test``, and 65,536 records in ``make targets``).
   * - stash-add-latency
     - major
     - An exact add whose search finds no path within depth 8 makes nine
       dependent table reads and goes to the stash with no move. It
       completes 108 to 177 cycles after fetch against 64.
     - An add whose four candidate slots are taken writes the lowest free
       stash entry at once, with no move. The engine moves stash rules into
       the ways in the background, between commands. A path search runs only
       when the stash is full.
     - Command engine ``test_stash_add_latency`` (worst 28 cycles) and top level ``StashAddBothPorts`` (27 cycles) (``make test``).
   * - export-claim-queue
     - major
     - An export claims a credit while its ring has room but the output
       unit's entry queue is full. The claim is refused, and the command
       completes with ring full.
     - A claim is refused only for a full or disabled ring. ``nfm_exec``
       holds its stages while ``out_exec_claim_ready`` is low, and ``nfm_out``
       keeps four entry queue slots for exports, so a packet delivery never
       fills the queue ahead of a claim.
     - Output unit ``test_reserve_waits_for_queue`` and ``test_reservation_wait``, top level ``ExportCreditQueueFull`` (``make test``). The claim wait was later replaced by reservations at issue (export-wait-stall).
   * - timeout-reexport
     - major
     - An active timeout resets a record, which keeps its code. Every later
       scan pass exports its zero body again.
     - A timeout check skips a record that has counted no packet since its
       reset.
     - Record execution ``test_timeout_after_reset``, top level ``TimeoutRepeatedPasses`` and ``TimeoutExports`` (``make test``).
   * - init-skew
     - minor
     - After a reset the master ready outputs rise one cycle before the
       receive ports open, and the register port opens one cycle after.
     - Every port opens from the same initialization flop in ``nfm_top``.
     - Top level ``FirstCycleAccesses`` and ``MasterReadyInReset`` (``make test``).
   * - hot-set-blocking
     - major
     - Sixteen flows on one cache set carry a tenth of a line-rate load among
       all-miss traffic. A miss that finds its set full waits at the tag
       stage and stops every operation behind it, so 470 frames of other
       records (5.05 %) are dropped in 20,000 cycles.
     - A miss on a full set, or on a record whose write-back waits for its
       B response, parks in a 16-entry queue beside the tag stage. Later
       operations on its set or record park behind it in order, and other
       sets pass. HotSetMixed drops no frame.
     - Top level ``HotSetMixed`` and ``FullSetFlows`` (``make targets``), record cache ``test_stalled_set_passed`` (``make test``), pipeline model (``make model``).
   * - port-path-timing
     - major
     - Unit synthesis at the slow corner. The packet buffer ready reaches
       ``nfm_out`` through its own valid (-579.5 ps), the buffer's bank choice
       (-116.5 ps), the table result into the walk-node RAM (-305.2 ps) and
       the record execution hazard compare into its input ready (-15.6 ps).
     - A register slice on the buffer read data, the bank choice searched on
       flops, a registered node RAM write, and a held follower in the first
       execution stage.
     - ``make synth UNIT=nfm_out`` (+122.6 ps after the ring enables were registered), ``make synth UNIT=nfm_exec`` (+166.2 ps), ``make synth UNIT=nfm_pbuf`` (+35.4 ps), ``make synth UNIT=nfm_cmd`` (engine +121.9 ps after the table result was registered), and unit tests of the packet buffer, output unit, command engine and record execution (``make test``).
   * - overload-after-export
     - major
     - Every packet update misses and the 64 miss trackers have about one to
       spare. An export's operations taken at the record arbiter's age limit
       hold trackers that packet updates need, so ``NoOverloadAllMiss``
       dropped 29 of 10,350 frames once the export started 4 cycles later
       than before.
     - After an operation of a record range waits 32 cycles at the record
       arbiter while packet updates are offered beside it, the range offers
       one operation per 256 cycles for the next 256 cycles.
     - Top level ``NoOverloadAllMiss`` (``make targets``), command engine ``test_records_paced`` and ``test_records_unpaced_without_packets`` (``make test``).
   * - early-table-write
     - major
     - A wildcard add or delete is ready at once and reaches the lookup read
       point ahead of frames still in the frame check, merge and parser. A
       frame whose last beat was accepted 2 to 4 cycles before the command's
       fetch sees the change, against section 13.1 of the interface
       specification.
     - Each fetched command makes a rule mark request. The merge inserts a
       rule mark once both ports' descriptor queues have passed the
       snapshot taken at the request, and the command engine holds every
       table write of the command until the lookup reports that mark.
     - Top level ``WildcardWritesLineRate``, ``RuleRace1`` to ``RuleRace3`` and ``WritesBehindBacklog``, receive ``test_rule_mark_*``, lookup ``test_rule_marks``, command engine barrier model in every unit test (``make test``).
   * - record-commands-fill-slots
     - major
     - Four record commands hold all four command slots while they issue, so
       an exact add behind them completes 2,085 cycles after fetch.
     - A record command or flush frees its slot when it is handed to a
       four-entry record queue, which issues one command at a time in ring
       order. A fence completes once the queue is empty.
     - Top level ``AddBehindFourRecordCommands`` (33 cycles) and ``AddBehindThreeRecordCommands`` (``make test``).
   * - stash-move-latency
     - major
     - Background stash moves share the commit stage with commands, so an
       add of seed 20261223 of ``RuleUpdateRate`` completed 65 cycles after
       fetch with no move.
     - A stash move reads and commits only while no command holds a slot,
       and gives way before its first write. Under a steady command stream
       the moves then rarely run, the stash stays full and adds search for
       paths, so an add that finds no path still takes more than 64 cycles.
       Moves were later run two at a time in the gaps between command
       commits, each giving up its slot to a waiting command
       (microarchitecture section 9.1), and the stash now drains under one
       add or delete every 16 cycles at 85 % load.
     - Top level ``RuleUpdateRate`` on seeds 20261222 and 20261223 (``make targets``), command engine ``test_completion_latency`` and ``test_stash_drain`` (``make test``).
   * - replan-latency
     - major
     - An add that started its reads before a delete of another key wrote
       its slot reads and plans again. It completes 70 cycles after fetch
       with no move to count.
     - The command's candidate read is brought up to date with every table
       write, so it does not read again. An add that needs a path still
       searches again after a write to its search sets (known issue).
     - Top level ``RuleRace2`` (``make test``), ``ContestedAdds`` (``make test``, known failure).
   * - export-wait-stall
     - minor
     - While an export claim waits for queue space, the whole record path
       waits with it. More than four export entries queued behind slow host
       writes slow packet updates to the host write rate.
     - The timeout scan and the record command issue reserve an entry queue
       slot before the record arbiter. ``nfm_exec`` claims only the ring
       credit, never waits, and returns the reservation of an operation that
       exports nothing.
     - Output unit ``test_reserve_*`` and ``test_reserved_*``, record execution unit tests, top level ``HostWriteStall`` and ``SlowHostExports`` (``make test``, ``make targets``).
   * - fill-ram-hold
     - minor
     - At the fast corner ``m_dram_rdata`` reaches the fill RAM macro with
       -12.8 ps of hold slack.
     - The read beat is registered before the fill RAM, with no added fill
       latency.
     - ``make synth UNIT=nfm_rcache NFM_SIZE=reduced`` (BC hold +10.9 ps).
   * - tag-decision-setup
     - major
     - The parked-miss compare added to the tag decision gave -132.1 ps at
       the slow corner.
     - The park compare moved to T0 with its matches registered into T1
       (-35.0 ps left, in the tracker and write-back slot allocation).
     - ``make synth UNIT=nfm_rcache NFM_SIZE=reduced``. The tag stage was then
       re-pipelined (tag-stage-cone).
   * - tag-stage-cone
     - major
     - The full-size block synthesis missed setup by 385.5 ps at the slow
       corner in the tag decision. One cycle read the set's valid and dirty
       flops through a 1,024:1 multiplexer, compared 64 trackers and 64
       write-back slots, chose the action and fed it back into the T0 load,
       the park and the arbiter ready.
     - Everything that does not depend on the tag compare is formed in T0
       and registered, with T1's own updates merged in. T1 never waits and
       parks what it cannot finish. The arbiter ready and the T0 load come
       from flops only, with room counts for trackers, chain entries and
       write-back slots.
     - ``make synth UNIT=nfm_rcache NFM_SIZE=reduced`` (+158.8 ps), record cache ``test_one_set_mixed`` and ``test_prompt_dram_response``, pipeline model (``make model``).
   * - room-check-throughput
     - major
     - All-miss traffic at line rate for 20,000 cycles on the re-pipelined tag
       stage, with a command export and a flush beside it. The arbiter kept
       room for the operations in T0 and T1 as well as the new one, and
       command operations took trackers that packet misses needed, so
       packet misses fell to about 0.31 per cycle with 36 trackers busy.
       378 of 10,350 frames were dropped for overload, and 490 of 1,552 on a
       cache of dirty lines with an export of 64 records.
     - Packet updates keep no reserve. A miss that finds no tracker, chain
       entry or write-back slot in T1 parks and retries. Command operations
       and timeout checks are taken only while four trackers, chain entries
       and slots are free, flush steps while four slots are free. The DRAM
       read is issued from T1, and a tracker is free at the pop of its last
       chained operation (119 cycles for a chain of one).
     - Top level ``NoOverloadAllMiss``, ``NoOverloadSweep``, ``HotSetMixed``, ``HeavyFlows``, ``SlowHostExports`` (``make targets``), ``NoOverloadDirtyCache``, ``NoOverloadDirtyCacheExport``, ``HostWriteStall`` (``make test``), record cache ``test_all_miss_dirty_rate``.
   * - failed-search-latency
     - major
     - An exact add that finds no free slot, path or stash entry searches
       eight levels, one set read after another at about 10 cycles per table
       round trip, and completes with insertion failed 76 to 108 cycles after
       its fetch. A failure counts no move, so its bound is 64 cycles.
     - Partly fixed. Re-plans were cut to writes made after a set's own
       read, which took the contested add from 202 to 108 cycles. A search
       on a closed block now ends after its first level (38 to 43 cycles in
       ``InsertFailLatency`` and ``InsertFailPlaces``, 40 to 43 under
       line-rate lookups in ``InsertFailLineRate``). A failure outside a
       closed block still searches every level, and meeting 64 there needs
       the bound to count search levels or a lower search depth.
     - Top level ``InsertFailLatency``, ``InsertFailPlaces`` and
       ``InsertFailLineRate`` (``make test``), ``ContestedAdds`` (``make
       test``, known failure).
   * - burst-fetch-latency
     - major
     - Sixteen adds fetched in one burst without traffic. The later commands
       wait for a command slot, and the last eight complete 66 to 85 cycles
       after their fetch.
     - None yet. The fetch must bring in no more commands than the engine
       can finish within the bound, or the bound must count the wait for a
       slot.
     - Top level ``BurstFetchLatency`` (``make test``, known failure).
   * - backlog-barrier-latency
     - major
     - A wildcard add and an exact add fetched behind 13 to 41 queued
       descriptors. Their writes wait for the rule mark behind every
       queued frame and then for a slot at the lookup arbiter, and complete
       76 to 103 cycles after their fetch.
     - None. The wait is the ordering rule of the interface specification
       (section 13.1), and the engine cannot shorten it. A lookup path that
       takes two descriptors per cycle would.
     - Top level ``BacklogRuleLatency`` (``make test``, known failure) and ``WritesBehindBacklog`` (``make test``).
   * - pbuf-link-flops
     - minor
     - The eight per-bank cell link arrays (256 x 11 bits each) sat below
       the macro threshold and took 22,528 flip-flops and about 125,000
       cells with their read multiplexers.
     - One link RAM of 2,048 x 11 bits for all cells, on a macro.
     - ``make synth UNIT=nfm_pbuf`` (252,113 to 127,510 cells), packet buffer unit tests (``make test``).
   * - rx-ready-reset-edge
     - critical
     - ``rst_n`` asserted alone 300 ps before the edge that takes the first
       beat of a frame. ``tready`` fell at once with the core reset, between
       clock edges, while the in-frame flag sits on ``por_n``. A MAC that
       samples ``tready`` late hands over a beat that the flag never sees,
       and after initialization the rest of the cut frame is parsed and
       classified as a frame of its own.
     - ``tready`` is the output of a two-stage synchronizer (``nfm_sync``) of
       the packet buffer ready flag, cleared only while ``por_n`` and
       ``rst_n`` are both asserted. It falls at the second edge after
       ``rst_n`` alone, and the beats taken until then reach the in-frame
       flag only (interface specification, section 2.2).
     - Receive unit ``test_reset_between_edges`` with the checker properties
       on the synchronized ready, top level ``ResetEdgeLongFrames``,
       ``ResetEdgeOneBeatFrames`` and ``ResetEdgeTwoBeatFrames`` (``make test``).
   * - ring-disable-tail
     - critical
     - Five frames delivered to a ring (``TAIL`` 67, ``HEAD`` 0) and four
       fences completed (completion ``TAIL`` 5, ``HEAD`` 1), then ``CTRL``
       of both rings written 0. The tails followed ``HEAD`` back to 0 and 1,
       so counted entries and completions were hidden from software, which
       then waits for a completion for ever.
     - A tail only moves forward over written entries. A ``BASE`` or
       ``SIZE`` write marks the ring for restart, and the ring restarts at
       ``HEAD`` once it is enabled with no entry in flight. ``nfm_out`` takes
       new ``BASE`` and ``SIZE`` values only while the ring has no entry in
       flight (interface specification, section 11.6).
     - Unit ``test_disabled_ring_keeps_entries``,
       ``test_entries_decided_before_disable``,
       ``test_restart_after_size_write``, ``test_move_with_entries_in_flight``
       with the checker property on the tail, top level
       ``RingDisableKeepsEntries``, ``RingDisableInFlight``,
       ``RingEnableAgain`` and ``RingRestartAtHead`` (``make test``).
   * - links-apart-checker
     - major
     - A gap of five or more cycles after port 0 fills a cell lets port 1
       take a cell in the same bank, and both ports then link from that bank
       in one cycle. The packet buffer checker required the two link cells
       to lie in different banks and stopped the simulation, although the
       link RAM is one RAM and port 1's link is held for a cycle.
     - The checker now checks the link RAM writes: each link is written in
       its own cycle or, when both ports link, port 1's in the next.
     - Packet buffer ``test_links_one_bank`` (``make test``).
   * - order-hang-limit
     - major
     - Packet updates that all miss, offered at random at a mean of 0.5176
       per cycle beside a command export every 97 cycles and a timeout check
       every 131, park for trackers and arrive up to 8,921 cycles after the
       arbiter takes them. The record order checker stopped the run at a
       fixed 8,192 cycles, far below the arrival bound of the interface
       specification (section 9.5). The record cache checker compared its
       wait in 16 bits with the bound cut to 16 bits, so it would have fired
       after 7,412 cycles at full size.
     - Both checkers assert the arrival bound of the microarchitecture
       (section 10.7) for the simulated size and DRAM answer limit, while
       DRAM answers within that limit, with the wait counted in 32 bits.
     - Record cache ``test_all_miss_beside_commands`` and
       ``test_dirty_set_slow_writes`` (``make test``).
   * - searching-adds-latency
     - major
     - Random-key adds and deletes every 16 cycles at 85 % load under
       line-rate lookups. An add with 1 or 2 moves fetched behind adds with
       2 to 4 moves on other keys completes 207 cycles after its fetch
       against 128, and 213 against 192. An add that fails after its search
       completes at 402 against 64, and an add into a stash entry freed by a
       delete 1 to 12 cycles before its fetch at 68 to 76 against 64.
     - Walk reads have four tags per command slot and go by the bound
       they can still meet, so a short search is not starved by a deep one.
       A searching add takes a place freed by a write at once. Candidate
       reads are kept up to date write by write, so a search that outlasts
       16 writes no longer plans again. See section 8. The commit stage
       still takes one command at a time.
     - Top level ``SearchChurn``, ``ReducedSearchChurn``, ``StashDeleteAdd``,
       ``FreedWaySlot`` and ``FreedPlacesLineRate`` (``make test``), the long
       runs of ``SearchChurn``, ``SearchChurnRecords`` and
       ``ReducedSearchChurn`` (``make targets``), command engine
       ``test_stash_freed_during_search`` and ``test_walk_read_order``
       (``make test``).
   * - reset-release-untimed
     - major
     - The corner timing of ``make synth`` turned recovery and removal
       checks off, so no run timed the release of ``rst_n``. With them on,
       removal at WC misses by 10.6 ps at every flip-flop with an
       asynchronous set, whose set pin needs 40.6 ps against the 30 ps
       minimum arrival of the reset port budget.
     - Recovery and removal are timed in every run with the reset nets
       ideal before placement. No flip-flop is set by the reset. A register
       whose reset value has 1 bits is held inverted, XOR-ed with that value
       or as the complementary quantity: the port 1 search start of the
       packet buffer allocator, the frame limits and merge port of
       ``nfm_rx``, the settings words of ``nfm_csr``, the fetch credits and
       pacing gaps of ``nfm_cmd``, the table clear flag and default action
       of ``nfm_exact``, the open entry count of ``nfm_out`` and the chain
       flags of ``nfm_rcache``. ``make elab`` fails on a flip-flop set by
       the reset.
     - ``make synth UNIT=...`` of all ten units (removal at WC +1.0 ps in
       each, from -10.6 ps). ``make synth`` of ``nfm_top`` on the RTL before
       the storage change (the release from the reset synchronizer at
       recovery WC +1,662.8 ps and removal BC +13.2 ps at worst). ``make
       elab``. ``make gates UNIT=...`` of ``nfm_csr``, ``nfm_rx``,
       ``nfm_out`` and ``nfm_rcache``. Top level ``test_nfm_reset_reuse``
       (``make test``).

   * - old-search-starved
     - major
     - Under the churn at 85 % load with line-rate lookups, the walk reads
       of an old, deep search were ordered behind the shallow levels of
       younger searches and got no lookup slot for 20 to 70 cycles. A place
       freed late in such a search then ended it with no move, 84 and 121
       cycles after its fetch against 64, or the search ran past the bound
       of the path it would have found.
     - Walk reads go oldest command first. A slot has at most four walk
       reads in flight, so younger searches keep the slots an older one
       leaves in each round trip.
     - Command engine ``test_walk_read_order`` (``make test``), the churn
       runs ``SearchChurn``, ``SearchChurnSeed*``, ``ReducedSearchChurn`` and
       ``ReducedChurnSeed*`` (``make targets``).
   * - stale-search-runs-on
     - major
     - A search whose set was written by a delete of another key ran on for
       up to 92 cycles to its decision, was found stale at commit and then
       read and searched again, 179 and 220 cycles after its fetch against
       128.
     - A search is given up once its touched flag rises, and its plan reads
       again at once or takes the place the write freed.
     - Command engine ``test_nfm_cmd_replan`` (``make test``), the churn runs
       (``make targets``).
   * - move-clears-under-search
     - major
     - A background stash move cleared its entry while an add searched with
       the stash full, and the add gave up its search and took the entry
       with no move, up to 121 cycles after its fetch against 64.
     - A stash move starts its writes only while no add searches for a
       path (section 6.4 of the specification).
     - The churn runs (``make targets``), ``StashChurn`` and
       ``StashChurnBounds`` (``make targets``).
   * - path-holds-commit
     - major
     - A delete ready while an add on another key wrote a displacement path
       waited for every write of the path, 65 and 69 cycles after its fetch
       against 64, although section 13.9 does not order the two.
     - A command that needs at most one table write, and whose candidate
       slots lie in no set that the path rests on, commits between two
       writes of the path and completes ahead of it.
     - Command engine ``test_nfm_cmd_beside`` (``make test``),
       ``SearchChurnSeed20262227`` and ``ReducedChurnSeed20269230`` (``make
       targets``).
   * - walk-read-timing
     - major
     - ``nfm_cmd`` missed setup at WC by 735.1 ps at 1,366 endpoints. The
       victim choice of one slot's walk reached the read choice and, through
       it, the walk registers of every slot.
     - A walk whose set is full sends its next read before its victim
       choice is known, and the read is dropped when the walk ends after
       all. The best free walk is held in registers, and the read need no
       longer waits for the decision.
     - ``make synth UNIT=nfm_cmd`` at full size, ``make formal`` task
       ``nfm_cmd_path`` with ``a_no_need_at_decision``.
   * - failed-search-latency
     - major
     - An add whose only path is a chain that no walk follows completes with
       insertion failed 71 to 88 cycles after its fetch against 64, and
       under the churn with line-rate lookups a failed add takes up to 182
       cycles, because a failure counts no move and its search runs one
       lookup round trip per level.
     - No fix in the design (known issues).
     - Top level ``test_nfm_chain_fail`` (``make test``, known failures),
       ``SearchChurnSeed20264227`` and ``SearchChurnRecords`` (``make
       targets``).

3 Changes to the Architecture
=============================

The fixes changed the plan in the ways listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Area
     - Change
   * - Record path
     - A replay port from the fill side straight into ``nfm_exec``. Misses
       that cannot allocate park beside the tag stage. Packet updates take
       trackers without a reserve, and the other sources wait for four free
       with one aged operation passed every 256 cycles. The data array is one 1R1W
       memory. Held operations snoop the write port of ``nfm_exec``. A flush
       drains the trackers and operations in flight at its flush point before
       it walks.
   * - Record FIFO
     - At least 16 record updates between dispatch and the record arbiter.
   * - Exports
     - Per-ring export credits, claimed by ``nfm_exec`` once the channel is
       known, with retry on the next scan pass. Every export, export-and-reset
       and timeout check reserves an entry queue slot before the record
       arbiter, so a claim never waits, and four queue slots are kept from
       deliveries.
   * - Lookup arbiter
     - Packets first, table operations in idle cycles or after 32 cycles of
       waiting.
   * - Exact table
     - 4 x 10,240 slots instead of 4 x 8,192, with the index (h x 5) >> 3.
   * - Cuckoo search
     - Candidate reads brought up to date with every table write, a
       re-plan when a set read by a path search has been written since its
       read, and rejection of slots already on the path.
   * - Parser
     - A 256-byte window (one buffer cell) instead of 128 bytes, with the
       truncation limit stated.
   * - Packet buffer
     - 1R1W banks, with writers avoiding only each other.
   * - Host rings
     - Entries packed on 16-byte boundaries with a per-ring assembly
       register, and bursts of at most 16 beats with completions between
       them.
   * - Fence
     - Completion once the marker has passed the record arbiter.
   * - Command order
     - Rule commands on different rules commit and complete in the order in
       which they take effect, and record ranges issue beside them, paced
       while packet updates back up. An add into a full candidate set goes
       to the stash at once, and stash rules move into the ways in the
       background.
   * - Reset
     - A second reset input ``por_n`` for the in-frame flags, and discard of a
       cut frame's tail.


4 Open Points in the Command Sections
=====================================

The reading of the command sections against the requirements (section 2)
raised the points below beyond its three failing cases. Each was a gap in the
specification rather than a fault shown in the design. Every point is now
decided in the Nectarine-FMU Interface Specification, with the requirements'
latency target as the rule, and the decisions are listed in the table below.
Sections are those of the specification as it was read.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Sections
     - Point
     - Decision
   * - 13.9, 7.5
     - The point from which a command behind a fence, or behind an older
       command on its own key or index, counts its 64 cycles.
     - Latency counts from fetch. The bound adds 64 cycles per move of the
       older commands that the command waits for by rule, and behind a fence
       those of every rule command ahead of the fence (section 7.7).
   * - 8.5, 7.1
     - Waits for a full completion ring and for a command slot, and fetch and
       write at the ports.
     - Fetch is the cycle in which the command beat is accepted on the R
       channel, and the end is the W beat of the completion entry. A
       completion ring that software leaves full is the only wait excluded,
       counted while the ring is full. Slot and FIFO waits count (sections
       7.1 and 7.7).
   * - 6.4, 13.9
     - The table state against which an add's outcome is judged.
     - The table as it stands when the add takes effect (section 13.9).
   * - 7.5, 13.7
     - Which packets are ahead of a fence marker, in port terms.
     - Every packet whose last beat was accepted before the fence's fetch is
       ahead, and every packet whose first beat is accepted after the
       completion ring's tail has passed the fence's completion is behind
       (section 13.9). The fence marker waits for the marker of its fetch.
   * - 7.4, 13.4
     - Which packet updates precede a record command's operations.
     - None without a fence. A packet whose last beat was accepted before the
       fetch of a fence ahead of the record command is ordered before its
       operations (section 13.9).
   * - 13.9
     - Whether a hand-over counts toward the start of a fence.
     - It counts. A fence starts once every earlier rule command has made its
       last table write, every earlier record command and flush has been
       handed to record issue, and the packets accepted before its fetch have
       passed the lookup read point.
   * - 6.4
     - The path choice is free while its moves set the bound.
     - An add takes a path with the fewest moves among those its search
       finds, and its bound counts the moves it reports (section 13.9).
   * - 13.9
     - A rule command that completes with unsupported.
     - It names no rule and is not ordered, like bad argument and bad
       opcode.
   * - 13.9
     - The completion order of record commands.
     - Record commands and flushes complete in ring order among themselves.
       Against rule commands the order is free.
   * - 2, 7
     - Rule commands fetched during the table clear after reset.
     - No command is fetched before the clear has ended (section 7.1).
   * - 7
     - A record command had no latency bound.
     - 64 + *n* cycles from fetch to its last record operation, with no
       record command ahead and the record path taking one operation per
       cycle (section 7.7).


5 Review of the Record Cache Admission
======================================

The admission change of room-check-throughput alters the record path, so it
was reviewed in the same way, by a reviewer who had only the requirements and
the changed plan. The findings are listed below, each with what the design
showed when it was checked against it.

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 30 20

   * - Name
     - Severity
     - Failing case
     - Fix or reason for none
     - Test or run
   * - chain-end-join-race
     - critical
     - A tracker is freed at the pop of its last chained operation. An update
       of the same record in T0 or T1 in that cycle could join the chain
       after the pop decided it was the last, and be lost, or be replayed
       into another record's line once the tracker is reused.
     - No fix needed. T0 leaves out the tracker released in its cycle, and
       T1 follows a chain whose count reaches zero in its cycle instead of
       joining it, as a hit on a line in flight.
     - Record cache ``test_chain_end_race`` and the checker assertion that
       no chain is joined in the cycle of its last pop (``make test``).
   * - room-rule-starves-commands
     - critical
     - All-miss traffic at line rate keeps 61 or 62 of 64 trackers busy, so
       the four-free rule would never take a command operation, timeout
       check or flush step. A fence behind a record command would never
       complete.
     - One aged operation of those sources passes the room check every 256
       cycles and parks in T1 if it finds no tracker. A waiting command
       operation is taken within 256 + 32 cycles in which the arbiter is
       ready.
     - Checker property on the command wait, ``NoOverloadDirtyCacheExport``
       (``make test``), ``NoOverloadAllMiss`` with its export and flush
       (``make targets``).
   * - tracker-budget-slack
     - major
     - A tracker freed in the T0 cycle counts as busy in T1, so reuse would
       take 120 cycles, and a parked retry passes only once in three cycles.
       The slack against the 123-cycle budget would be about 2 cycles.
     - T1 allocates from the tracker flops of its own cycle, so reuse takes
       119 cycles (118 cycles of the valid flop measured). The slow retry is
       listed in the known issues.
     - Record cache ``test_all_miss_dirty_rate`` (``make test``), the
       all-miss runs of ``make targets``.
   * - writeback-budget-b-latency
     - major
     - A write-back slot lives 5 cycles plus the write response time. With
       write responses after 115 cycles every slot would be busy under
       all-miss traffic with dirty victims, and flush steps would wait.
     - No document fixed the write response time. The microarchitecture now
       states that 64 slots hold a mean write response of up to 118 cycles.
       The testbench DRAM answers writes after 20 to 90 cycles.
     - ``NoOverloadDirtyCache`` (``make test``), which reports the
       outstanding writes at the DRAM port.
   * - chain-link-single-write
     - major
     - A join would write its own chain word and the link of the old tail
       into one 1R1W RAM in one cycle.
     - No fix needed. The links are held in flops and the chain RAM holds
       operations only. The RAM table of the microarchitecture was
       corrected.
     - Record cache unit tests with chains (``make test``).
   * - invalidate-miss-reads-dram
     - minor
     - The miss path always issued a DRAM read, while an invalidate must not
       fetch.
     - No fix needed. An invalidate miss takes no tracker and issues no
       read.
     - Record cache unit tests and ``NoOverloadDirtyCache``, whose fill by
       invalidate sees no DRAM read (``make test``).
   * - stale-lifetime-text
     - minor
     - The plan gave the tracker life as the round trip plus 8 cycles with
       about one tracker to spare, and left the fill RAM out of the RAM
       table.
     - Figures made consistent (119 cycles, about two trackers to spare)
       and the fill RAM added.
     - Reading of the microarchitecture.


6 Review of the Record Arrival Bound
=============================
.. list-table::
   :header-rows: 1
   :widths: 12 8 30 30 20

   * - Name
     - Severity
     - Failing case
     - Fix or reason for none
     - Test or run
   * - closed-chain-parks-flow
     - major
     - One flow at line rate on both ports with a miss of another record
       close to its first miss. The second fill returns while the flow's
       chain is served, the chain was closed at once, and every later
       update of the flow parked by record match. Parked entries leave at
       one per three cycles against 0.5176 offered, so the flow would stay
       in the park and frames would be dropped for overload.
     - Chains close only once the fill at the head of the ready FIFO has
       waited 8 x C cycles (1,024), until it is served. A chain joined by
       packet updates drains by at least 0.149 operations per cycle (see
       replay-turns-drain) and ends inside the delay for DRAM answer times
       up to 290 cycles (see closure-delay-dram). The replay term of the
       bound grows to T x C x (8 + Q).
     - Record cache ``test_hot_chain_beside_waiting_fill``, and the
       20,000-cycle ``HeavyFlows``, ``HotSetMixed`` and ``FullSetFlows``
       (``make targets``).
   * - replay-turns-drain
     - major
     - A flow at 0.40 updates per cycle beside a record range whose
       operations hit. With strict turns T3 took every other operation, the
       replay port drained the flow's chain at 0.1 per cycle, the closure
       cut it after 256 cycles and the flow stayed in the park at one update
       per three cycles, dropping frames for overload.
     - The replay port gives T3 a turn only after two replays taken while
       T3 waits, so it keeps at least two takes in three and a chain of
       packet updates drains by at least 0.149 per cycle. At most one T3
       operation still comes between two of a chain. A T3 operation waits
       for at most two replays (*Q_t* = 9), and the hit bound becomes 36
       cycles. A first fix with four replays per turn kept hits of a full
       set waiting longer in T3, and ``FullSetFlows`` dropped 6,868 frames
       against its 6,789, so two were taken (6,658 in a run of that form).
     - Checker assertion that the replay port takes at most two operations
       in a row while T3 waits, record cache unit tests, and the
       20,000-cycle runs of ``make targets``. No test runs a range beside a
       hot flow.
   * - closure-delay-dram
     - major
     - With a 256-cycle delay, a flow at 0.5176 updates per cycle beside a
       range that keeps T3 busy joins about 74 updates during a 140-cycle
       DRAM answer, its chain drains at 0.28 per cycle and is still open
       when the waiting fill reaches the delay, so the flow is parked as in
       closed-chain-parks-flow. The margin of the delay depended on the DRAM
       answer time, which the text did not say.
     - The delay is 8 x C (1,024) cycles, which covers DRAM answer times up
       to 290 cycles, above the 255 cycles that the checker allows. The
       microarchitecture states the limit. The replay term becomes
       T x C x (8 + Q) and B 2,298,372 cycles at full size.
     - Reading of the microarchitecture. No test runs a slow DRAM with a
       range beside a hot flow.
   * - park-free-waits-in-spec
     - minor
     - The specification gave 27 cycles for a hit and 951 for a miss with a
       free tracker, but a hit parked behind a claim or a record match, or
       a miss parked for a slot, waits longer.
     - The specification and the microarchitecture give these figures for
       operations that are not parked.
     - Reading of the specification.
   * - bound-term-per-record
     - minor
     - The last term of the bound counted the older parked entries of the
       operation's record, while eligibility and the claim are per set.
     - The term now counts every older entry of the set, each leaving
       within one park round of the one before, because only these entries
       can take the ways of the set.
     - Reading of the microarchitecture, and the arrival task of
       ``nfm_rcache_order`` at its size (``make formal-long``).



The arrival bound of the record path (fill-order replay with closed chains,
turns at the input of ``nfm_exec``, the set claim of a parked miss) was
reviewed by a reviewer who had only the requirements, the specification and
the microarchitecture. The findings are listed below.
=======
7 Review of the Command Fetch, Search Depth and Re-Plans
========================================================

The fetch limit, a largest search depth lowered to 3 and the bound on
re-plans changed the command engine, so they were reviewed in the same way,
by a reviewer who had only the requirements, the specification and the
microarchitecture. The depth was later restored to 8, because depth 3 failed
too many adds and a long churn run regressed, and the rows say which fixes
that undid. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 30 20

   * - Name
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - failed-add-line-rate
     - major
     - An add whose four walks fail at depth 3 while both ports run at line
       rate. The four reads of a level leave one per free lookup slot, and
       the last walk decides a failure, so by the budget of the
       microarchitecture the completion comes 68 to 70 cycles after fetch.
     - Undone. Walk reads still go out in the cycle of their result, but
       with the largest depth back at 8 a failing add searches eight levels
       and misses its bound even without traffic (73 and 69 cycles in
       ``InsertFailLatency``, 100 in ``ContestedAdds``). At depth 3 a
       probe run under line-rate traffic had measured 64 to 66 cycles. The
       hold-back of stash move reads while an add with the stash full read
       its candidates was also taken out, because the stash then no longer
       drained.
       Counting search levels in the bound or giving search reads a share
       of the lookup slots needs a change of the requirements or the
       architecture. Listed in the known issues.
     - ``InsertFailLatency`` and ``ContestedAdds`` (``make test``), both
       listed as known failures.
   * - depth-3-failure-rate
     - major
     - A table model of the specification with the index (h x 5) >> 3 and
       four walks that all take the lowest way off the path fails about
       4 % of adds at depth 3 and 85 % load over 20,000 churn adds.
     - The depth went back to 8, at which the reviewer's model fails
       0.38 % of adds over 50,000 churn adds. Walks 2 and 3 still take
       their victims from a start way given by the low bits of the set's
       way 0 index, which at depth 3 left the model at about 3.7 %.
       ``RuleUpdateRate`` shows no failure in its 609 to 622 adds per
       seed at depth 8, none of which needed a path, so it is not a test
       of the search or of a long churn.
     - ``RuleUpdateRate`` on three seeds (``make targets``).
   * - flag-holds-younger
     - major
     - A command that re-plans holds every younger exact command until it
       commits, so a younger delete with no move waits for a whole search
       and completes 68 cycles after its fetch.
     - The flag was taken out, which undoes the bound on re-plans. In
       ``StashChurnBounds`` a delete held behind a flagged add completed up
       to 135 cycles after its fetch, a regression against the previous
       release. Re-plans are unbounded again, as listed in the known issues.
     - ``StashChurnBounds`` (``make targets``) and ``test_replan_bound`` of
       the command engine (``make test``).
   * - credits-host-latency
     - major
     - With four credits, commands in flight are at most four from burst
       request to completion, so a host that answers command reads after
       64 cycles limits updates to one per 24 to 28 cycles.
     - No fix in the design. The specification does not state the host
       read latency at which the update rate holds. Listed in the known
       issues.
     - ``RuleUpdateRate`` with the testbench host (``make targets``).
   * - moves-take-promised-slots
     - minor
     - Two stash moves take the slots that credits have promised to
       commands still on their way from host memory, and a command then
       waits for the writes of the move being committed.
     - A move takes a slot only while the free slots outnumber the commands
       already requested. A command requested later can still wait for the
       writes of one move, as section 6.4 of the specification states.
     - Command engine unit tests (``make test``).
   * - move-count-range
     - minor
     - Section 7.3 gave the move count as 0 to 8.
     - Corrected to 0 to 3, and back to 0 to 8 with the depth restored.
     - Reading of the specification.

8 Review of the Command Read Order, Freed Places and Re-Plan Check
===================================================================

Four changes to the command engine were reviewed in the same way, by a
reviewer who had only the requirements, the specification and the
microarchitecture: per-slot read tags with walk reads ordered by the bound
they can still meet, the end of a search on a closed block after its first
level, a search given up when a write frees a place of the add, and candidate
reads kept up to date write by write with a touched flag in place of the
count-limited write log check. The findings are listed below, with one found
by the long runs.

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 30 20

   * - Name
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - stash-write-replan
     - major
     - An add searches a path with the stash full while the other slots
       modify rules held in the stash. Every stash write made the add read
       and plan again once its search ended, without a limit.
     - A stash write no longer makes a plan stale, because the walks do not
       read the stash and the replay keeps its free map exact. An add whose
       search was given up for a freed place plans again when the place was
       taken. A modify of a rule in a searched set still makes the add plan
       again, because a moved rule carries the action its walk read.
       Re-plans of that kind still have no bound (known issues).
     - Command engine ``test_nfm_cmd_freed`` and ``test_nfm_cmd_replan``,
       top level ``StashDeleteAdd`` and ``FreedPlacesLineRate`` (``make
       test``), ``StashChurnBounds`` (``make targets``).
   * - bound-counts-moves
     - major
     - The bound of section 7.7 counts the moves of the path found, while
       a search takes one table round trip per level. An add that fails
       outside a closed block, or that takes a freed place after several
       levels of search, counts no move and misses 64 cycles.
     - No fix in the design. A largest depth that fits 64 cycles fails too
       many adds at 85 % load. Listed in the known issues.
     - ``ContestedAdds``, ``CuckooDepthClamp``, ``ResetReuseSettings``
       (``make test``, known failures) and the failed add of
       ``SearchChurnRecords`` (``make targets``).
   * - freed-flag-life
     - minor
     - The documents did not say when the freed and closed flags clear, or
       whether a freed flag can make a slot ready before its read is stored.
     - Both clear when the candidate read leaves or the search starts, and
       a freed flag acts only on a slot whose search runs (section 9.1).
     - Command engine ``test_nfm_cmd_freed`` and ``test_nfm_cmd_closed``
       (``make test``).
   * - tag-after-drop
     - minor
     - A command that enters a slot just left by a given-up search finds
       its four tags held by dropped walk reads.
     - Its candidate read waits for the first of them to return, at most
       one round trip. Stated in section 9.1.
     - Command engine ``test_nfm_cmd_freed`` (``make test``).
   * - age-from-marker
     - minor
     - The read order counts a command's age from the passing of its rule
       mark, while its bound runs from its fetch, so a command whose mark
       waits behind queued descriptors is ordered as younger than it is.
     - No change. The marker waits only behind an overload backlog, whose
       latency is listed apart.
     - ``BacklogRuleLatency`` and ``BacklogRuleWrites`` (``make test``,
       known failures).
   * - fence-beside-move
     - minor
     - A fence becomes ready while a stash move that has made no write is
       planned, and the move commits only while no command is ready.
     - No fault. A fence is ready only once every older slot has committed,
       a move among them, so the move commits first.
     - Command engine unit tests (``make test``), ``RuleRace1`` to
       ``RuleRace3`` (``make test``).
   * - move-entry-valid
     - minor
     - The move entry choice did not name the valid bit.
     - Stated in section 9.1: a move takes the lowest-numbered valid entry.
     - Reading of the microarchitecture.
   * - loose-add-check
     - minor
     - In the long ``StashChurnBounds`` run two opening adds on a closed
       slot tuple failed before younger deletes freed stash entries, which
       section 13.9 allows. The testbench applies a delete when it is
       submitted and rejected the failures.
     - The testbench counts a stash entry freed by a delete that has not
       completed as held when it checks a failed add.
     - ``StashChurnBounds`` (``make targets``).
