..
   ============================================================================
   test_plan.rst : top-level verification plan of nfm_top
   ============================================================================

############################################
Nectarine-FMU Top-Level Test Plan
############################################


1 Testbench
===========

The top-level testbench runs ``nfm_top`` on Verilator under cocotb, with
pyuvm classes for the environment, the agents and the scoreboard. Expected
values come from one transaction-level reference model written from the
Nectarine-FMU Interface Specification. The flow keys it expects are taken from
scapy's dissection of each frame, in a function kept apart from the model's
own header walk. The design is never consulted for an expected value.

The model covers the frame checks and fates, the header walk and the
parsed-header record, the ``KEY_CTRL`` masks, the exact table with hash
indices from the generator's matrices, the wildcard rules, match resolution
and the default action, the four record instructions with their update,
re-initialization, reset and invalidate rules, exports and timeouts, ring
entry formats, packing, wrap and space, completions and statuses, the counters
and both fate identities, and the settings commit. It has its own unit tests,
which run under pytest in about two seconds. The ring walk, the scoreboard
matching and the frame encoding of the testbench have unit tests of their own
that need no simulator.

The parts of the testbench are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Function
   * - Receive agents
     - One ``AxiStreamSource`` per MAC port. Frames are paced at a chosen
       fraction of 100 GbE line rate (frame length plus 24 bytes of wire
       overhead). ``tuser`` is the error flag on the last beat and carries
       random values on the other beats. Malformed keep patterns are driven
       lane by lane.
   * - Port monitor
     - Samples every accepted beat, stamps each frame with the ``ptp_time``
       of its first beat and hands the frame to the model at its last beat.
       It keeps the in-frame state across ``rst_n``, so a cut frame is
       predicted as a reset cut. Beats taken at the edges after the
       assertion, while ``tready`` is still high, count toward that state,
       and a frame that ends among them is lost. ``por_n`` clears that
       state, so after a reset with ``por_n`` the rest of an open frame is
       predicted as a frame of its own, built from the beats that are still
       to come.
   * - PTP driver
     - Drives ``ptp_time`` from the cycle count at 1.739 ns per cycle, with
       forward jumps on request.
   * - Register agent
     - ``AxiLiteMaster`` with counter reads in low-then-high order.
   * - Host memory
     - AXI4 slave on ``m_host``. Command reads log their fetch cycle, can
       wait a set number of cycles before the first data beat and can
       return SLVERR. Ring writes count every byte written, carry random
       B latency and optional random ``awready`` and ``wready`` gaps, and can
       return SLVERR. Burst length, size, cache, 4 KB crossing and write ID
       against ring number are checked.
   * - DRAM
     - AXI4 slave on ``m_dram`` with a pipelined read path of 115 cycles
       (``NFM_DRAM_LATENCY``), random B latency of 20 to 90 cycles and error
       injection. It checks one beat per transaction, full strobes, tracker
       and write-back IDs, and at most one outstanding transaction per record.
   * - Command agent
     - Writes commands into the command ring, rings the doorbell and matches
       each completion by tag against the model, including the place of an
       exact add. It measures completion latency from the cycle in which the
       command beat is taken on R to the write of the completion on W. At the
       end of every test, every rule command is held to its bound of section
       7.7, 64 cycles plus 64 per move, where the moves are those of its own
       completion info and of every older command it waited for: an older
       command on its rule and, behind a fence, every rule command ahead of
       the fence, with the time of a record command or flush ahead of such a
       fence added. Record commands, flushes and fences are not held to a
       bound, because the bound of a record command is measured at the
       command engine's record port. Cycles with the completion ring full
       are not taken off. It checks the
       completion order of section 13.9 against every command still open
       ahead of it in the ring. An exact add that was open together with
       adds or deletes of other keys may take a place other than the one the
       model derives in ring order. Such a place is accepted when section 6.4
       allows it, and the model takes it.
   * - Ring reader
     - Follows each ring's ``TAIL``, reads entries across the wrap, checks
       that every entry byte was written exactly once and that the tail stops
       on entry boundaries, and writes ``HEAD`` back unless a test holds it.
   * - Scoreboard
     - Compares every receive entry byte for byte with the model, per ring
       and port, in arrival order. Export entries are compared with the
       model's record image, and their time field must lie between the
       command's issue and the read.
   * - Final checks
     - After quiescence all 64 counters are read. Fate counters must equal
       the model and both identities of section 12 of the specification
       must hold. No ring byte outside an entry may have been written.
   * - Watchdogs
     - A cycle limit per test, timeouts in cycles on every wait, and a check
       that all valid and ready outputs are low in reset and initialization.
       The receive ``tready`` outputs may stay high up to the second edge
       after an ``rst_n`` assertion.
       The cycle of the first valid and of the first transfer on each
       receive port and register channel is logged after every release.
   * - Resets
     - The AXI slave models and the register master are reset by ``rst_n``
       with the block. The write slave drops the B response of every write
       taken before the reset, and the DRAM read slave drops its pending
       reads. The model, the scoreboard, the command agent and the ring
       reader start again from the reset state.

The model decides every outcome where the specification fixes it. Where the
specification leaves the order free, the test resolves the outcome from what
the design shows and checks that it is one of the allowed ones. This applies
to the split point of a rule delete or an export-and-reset under traffic, to
which deliveries of a draining ring find space, and to the place of an exact
add once a displacement has happened.


2 Tests
=======

The tests run on fixed seeds, with assertions on and random initial state.
The top-level test modules share one Verilator build of ``nfm_top``
(``nfm_top_verify``), and each unit test module builds its own unit. The tests in CI are listed
below with the design-review findings and requirements they cover.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Covers
   * - ``OnePortEndToEnd``
     - Invalidate of records holding random data, 32 exact rules added
       through the command ring, 400 frames on port 0 with NetFlow updates
       and unmatched flows, fence, export of 48 records to one channel.
     - Build order first step, record layout, exact add completions.
   * - ``BothPortsAllDeliveries``
     - Whole, trim (cut, empty and uncut), header, record with all four
       instructions and drop from exact rules on both ports. Wildcard
       prefix and field-enable rules with priority, and a default action.
       Host backpressure of 20 %. A 4 KB ring fills, drops are counted, and
       software drains it before a second burst. The parser corpus (VLAN,
       MPLS, options, fragments, IPv6 extension headers) goes to header
       delivery.
     - Corner cases: rule deleted with a miss outstanding, export-and-reset
       racing a chained update, IPv6 fragment header across a beat boundary.
   * - ``FrameChecksAndCommandErrors``
     - Every frame check on both ports in priority order, a ``MAX_FRAME``
       commit, the in-force clamp of ``CUCKOO_DEPTH``, identification and
       unlisted registers, bad opcodes, every bad-argument case, not found
       and exists.
     - Section 4.2 and section 7 statuses.
   * - ``AxiErrorResponses``
     - SLVERR on host writes, on a command fetch beat, on a DRAM fill and on
       a DRAM write-back, ``ERR_STATUS``, ``IRQ_STATUS`` bit 16 and
       ``irq[16]``.
     - Sections 10 and 11.8.
   * - ``ResetMidTraffic``
     - ``rst_n`` in the middle of a 20-beat frame on each port, with a frame
       and a register read waiting in the first cycle after initialization.
       All ports must become ready in the same cycle, within 300 cycles.
     - reset-mid-frame, reset-frame-state.
   * - ``TimeoutExports``
     - Inactive timeouts over 64 records into a 4 KB ring that fills during
       the burst, retries, then one export per record. Active timeouts with
       reset, and no second export of a reset record by later passes.
     - export-credit, corner case of a ring filling during a timeout burst.
   * - ``TimeoutRepeatedPasses``
     - Inactive and active timeouts together over four rounds of 40
       records with all four instructions. In each round some records get
       packets before the first time jump, some after it, some both and some
       none, and every jump is followed by three scan passes. Each timeout
       export must be the one the model makes at the time the entry carries,
       and after three passes no record may still be due. Records with a
       code and no packet (reset records, and records written so in DRAM)
       are never exported by a timeout.
     - Timeout rule of section 9.4 for records without a packet since
       their reset.
   * - ``ScanUnderTraffic``
     - Timeout checks every cycle over eight records while packets update
       them, with timeouts that never expire. After a flush every record
       in DRAM equals the model.
     - Timeout checks and updates of one record in the record order.
   * - ``PorAloneMidFrame``
     - ``por_n`` alone for 6, 1 and 20 cycles while both ports are in
       mid-frame with whole delivery traffic. The open frames are delivered
       whole, no reset cut is counted and no counter, setting or ring is
       reset. A command doorbell, a register write and a register read are
       offered from the release on, and no receive port waits.
     - Sections 2.2 and 4.4 for ``por_n`` alone.
   * - ``ResetFullTraffic``
     - ``rst_n`` with both ports at line rate and in mid-frame, while DRAM
       fills, write-backs, ring writes, a flush and a long export are in
       flight. Both tails are counted as reset cuts. A doorbell, a register
       write and a register read wait from the release. DRAM takes no write
       after the reset until a flush of the one record invalidated since,
       and the records written back before the reset are exported from DRAM
       unchanged.
     - Sections 2.2, 2.3 and 13.10, reset under traffic.
   * - ``ResetWithPorMidFrame``
     - ``rst_n`` and ``por_n`` together while both ports are in mid-frame.
       The rest of each open frame is taken as a new frame and ends in the
       fate the model gives it, with no reset cut.
     - Sections 2.2 and 4.4 for both resets.
   * - ``FirstCycleAccesses``
     - After ``rst_n`` alone and after ``rst_n`` with ``por_n``, a beat on
       each port, a register write and a register read offered before
       initialization ends must all be taken in its first cycle.
     - Section 2.3, first cycle after initialization.
   * - ``MasterReadyInReset``
     - The reset check of the watchdog also covers ``bready`` and ``rready``
       of both masters, at power-up, after ``rst_n`` alone and after
       ``rst_n`` with ``por_n``.
     - Section 3.4, outputs in reset and initialization.
   * - ``ResetEdgeLongFrames``
     - 1,518-byte frames at line rate on one port, with ``rst_n`` asserted
       300 ps (taken as a setup time) before the edge that takes a first
       beat and, in a second reset, a last beat, on each port in turn.
       ``tready`` must keep its value 100 ps after the assertion, be high at
       the first and second edges after it and low from the third edge
       through initialization. The frame open when ``tready`` falls is a
       reset cut, a frame that ends at those edges is lost uncounted, and
       the next frame is whole. A beat on each port and a register
       write and read offered before initialization ends are taken in its
       first cycle. Counters and ring entries are checked against the model
       after each reset.
     - Sections 2.2, 3.2 and 4.4, ``rst_n`` between clock edges.
   * - ``ResetEdgeOneBeatFrames``
     - The same with 60-byte frames, with ``rst_n`` before the edge of a
       beat and before the edge after a gap in which a frame is queued.
     - Sections 2.2 and 4.4, one-beat frames at the reset edge.
   * - ``ResetEdgeTwoBeatFrames``
     - The same with 100-byte frames, with ``rst_n`` before a first beat, a
       last beat and the edge after a gap. A frame whose first beat comes at
       the second edge is cut.
     - Sections 2.2 and 4.4, two-beat frames at the reset edge.
   * - ``ResetReuseFrameLimit``
     - ``MAX_FRAME`` is committed at 9,000 and, in a second round, at 200,
       and frames on both ports are checked against it before ``rst_n``.
       After the reset a 1,518-byte frame on each port passes its checks and
       a 1,519-byte frame is oversize, first under the reset value in force
       and then after a commit of the default action alone, which copies the
       shadow reset value. ``ERR_OVERSIZE`` counts two frames per port.
     - Sections 2.2, 4.2 and 11.3, the frame length limit after a reset in
       use.
   * - ``ResetReuseSettings``
     - ``CUCKOO_DEPTH`` 1, ``SCAN_INTERVAL`` 9 and both timeouts with high
       words are in force, and the scan runs, when ``rst_n`` comes. With no
       commit afterwards, an add whose only path has 8 moves behind a full
       stash is placed and one with 9 moves fails. A commit that leaves
       ``SCAN_INTERVAL`` and the high words alone then enables a scan of
       eight due records, whose checks must come 64 cycles apart (within 3
       cycles).
     - Sections 6.4, 9.4 and 11.3, settings in force after a reset in use.
   * - ``ResetReuseExactTable``
     - Exact rules and a whole-delivery default action are in use when
       ``rst_n`` comes. An add of an old key, a delete of another old key
       and a second add of the first key are rung from the first cycle after
       initialization. Frames of the old rules sent meanwhile take the reset
       default action. The commands must be fetched no earlier than 10,240
       cycles after the release and complete with done, not found and
       exists, and afterwards only the new rule matches. The model applies
       each of these commands when it completes.
     - Sections 2.3 and 7.1, the exact table after a reset in use.
   * - ``ResetReuseCommandRing``
     - ``rst_n`` comes while a doorbell of 20 commands is being fetched.
       After the ring is set up again, 24 adds, deletes, single-record
       exports, invalidates, a flush and a fence behind one doorbell must
       each be fetched once, in ring order and in bursts of at most four,
       and complete with the model's statuses in the order of section 13.9.
       ``CMD_HEAD`` ends at 24.
     - Sections 7.1 and 13.9, the command fetch after a reset in use.
   * - ``ResetReuseRecordPath``
     - All-miss traffic at line rate on both ports paces an export of 256
       records (at most four exports in 768 cycles), and ``rst_n`` comes
       with at least 32 DRAM reads outstanding. Without traffic, the first
       export of 128 records after the reset must complete within the limit
       of ``ExportRateQuiet`` (``1.1 n / R + 64 + 115`` cycles of its
       fetch). A burst of 192 new flows at line rate, each with its own
       record, must then miss on every record, and after a flush every
       record in DRAM equals the model.
     - Sections 9.5 and 13.10, range pacing and the miss trackers after a
       reset in use.
   * - ``ResetReuseDeliveryQueue``
     - 144 frames to one ring are offered while both host write channels
       stall, at power-up and again after an ``rst_n`` that came while 30
       deliveries to each of four rings waited behind the stalled host. The
       deliveries accepted after the reset must equal those at power-up and
       be at least 124 (the 128 queue entries less the four kept), and once
       writes resume every frame is delivered and equals the model.
     - Sections 8.5 and 9.6, the entry queue after a reset in use.
   * - ``WholeDelivery64``
     - Whole delivery of 60-byte frames on both ports at line rate, 2,000
       cycles, every entry checked, no overload drop.
     - host-write-rate.
   * - ``WholeDelivery69``
     - The same with 65-byte frames, two beats each.
     - pbuf-read-conflict, worst-frame-figure.
   * - ``NoOverloadAllMiss``
     - 3,000 cycles of 60-byte frames on both ports at line rate, each frame
       a NetFlow update of its own record spread over 65,536 indices, with
       an export and a cache flush issued during it. After a final flush
       every touched record in DRAM must equal the model.
     - replay-slot, data-bank-conflict, no-overload target, tracker
       occupancy with all 64 trackers busy.
   * - ``NoOverloadSweep``
     - The same run from reset with consecutive records, so that every set
       is visited in order with the same victim way. It runs with the long
       runs only, to keep CI within its time.
     - data-bank-conflict.
   * - ``HeavyFlows``
     - Sixteen flows at line rate on both ports, each frame updating its
       own flow's record with one of the four instructions. After a flush
       the records in DRAM and their exports must equal the model.
     - data-bank-conflict (hot lines), back-to-back updates of one record.
   * - ``FullSetFlows``
     - Sixteen flows at line rate whose records are 1,024 apart, so that
       they share one set when the set is taken from the low index bits.
       Overload drops are allowed. Every record must be a NetFlow fold of
       some of its flow's frames, the counters must agree with the records,
       and fence and flush must complete.
     - full-set-deadlock.
   * - ``RuleUpdateRate``
     - 2,000 rules, then one add or delete every 16 cycles under full
       lookup traffic on both ports with ``rx_port`` masked out of the key,
       so that a rule moved by a displacement is hit from both ports.
     - table-op-starvation, stale-cuckoo-path, cuckoo-path-revisit,
       completion-latency, rule update target.
   * - ``CompletionLatencyAllMiss``
     - The traffic of ``NoOverloadAllMiss`` (60-byte frames on both ports at
       line rate, each a NetFlow update of its own record spread over
       65,536 indices, 115-cycle DRAM) for 3,000 cycles, with one exact add
       or delete every 16 cycles at 2,000 rules. The rules of the traffic and
       filler rules are added first with at most four commands open, so that
       no add waits for a command slot. Every completion status is checked
       against the model and every completion against its bound by the
       shared check, fewer than 1 % of the adds may fail, no frame may be
       dropped for overload, and after a fence and a flush every record the
       traffic updated must equal the model in DRAM. The long run has
       20,000 cycles at 34,816 rules (85 %).
     - Section 7.7, completion latency target, no-overload target.
   * - ``DisplacementBothPorts``
     - Rule sets built from the hash matrices so that one add has a single
       displacement path, of one to eight moves at ``CUCKOO_DEPTH`` 8, with
       a target flow's rule first, last or in the middle of it. The flow's
       60-byte frames arrive on both ports in the same cycles at line rate
       from before the add is fetched until after it completes. Every frame
       must hit the exact rule (a wildcard rule and the default action would
       deliver a miss), its record must count every frame once, and the
       add must complete within 64 cycles plus 64 per move.
     - Corner case of a displacement moving a flow hit from both ports,
       completion-latency.
   * - ``StashAddBothPorts``
     - The same with a path of nine moves, so that the add finds no path
       within the depth and goes to the stash without a move.
     - Section 6.4, completion-latency.
   * - ``RuleCommandsBehindExport``
     - An export of 4,096 records, one in 16 of them not empty, followed in
       one doorbell by an exact add and an exact delete, under line-rate
       lookups on both ports that update 32 other records. Both rule
       commands must complete within 64 cycles of their fetch.
     - Section 13.9, completion-latency.
   * - ``RuleRace1`` to ``RuleRace3``
     - Three fixed seeds of about 140 commands in batches of one to four
       under traffic on both ports at 60 to 95 % of line rate: exact adds
       and deletes on ten keys, wildcard adds and deletes on three indices,
       fences, flushes and record ranges over the records the traffic
       updates. Three of the keys carry displacement chains of one to three
       moves. Every delivered action is a trim whose channel and length name
       the command that set it, and the only action that delivers nothing is
       the record of a flow fed from one port. The model applies each rule
       command at its completion, which section 13.9 makes the order of
       effect, and checks status, place and moves. Each frame must show an
       outcome of the table after *j* effects, where *j* is at least the
       number of completions read before its first beat, lies below the
       effect of every rule command fetched after its last beat, and never
       falls along a port. Inside that range the lookup cycle is not
       known, so the test checks membership in the outcomes it allows.
       Export images must be explained by placing each record operation,
       in ring order, among the record's updates no later than the
       command's completion, and DRAM must hold the final images after the
       last flush. Each rule command must complete within 64 cycles plus 64
       per move of the later of its fetch and the completion of a fence or
       an older command on its own rule.
     - Sections 13.1, 13.4 and 13.9, completion-latency.
   * - ``WildcardWritesLineRate``
     - 24 wildcard adds and deletes of one rule, one at a time, while its
       flow sends 60-byte frames at line rate on both ports. Each frame is
       held to the bounds of section 13.1 for the one write in flight.
     - Section 13.1.
   * - ``DeleteFenceExportReset``
     - Six rounds of an exact add of a flow's record rule, line-rate frames
       of the flow on port 0 while port 1 updates eight other records, then
       a delete, a fence and an export-and-reset of the record in one
       doorbell. Each export must equal the reset record folded with exactly
       the frames that matched the rule in its round.
     - Section 13.7.
   * - ``AddBehindFourRecordCommands``
     - Four invalidates of 2,048 records each and an exact add in one
       doorbell under line-rate lookups on both ports. The add must
       complete within 64 cycles of its fetch. ``AddBehindThreeRecordCommands``
       is the same with three ranges.
     - Section 13.9, completion-latency.
   * - ``ExportCreditQueueFull``
     - Four exports of 16 records to a 1 MB ring while a burst of 1,000-byte
       whole deliveries to the same channel waits on host writes with 60 %
       ready gaps and B latency of 200 to 400 cycles. The ring has room
       throughout, so every export must complete with done and send all its
       entries.
     - Section 9.6.
   * - ``ParserStacks``
     - Two MPLS labels (one case behind a VLAN tag), three IPv6 extension
       headers (with AH, with a first fragment and with a later fragment),
       and IPv6 stacks whose Hop-by-Hop, UDP or TCP header ends past byte
       256, on both ports. Each frame hits an exact rule on its key and is
       delivered as a parsed-header entry, then misses after a delete and
       goes to the default whole delivery. scapy dissects past the parse
       window, so the keys of the truncated stacks come from the byte walk
       and are checked against keys written out by hand.
     - Sections 5.1 to 5.3, two labels, three extension headers and the
       ``truncated`` flag.
   * - ``RingEnds``
     - Rings of 4 KB whose ``HEAD`` is written near the end while they are
       disabled, so that trimmed entries of 1 to 20 units, header entries
       and export entries are split at the ring end. Seven completions from
       unit 254 of a 4 KB completion ring. A 4 KB ring held full by whole
       deliveries from port 1, with one entry that fills it exactly, then
       freed and filled past its end.
     - Sections 8.1, 8.5 and 11.6, ring full from port 1.
   * - ``ExportRingFull``
     - An export of 64 records into a 4 KB ring whose ``HEAD`` the host
       never moves. The ring takes 51 entries of five units and keeps one
       unit free, and the command completes with ring full and a count of
       51.
     - Sections 7.6 and 8.1, an export that finds its ring full.
   * - ``ExactInsertFail``
     - Keys solved from the hash matrices to share one slot tuple fill the
       four ways and the eight stash entries in order. The next add
       completes with insertion failed and info 0, and an add of a stash
       key with exists. A delete frees stash entry 2, the failed key takes
       it, and the next add fails again. Frames on both ports hit the held
       keys and miss the failed ones.
     - Section 6.4 steps 5 and 6, ``INSERT_FAIL``.
   * - ``ContestedAdds``
     - Twelve rules on one closed slot tuple fill its slots and the stash.
       Then, in one doorbell, an add whose only path has eight moves and ends
       in the only free slot of a second add. Two outcomes are allowed: ring
       order (the chain moves and the second add fails), or the second add
       first (it takes the slot, and the first plans again and fails).
       Frames on both ports hit the 25 held rules and miss the failed one,
       and ``INSERT_FAIL`` is 1. Every completion of the test, the set-up
       adds included, must come within 64 cycles of its fetch plus 64 per
       move it reports.
     - Section 13.9, stale-cuckoo-path, completion-latency.
   * - ``ContestedDelete``
     - The same rule set with the stash full, and a delete of the third
       rule on the path in place of the second add. The add completes with
       eight moves in ring order, or with two when the delete takes effect
       first. Frames on both ports hit every held rule and miss the deleted
       one. Latency is checked as in ``ContestedAdds``.
     - Section 13.9, stale-cuckoo-path, completion-latency.
   * - ``WritesBehindBacklog``
     - Six rounds, alternating a wildcard add and an exact add of one flow's
       rule. Both ports send a burst of 40 or 56 one-beat frames of the flow
       back to back, which fills the descriptor queues faster than the merge
       empties them, and the command beat is held on R until 12, 26 or 40
       cycles into the burst. The frame whose last beat came one cycle
       before the fetch must exist on both ports, at least 8 descriptors
       must still be queued at the fetch (frames ahead of it less the cycles
       since the first of them), and every frame ahead of the fetch must
       show the default action. Frames that start after the completion is
       read must show the new rule, and no port may return to the default
       after a frame saw the rule. Fetch and last beats are stamped by one
       monitor, so the one-cycle distance is exact.
     - Section 13.1 with queued descriptors.
   * - ``StashChurn``
     - 2,000 rules, then an add or delete every 16 cycles for 3,000 cycles
       under lookups at full rate on both ports. The first eight are adds of
       keys solved onto four slots that hold rules, which fill the stash
       (a way with no rule first gets one on a slot whose lower ways are
       taken). Each of them must be placed in the stash, or one must search
       a path, which shows the stash full. A quarter of the deletes name a
       rule reported in the stash.
       Every completion must meet its own latency bound, fewer than 1 % of
       adds may fail, and no stable flow may miss its rule. The stash is
       followed from the add completions. An add placed in an entry still
       held by an undeleted key shows a move out, and a delete of a key
       reported in the stash frees its entry. An add that searched a path or
       failed while an entry was surely free, or that took an entry above a
       surely free one, breaks steps 2 and 3 of section 6.4. The entries
       known held, placements, moves out and path searches are reported per
       2,000 cycles.
     - Section 6.4, stash-move-latency, replan-latency, completion-latency,
       rule update target with the stash full.
   * - ``SlowHostExports``
     - All-miss NetFlow traffic of 60-byte frames on both ports at line rate
       for 3,000 cycles, with ``wready`` high on one cycle in four. A timeout
       scan at one check per cycle over 512 records that are all due exports
       into a 4 KB ring, and an export-and-reset of 256 records runs into
       another. Software holds both heads until half the traffic has passed, so
       both rings fill. Every export must equal the model's image. Every
       timeout record must be exported exactly once, and ``EXPORT_RETRY`` must
       be at least the number of records exported after one of higher index.
       The export-and-reset completes with done or ring full as its count says,
       and a second export of the range must send every record, so that a
       record that missed keeps its image. No frame may be dropped for
       overload, and after a flush every traffic record in DRAM must equal the
       model.
     - Sections 9.4, 9.6 and 13.8 with a slow host, no-overload target.
   * - ``HostWriteStall``
     - All-miss NetFlow traffic on both ports at line rate for 4,000 cycles, a
       timeout scan at one check per cycle over 512 due records and an export
       of 512 records, into 1 MB rings. Once entries of both have been read,
       ``awready`` and ``wready`` stay low for 1,000 cycles. ``AGGREGATED``
       must rise during the stall by at least the frames whose last beat came
       in it up to 300 cycles before its end, no frame may be dropped for
       overload, every export must equal the model, and after a flush every
       traffic record in DRAM must equal the model.
     - Sections 9.6 and 13.8 with a stalled host, no-overload target.
   * - ``NoOverloadDirtyCache``
     - An invalidate of records 0 to 8,191 fills every line of the cache
       valid and dirty with no DRAM access. Then 3,000 cycles of 60-byte
       frames on both ports at line rate, each a NetFlow update of its own
       record outside that range, so every access misses and every miss
       writes back. No frame may be dropped for overload, the hit and miss
       counters and the DRAM reads and writes must match one dirty eviction
       per miss, and after a flush every record in DRAM must equal the
       model. Outstanding DRAM reads and writes and the read lifetime are
       measured at the DRAM port, and the peaks must stay within 64 each.
     - room-check-throughput, no-overload target with dirty victims.
   * - ``NoOverloadDirtyCacheExport``
     - As ``NoOverloadDirtyCache``, with an export of 64 records and a
       cache flush issued 256 cycles into the traffic.
     - room-check-throughput, room-rule-starves-commands.
   * - ``BacklogRuleWrites``, ``BacklogRuleLatency``
     - A wildcard add and an exact add fetched on consecutive beats, each one
       cycle after a frame's last beat on both ports, behind at least 13 and
       41 queued descriptors. The one-beat frames of the bursts arrive
       faster than line rate. The frame before the fetch is classified
       without them and the frames after with them. ``BacklogRuleLatency``
       runs the first round alone.
     - Sections 7.7 and 13.1, backlog-barrier-latency.
   * - ``BurstFetchLatency``, ``AddBehindFence``, ``InsertFailLatency``
     - Sixteen adds and then sixteen deletes fetched in one burst, a fence
       and an add in one doorbell under line-rate record traffic, and the
       adds of ``ExactInsertFail``, each completion checked against its
       bound by the shared latency check of the testbench.
     - Section 7.7, burst-fetch-latency, failed-search-latency.
   * - ``MovesOfWaitedCommands``
     - Three rounds, with the stash full, of an exact add whose only path
       has two moves, followed in one doorbell by a modify of its key, a
       fence and an add of another key. The bound of the modify counts the
       add's moves because it waits for the add by its key, and the bound of
       the add behind the fence counts them because the add is ahead of the
       fence. Each must be counted, and each completion must meet its bound.
     - Section 7.7, the moves of waited commands.
   * - ``StashChurnBounds``
     - ``StashChurn`` with its checks, an opening in which the stash is
       shown full, the four adds that close a slot tuple on the empty table
       before the fill, and the stash occupancy bounded from the
       completions. The latency of the commands after the table fill is
       reported apart.
     - Rule update target, section 6.4.
   * - ``SearchChurn``
     - Random IPv4 UDP keys, whose upper hash bits are solved to zero in
       every way so that each key and every rule it can displace stay in
       the first 640 slots of each way. Twelve rules on one closed slot
       tuple of that region fill four slots and the stash, and the region
       is then filled to 85 % (2,176 rules) with at most four adds open.
       Both ports look up 512 stable rules at line rate under ``KEY_CTRL``
       3 while an add of a new key and a delete of a live one alternate
       every 16 cycles for 3,000 cycles, at a ``CUCKOO_DEPTH`` of 8 and a
       host read latency of 2 to 6 cycles. With the stash held full, an add
       that finds its four slots taken must search a path. An add that fails
       in the fill is replaced by an add of a new key, so that the table
       holds its full load. Every status must agree with the model and
       every completion must meet its bound, at least one add must search,
       fewer than 1 % of adds may fail and no frame may be dropped for
       overload. Lookups of stable, live, deleted and failed keys and of the
       closed tuple then check the table. The long run fills the whole
       table to 34,816 rules with random keys and no closed tuple, and runs
       10,000 cycles. ``SearchChurnSeed20262227`` and the three classes after
       it are the same long run on other seeds.
     - Section 7.7 with searching adds, rule update target.
   * - ``SearchChurnRecords``
     - The long run of ``SearchChurn`` at 34,816 rules for 8,000 cycles,
       with a NetFlow record on every rule, the all-miss traffic of
       ``NoOverloadAllMiss`` in place of the stable lookups and 115-cycle
       DRAM. Fewer than 1 % of adds may fail. After a fence and a flush
       every record the traffic updated must equal the model in DRAM.
     - Section 7.7 with searching adds, no-overload target.
   * - ``ReducedSearchChurn``
     - ``SearchChurn`` on the exact table of the layout runs, four ways of
       256 slots and four stash entries. The design is built with
       ``NFM_REDUCED_PARAMS`` of ``syn/config.mk``, sharing the build of the
       reduced top-level test, and the model takes the same sizes. The table
       is filled to 85 % (870 rules), led by a closed slot tuple that holds
       its four slots and two stash entries, and then random IPv4 UDP keys.
       Adds whose slots are taken share the two other stash entries, so
       some are placed in the stash and some must search. The closed rules
       must take their six places, and the churn runs for 5,000 cycles
       under the checks of ``SearchChurn``. The long run has 20,000 cycles,
       and ``ReducedChurnSeed20264230`` and the three classes after it are
       the same long run on other seeds.
     - Section 7.7 with searching adds at the layout size, rule update target.
   * - ``StashDeleteAdd``
     - A closed slot tuple holds four rules and the stash eight more, so
       no rule can move. In twelve rounds a delete of one stash rule is
       followed 0 to 24 cycles later by an add of another key of the
       tuple. The add moves nothing and must complete within 64 cycles of
       its fetch. In ring order it is placed in the freed entry, after the
       delete's completion. It may instead take effect first and fail, and
       the delete must then complete after it. Lookups on both ports of
       every key of the test check the table at the end.
     - Section 6.4 step 3, sections 7.7 and 13.9.
   * - ``InsertFailPlaces``
     - Ten closed slot tuples at random indices. For each, the stash is
       emptied and filled with rules of the tuple, and an add of another
       key of the tuple must complete with insertion failed and info 0
       within 64 cycles of its fetch. ``INSERT_FAIL`` must be 10, and
       lookups of rules of every tuple and of the failed keys check the
       table.
     - Section 6.4 step 6, section 7.7, failed-search-latency.
   * - ``FreedWaySlot``
     - A closed slot tuple holds four rules and the stash eight more. In
       twelve rounds a delete of one of the four way rules is followed 0
       to 24 cycles later by an add of another key of the tuple. Each
       outcome must be that of the model's section 6.4 on one of the
       tables the add can meet. Taken after the delete, the add is placed
       in the freed slot with no move, or in the stash entry of a rule
       that a stash move carried into that slot first, and it completes
       after the delete. Taken first, it fails and completes before the
       delete, and a further add closes the tuple again. Both completions
       must meet their bound, and the model's rules must equal those of
       the rounds. Lookups on both ports of every key of the test check
       the table at the end.
     - Section 6.4 steps 2 and 6 and stash moves, sections 7.7 and 13.9.
   * - ``FreedPlacesLineRate``
     - The rounds of ``StashDeleteAdd`` and ``FreedWaySlot`` at each of
       their twelve delays, 24 in all, while both ports send 80-byte
       frames at line rate, starting in the same cycles, that look up the
       tuple's rules under ``KEY_CTRL`` 1. The two rules of a round leave
       the lookups before its delete is submitted and return once both
       completions have been read, so that every frame has one expected
       outcome, and the rules that a stash move carries stay in them.
     - Sections 6.3, 6.4, 7.7 and 13.9 under traffic.
   * - ``InsertFailLineRate``
     - ``InsertFailPlaces`` on five closed slot tuples while both ports
       look up the tuples' rules, the deleted stash rules and the failed
       keys at line rate. Each failed add must complete with insertion
       failed and info 0 within 64 cycles of its fetch, and
       ``INSERT_FAIL`` must be 5.
     - Section 6.4 step 6, section 7.7, failed-search-latency.
   * - ``ChainFailAlone``
     - A closed slot tuple holds four rules and the stash the others of
       the tuple, at ``CUCKOO_DEPTH`` 8. Three chains of eight rules lead
       by eight moves from a slot X in way 0, 1 and 2 to a free slot in
       way 3. Each chain rule has its other two slots in the tuple, and the
       first one's next slot lies in a way that the walk from X does not
       take, so every walk turns into the tuple and none follows the
       chain. An add on X and the tuple's slots in the other ways must
       complete with insertion failed and info 0, as the model gives,
       within 64 cycles of its fetch. ``INSERT_FAIL`` must be 3, and
       lookups on both ports of every rule and failed key check the
       table. The test also runs at the layout size on the build of the
       reduced top-level test.
     - Section 6.4 steps 4 and 6, section 7.7, failed-search-latency.
   * - ``ChainFailBeside``
     - ``ChainFailAlone`` with an add fetched 0 to 24 cycles after each
       failed add, at delays of 0, 4, 8, 12, 16, 20 and 24 cycles for
       each chain. That add has its own slot in way 0, held by a rule
       whose way 1 slot is free, so walk 0 places it after one move. Its
       outcome must be that of the model and its completion must meet its
       bound of 128 cycles. ``INSERT_FAIL`` must be 21.
     - Section 6.4 steps 4 to 6, section 7.7, failed-search-latency.
   * - ``ChainFailTraffic``
     - ``ChainFailAlone`` while both ports look up random held rules at
       40 % of line rate under ``KEY_CTRL`` 1.
     - Section 6.4 step 6, section 7.7 under traffic.
   * - ``ChainFailTrafficBeside``
     - ``ChainFailBeside`` under the lookups of ``ChainFailTraffic``.
     - Section 6.4 steps 4 to 6, section 7.7 under traffic.
   * - ``DeleteWithFillHeld``
     - A record rule hit from both ports, whose record's only fill is held
       for 1,500 cycles. A delete and a fence in one doorbell complete
       while the fill is still out, and the frames sent after them go to the
       default action. The export after the fill must equal the prior DRAM
       image folded with exactly the frames from before the delete.
     - Section 13.3, corner case of a rule deleted with a miss outstanding.
   * - ``ExportResetOnHeldChain``
     - Updates wait on a held fill, and a fence completes before the fill
       returns. An export-and-reset fetched behind it, more than 65 cycles
       before the fill returns, races more frames of the flow. Its image
       must hold every update ahead of the fence and a prefix of the racing
       ones, and the rest must land on the reset record.
     - Sections 13.4 and 13.7, corner case of an export-and-reset racing an
       update waiting in a tracker chain.
   * - ``FlushWithFillHeld``
     - A flush fetched while fenced updates wait on a held fill.
       ``STATUS.flush_busy`` is set while it waits, the write-back's B
       response comes before the completion, and DRAM then holds the record
       with every update.
     - Sections 7.5 and 13.6.
   * - ``InvalidateOnHeldChain``
     - An invalidate fetched behind fenced updates on a held fill, more
       than 65 cycles before the fill returns. The record must export
       nothing afterwards, and after two more pairs of frames and a flush
       the export and DRAM must hold those updates on a zero record only.
     - Sections 9.3 and 13.4.
   * - ``TimeoutCheckOnHeldChain``
     - A record whose DRAM image is long inactive gets fenced updates on a
       held fill. Timeout checks every 8 cycles from before the fill
       returns must find it active, so there is no timeout export, and the
       record must then equal the prior image with every update.
     - Sections 9.4 and 13.4.
   * - ``KeyMasksAndDefaultAction``
     - Under ``KEY_CTRL`` 3 the same IP packet with two VLAN IDs on both
       ports hits one exact rule, delivered as parsed headers with the
       unmasked VLAN, and rules whose key sets a masked field never match,
       in the exact table or the wildcard rules. Under ``KEY_CTRL`` 0 only
       the rules naming the port and VLAN match. ``DEFAULT_ACTION`` kinds 5
       and 7 drop.
     - Sections 5.3, 5.4, 6.1 and 6.2.
   * - ``MaxFrameAtFirstBeat``
     - 12,000-byte frames in transfer from before a ``COMMIT`` write of a
       new ``MAX_FRAME`` until after the commit has completed, raising the
       limit from 1,518 to 14,000 and lowering it back. Each is checked
       against the old value, and the next frame against the new one.
     - Sections 4.2 and 11.4.
   * - ``CompletionRingFull``
     - 320 commands behind a 4 KB completion ring whose ``HEAD`` software
       holds. After 255 completions ``TAIL`` and ``COMMANDS`` stay at 255
       for 3,000 cycles, and every command completes once after the head
       moves. With the ring disabled, 40 more commands write nothing and
       ``TAIL`` equals ``HEAD`` until it is enabled again.
     - Sections 7.7, 8.5 and 13.8, completions never dropped.
   * - ``DramFillsOutOfOrder``
     - Invalidates make every line of 64 cache sets dirty. Record traffic
       of all four instructions on both ports then misses in those sets and
       evicts dirty lines, while DRAM
       answers each read after 20 to 400 cycles, out of issue order, with
       ready gaps of 30 % on AR, AW and W and write responses of 20 to 300
       cycles. At least 50 reads must overtake an older one, and after a
       flush every touched record in DRAM must equal the model.
     - Section 10, responses in any order, DRAM backpressure.
   * - ``MissDuringWriteBack``
     - Twelve flows whose records share cache set 77, sent round robin with
       write responses of 200 to 500 cycles, so that at least 20 frames
       meet their own record's write-back in flight. DRAM must see one
       transaction per record at a time, and after a flush the records in
       DRAM and their exports must equal the model.
     - Sections 10 and 13.12.
   * - ``HotRecordSetContention``
     - One flow sends back-to-back 60-byte frames on both ports for 20,000
       cycles, every frame a NetFlow update of one record that is not cached
       at the start. Other records of its cache set (record index bits 9:0)
       are used beside it. A timeout scan checks one due record every four
       cycles and moves to the next record of the set once that one has been
       exported. Every 1,000 cycles twelve records of the set are exported or
       exported and reset in one doorbell, and the doorbell at 10,000 cycles
       also exports and resets a range of 1,025 records, two of them on the set
       and one on every other set, which the later commands queue behind.
       Every export entry and completion must equal
       the model. A watchdog fails the test when a completion has not arrived
       20,000 cycles after its submission plus 256 cycles for each record of
       the command and of the record commands still open ahead of it, or a
       timeout export 20,000 cycles after the commit that moved the scan to
       its record. The hot record must equal its prior image folded with
       exactly as many of its frames as the counters show aggregated, and
       after a flush every record of the test in DRAM must equal the model.
       Overload drops are reported, not asserted.
     - Sections 9.4, 9.5, 13.4, 13.8 and 13.12, arrival of record operations
       on a contended set.
   * - ``HotFlowAfterBriefScan``
     - The same flow for 3,000 cycles while a timeout scan checks one record
       of another set every 16 cycles for the first 400 cycles, with both
       timeouts 0. The record path is offered at most 0.58 operations per
       cycle, so no frame may be dropped for overload.
     - Sections 9.2 and 9.6, updates of one record at line rate.
   * - ``CommandFieldsAndIpv4Prefix``
     - Every opcode with random flags, reserved bytes, unused fields and
       unlisted action bits, with the outcomes and deliveries of clean
       commands. IPv4 wildcard adds with a prefix of 33, 96 or 128 complete
       with bad argument and write no rule.
     - Sections 6.1, 6.5, 7.2 and 7.3.
   * - ``ResetClearsState``
     - Rules, settings, ring traffic, interrupts and a host write error,
       then ``rst_n`` alone. Every register of section 11 reads its reset
       value, all counters are 0 and ``irq`` is low. Once the exact table
       clear has ended, the frames of the old exact and wildcard rules take
       the reset default action and a 2,000-byte frame is oversize.
     - Sections 2.2 and 2.3, what ``rst_n`` resets.
   * - ``RingInterruptsAndDisable``
     - Deliveries to five rings set their ``IRQ_STATUS`` bits, and
       ``irq[16:0]`` equals ``IRQ_STATUS`` and ``IRQ_ENABLE``. A W1C write
       clears its bits only. A disabled delivery ring takes no write, keeps
       its tail, raises no interrupt and counts its frames in
       ``RING_FULL``, and takes entries again when enabled.
     - Sections 3.6, 8.5 and 11.8.
   * - ``UnknownCodesAndReinit``
     - Records in DRAM with codes 5 to 245, a counted packet and old times.
       An export of them sends nothing and completes with info 0, and a
       timeout scan with both timeouts at 1,000 ns exports none of them.
       Updates then re-initialize them, and records whose channel or
       instruction differs from the rule's, and the exports equal the model.
     - Sections 9.2 and 9.3.
   * - ``CuckooDepthClamp``
     - With the stash full, adds whose only displacement path has 1, 2, 8
       and 9 moves. At a ``CUCKOO_DEPTH`` of 0 the one-move add is placed
       and the two-move add fails, and at 15 the eight-move add is placed
       and the nine-move add fails.
     - Section 6.4, the depth clamp in use.
   * - ``ReceiveReadyOverloadAndReset``
     - Both ports at line rate while the host write channels stall for 1,500
       cycles, so that frames are dropped for overload, then ``rst_n`` with
       both ports in mid-frame and traffic running on. Both ``tready``
       outputs are sampled in every cycle. They must be high throughout
       operation, low in reset after the second edge that follows the
       assertion of ``rst_n`` and raised together within 300 cycles of the
       release. Every entry must equal a frame sent, and ``RX_FRAMES``,
       ``ERR_RESET_CUT`` and the fate identity must agree with the frames
       seen.
     - Section 3.2, no flow control toward the wire.
   * - ``ReceiveReadyThroughPorAlone``
     - ``por_n`` alone for 6 and 20 cycles with both ports in mid-frame.
       ``tready`` must stay high in every cycle.
     - Sections 2.2 and 3.2 for ``por_n`` alone.
   * - ``HeadWriteOnTailUpdate``
     - A 4 KB ring holds 30 entries of eight units that software has read
       and not released. The B response of one more entry is held, then
       released together with a ``HEAD`` write that frees the 30, at 21
       measured distances of -10 to 10 cycles between the B handshake and
       the register write. ``HEAD`` must read back the value written,
       ``TAIL`` must pass the entry and set its interrupt, and 29 further
       entries, which fit only under the new head, must all be delivered.
     - Section 13.13, a ``HEAD`` write and a tail update in one cycle.
   * - ``HeadWriteOnSpaceCheck``
     - A 4 KB ring holds 31 entries of eight units that software has read and
       not released, so one more fits only after a ``HEAD`` write that frees
       them. A frame on port 1 that needs the freed space starts 100 to 0
       cycles before that write is offered, in steps of four cycles and then
       cycle by cycle around the step where its outcome changes. Each must be
       delivered whole or counted in ``RING_FULL``, the early ones dropped and
       the late ones delivered, and no entry may be overwritten or written
       twice.
     - Section 13.13, a ``HEAD`` write and a space check in one cycle.
   * - ``RingEnableTiming``
     - 60-byte frames at line rate on both ports to one ring, which software
       disables and enables again 600 cycles later. Entry headers are taken
       from the host writes, and the ring keeps every entry written across
       the disable. Each port must switch from delivered to dropped and back
       once. A frame whose last beat comes in or after the cycle of the
       enable's first ``BVALID`` must be delivered, and one from the
       disable's first ``BVALID`` on must be dropped unless it lies in the
       switch back. An export to a disabled ring completes with ring full
       and info 0, and sends every record once the ring is enabled.
     - Sections 9.6, 11.6 and 13.13, ``CTRL.enable`` timing.
   * - ``CommandRingDisable``
     - Five commands run, then ``CMD_CTRL.enable`` is cleared. ``CMD_HEAD``
       must return to 0, and three commands written from the base with a
       doorbell while the ring is disabled must not be read for 1,000
       cycles. Once the ring is enabled they must be read from the base and
       complete once each.
     - Sections 7.1 and 11.6, the command ring disabled and enabled again.
   * - ``RingDisableKeepsEntries``
     - Five frames of 60 to 300 bytes on both ports delivered whole to ring
       5 (``TAIL`` 67, ``HEAD`` 0) and four fences behind one doorbell
       (completion ``TAIL`` 5 over ``HEAD`` 1), nothing consumed. Both rings
       are disabled, and 200 cycles later both tails and heads must be
       unchanged.
     - Sections 11.6 and 12, a disabled ring keeps its entries.
   * - ``RingDisableInFlight``
     - The same rings, then two deliveries and a fence decided while the
       host write channels are held, and both rings disabled before any of
       them is written. Once the host takes writes, the tails must move over
       all three entries, which are checked against the model.
     - Sections 11.6 and 13.13, entries decided before a disable.
   * - ``RingEnableAgain``
     - The same rings disabled. Two frames to ring 5 are counted as ring
       full and a fence waits. Enabled again without a ``BASE`` or ``SIZE``
       write, the next entries of both rings follow the last ones.
     - Section 11.6, enable without a restart.
   * - ``RingRestartAtHead``
     - The same rings disabled, with ``SIZE`` written (ring 5 to 128 KB,
       ring 16 unchanged) and ``HEAD`` set to 1,000 and 300. The tails must
       not move before the enable, equal ``HEAD`` right after it and raise
       no interrupt. The first entries must go to the ``HEAD`` offsets.
     - Section 11.6, restart after a ``SIZE`` write.
   * - ``CompletionAheadOfBursts``
     - Six rounds in which the host write channels stall while 0 to 20
       frames to two rings and exports of up to 24 records wait, and a
       wildcard add is fetched and completes behind them. When the channels
       open, the completion burst must be the first or the second burst
       taken on AW.
     - Section 8.4, completion priority between bursts.
   * - ``CommitWritesWhilePending``
     - An export of 600 records fills the entry queue behind stalled host
       writes, and 30 frames on each port then hold a commit. While it is
       pending, two shadow writes are each followed by a ``COMMIT`` write,
       and one more shadow write is made. The ``COMMIT`` writes must respond
       within 16 cycles, and ``COMMITS`` and the in-force copy must not change
       while the first commit is held. Afterwards ``COMMITS`` must have risen
       by exactly two and the in-force copy must hold every shadow write,
       the last one included.
     - Section 11.4, ``COMMIT`` writes during a pending commit.
   * - ``CheckPriorityPairs``
     - Frames on both ports that fail two or three checks at once (a MAC
       error with malformed keep, oversize or runt, malformed keep with runt
       or oversize, and keep zero in a one-beat frame), 50 and 60 bytes under
       a ``MAX_FRAME`` of 40, and 16,383, 16,384, 16,484 and 65,600 bytes
       under a ``MAX_FRAME`` of 16,383. The error counters of each port must
       step under the first cause of the table only, and the 16,383-byte
       frames are delivered whole.
     - Section 4.2, check priority and the 16,383-byte limit.
   * - ``ChecksAheadOfOverload``
     - 500 frames per port at line rate, one in five failing the MAC, keep,
       runt or oversize check under a ``MAX_FRAME`` of 100, while the host
       write channels stall for 1,200 cycles. Every errored frame must be
       counted under its own cause, every good frame must be delivered or
       counted as overload, and each port must drop frames for overload.
     - Section 4.3, check failures ahead of overload.
   * - ``ErrorFramesFreeCells``
     - 480 frames of 1,664 bytes back to back on both ports, oversize on port
       0 and with a MAC error or malformed keep on port 1, which is 1.5 times
       the 512 KB packet buffer. Then 48 whole deliveries of 1,000 bytes at
       line rate must all be delivered.
     - Section 4.2, cells of a failed frame freed.
   * - ``ResetCutTailWithErrors``
     - ``rst_n`` cuts a frame on each port whose tail carries a MAC error
       (port 0), or a keep hole and a last beat with a gap (port 1). Each
       tail counts once in ``ERR_RESET_CUT`` and in no other error counter.
     - Sections 4.2 and 4.4, reset cut first.
   * - ``MergeRoundRobin``
     - 32 one-beat frames per port, one per cycle on each port, delivered
       whole to one ring. The ring's entries, written in merged order, must
       alternate between the ports while both have frames queued.
     - Sections 4.5 and 8.4, round-robin merge.
   * - ``ParserEdgeHeaders``
     - 24 frames on both ports at the limits of the walk: wrong IPv4 and
       IPv6 versions, an IHL of 4 and a TCP data offset of 4, IPv6 past the
       frame end behind two tags and four labels, four labels to IPv4,
       0x8848, TCP, UDP and ICMP headers cut by the frame end or starting
       exactly at it, the 4-byte ICMPv6 header, Hop-by-Hop followed by No
       Next Header, tag priority bits, non-zero TOS and traffic class, and
       later fragments of TCP. The parsed-header fields and key of each case
       are written out from the rules and must agree with the model. Each
       key has an exact rule with header delivery.
     - Sections 5.1 to 5.4.
   * - ``TruncatedIpv4Options``
     - IPv4 headers with an IHL of 15 and of 12 that end past a 60-byte
       frame, delivered as parsed headers by the default action. The header
       is not parsed, so ``truncated`` is set and ``ipv4_options`` is clear.
     - Sections 5.2 and 5.4, options of a cut IPv4 header.
   * - ``RecordFieldLimits``
     - Eight records written into DRAM at the limits of their fields and
       updated through a record default action: packet and byte counts that
       wrap at 2^64, with first time taken again at a count of 0, the last
       first-flags byte of NetFlow Extended, TCP flag counters that wrap, TCP
       packets whose header is cut, malformed or a later fragment, and
       inter-arrival records with a sample count of 65,535, a gap of 5 s, a
       time stamp below last time and the tenth gap. Each model image is
       checked against the rules, and each export must equal it.
     - Sections 9.1 and 9.2.
   * - ``TimeoutScanEdges``
     - A due record is not exported under a ``SCAN_COUNT`` of 0. A range of
       six records from 2^20 - 3, at a ``SCAN_INTERVAL`` of 0, exports exactly
       its records and not the due records on either side. Timeouts of
       2^32 + 500,000 and 2^33 + 500,000 ns export only the records past them
       in 64 bits, and records with times ahead of *now* are not due.
     - Section 9.4, range, interval and 64-bit comparison.
   * - ``TimeoutScanRestarts``
     - Checks 300 cycles apart over due records. After a commit of a new
       ``SCAN_FIRST`` the exports, in the order of their time fields, start
       at the new first record, with at most one record of the old range
       checked after the commit. After the scan is disabled, two of its
       records get a packet and time moves on, and the exports after the
       scan is enabled again start at ``SCAN_FIRST``.
     - Section 9.4, walk order and restarts.
   * - ``TimeoutScanCountRestart``
     - Records that become due only when time jumps, checked 300 cycles
       apart. Five checks after the scan is enabled, a commit changes only
       ``SCAN_COUNT`` and time jumps past the timeout. The exports, in the
       order of their time fields, must start at ``SCAN_FIRST``, or one
       record later when that check was issued between the commit and the
       jump.
     - Section 9.4, restart on a change of ``SCAN_COUNT``.
   * - ``ErrorStatusAndInterrupts``
     - One error response on each AXI path in turn, first with SLVERR and
       then with DECERR, with ``IRQ_ENABLE[16]`` clear. ``ERR_STATUS`` shows
       only that path's bit, ``IRQ_STATUS`` bit 16 and ``irq[16]`` follow its
       ``ERR_ENABLE`` bit and no other, a write to ``IRQ_STATUS`` keeps the
       error part and the W1C clear of ``ERR_STATUS`` removes it. The
       completion part follows ``IRQ_ENABLE[16]``. Writes to counters are
       ignored and counter 63 reads 0.
     - Sections 11.7 and 11.8.
   * - ``ErrorResponseCounts``
     - The same steps, with ``HOST_ERROR`` and ``DRAM_ERROR`` read after
       each. Every error response, many cycles from any other, must count
       one.
     - Section 11.7, error counters.

The long runs are enabled by ``NFM_LONG=1`` and carry the pytest marker
``long``. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Size
   * - ``test_nfm_targets_long``
     - ``NoOverloadAllMiss``, ``NoOverloadSweep``, ``HeavyFlows``,
       ``FullSetFlows`` and ``HotSetMixed`` over 20,000 cycles, and
       ``RuleUpdateRate`` at 34,816 rules (85 % of 40,960 slots) over 20,000
       cycles.
   * - ``test_nfm_whole_delivery_long``
     - ``WholeDelivery64`` and ``WholeDelivery69`` over 20,000 cycles.
   * - ``test_nfm_rule_update_long``
     - ``RuleUpdateRate`` at 34,816 rules over 20,000 cycles on seeds
       20261222 and 20261223.
   * - ``test_nfm_commands_export_long``
     - ``RuleCommandsBehindExport`` with an export of 65,536 records.
   * - ``test_nfm_stash_churn_long``
     - ``StashChurn`` at 34,816 rules over 20,000 cycles.
   * - ``test_nfm_slow_host_long``
     - ``SlowHostExports`` over 20,000 cycles, with 4,096 timeout records
       and an export-and-reset of 1,024 records.
   * - ``test_nfm_stash_churn_bounds_long``
     - ``StashChurnBounds`` at 34,816 rules over 20,000 cycles.
   * - ``test_nfm_search_churn_long``
     - ``SearchChurn`` at 34,816 rules over 10,000 cycles.
   * - ``test_nfm_search_churn_seeds``
     - The same run on seeds 20262227, 20263227, 20264227 and 20265227,
       one simulation each.
   * - ``test_nfm_search_churn_records_long``
     - ``SearchChurnRecords`` at 34,816 rules over 8,000 cycles.
   * - ``test_nfm_reduced_churn_long``
     - ``ReducedSearchChurn`` at 870 rules over 20,000 cycles.
   * - ``test_nfm_reduced_churn_seeds``
     - The same run on seeds 20264230, 20265230, 20269230 and 20270230,
       one simulation each.
   * - ``test_nfm_export_rate``
     - ``ExportRateQuiet`` with an export of 65,536 records, from a doorbell
       rung after the exact table clear, which must take no more than the
       368,136 cycles of the same export before the entry queue reservations,
       and no more than the cycles that the trackers allow from its fetch to
       its completion write (below).

Every record of ``ExportRateQuiet`` holds data and misses, and no packet
traffic runs, so the export is limited by the miss trackers, the host write
port and the issue rate of the command. A miss holds its tracker for at least
the DRAM round trip of 115 cycles. Command operations wait at the record
arbiter while fewer than four of the 64 trackers are free, so at most 61
trackers serve the range at once. An export entry is 80 bytes and the host
master writes one 64-byte beat per cycle, and a record command issues at most
one operation per cycle. The rate that these allow is

``R = min(1, (64 - 3) / 115, 64 / 80) = 61 / 115 = 0.530 records per cycle``

and an export of *n* records must complete within ``1.1 n / R + 64 + 115``
cycles of its fetch, measured to the cycle in which the host takes the
completion entry. The factor 1.1 allows for the cycles in which a tracker is
held before its DRAM read and after its fill returns, which the specification
does not give. The 64 cycles are the fixed part of the record command bound of
section 7.7 of the specification, and the 115 cycles are the last fill. For
65,536 records the limit is 136,085 cycles (0.482 records per cycle), against
123,551 cycles at the rate *R* itself.

``HotSetMixed`` sends 60-byte frames at line rate on both ports. A tenth of
them belong to sixteen flows whose records share cache set 7, and every other
frame updates a record of its own, spread over 65,536 indices. It reports the
overload drops, how many frames outside the hot set were dropped, and whether
every record is a NetFlow fold of frames that reached it. Its drops are a
measurement and do not fail the run.

The churn runs of ``test_nfm_search_churn_seeds`` and
``test_nfm_reduced_churn_seeds`` hold the rule command latency of section 7.7
of the specification under the conditions of the requirement. The exact table
is filled to 85 %, ``KEY_CTRL`` is 3, both ports run at line rate with frames
on the keys of held rules, an add of a new IPv4 key with a drop action and a
delete of a held rule alternate every 16 cycles, ``CUCKOO_DEPTH`` is 8 and the
host answers command reads after 2 to 6 cycles. Under these conditions fewer
than 1 % of adds may fail and no frame may be dropped for overload. Each seed is
a test class of its own, so that a failure names its seed. The seeds were
chosen from ten per size run on this release, so that every kind of late
command seen there shows, and at the reduced size a seed with none.

A target is met when the test reports no overload drop, insertion failures
below 1 % of adds, and every rule command completed within 64 cycles of its
fetch plus 64 per move that its own completion reports. While the model's slot
layout is exact and an add has a single path, the model predicts the place and
the number of moves, and the completion must match them. The worst margin to
each command's own bound is reported.


3 Coverage
==========

3.1 Code Coverage
-----------------

``make test`` builds every unit and top-level test with Verilator line
coverage (``--coverage-line``), and each simulation writes its own data file.
``make coverage`` runs the tests, merges the files with ``verilator_coverage``
and counts the files of ``rtl/`` by unit. The bound checkers in ``rtl/check/``
and the testbench modules are not counted. A line is covered when a test
executes it. A branch is one arm of an ``if``, ``else if``, ``else``, ``case``
item or conditional operator, and the missing ``else`` of an ``if`` counts as
an arm. An arm is counted once however many builds and instances contain it.

The targets are 90 % of lines and 90 % of branches over the whole block, each
compared with its own figure. Code that no test can reach is listed in
``dv/coverage_exclusions.txt`` with its place and the reason. An exclusion that
a test reaches, or that matches no coverage point, fails the check. Code that
is not reached because a test is missing is never excluded.

``make coverage`` fails when a figure is below its target, when a cover point
of section 3.2 has no hit, and when a data file or the results file is missing
or has a line it cannot parse. A miss that stands in ``dv/known_failures.txt``
(``coverage.lines``, ``coverage.branches`` or ``cover.<point>``) is printed as a
known issue instead, and a listed miss that is met is reported so that its
line can be removed. The merged data, an annotated copy of the sources and the list of
uncovered lines are written to ``coverage/merged/`` in the build directory.

Verilator places line points on procedural statements only. A continuous
assignment carries no line point, but each conditional operator in it counts
as two branches. An arm counts as covered when any unit or top-level build
reaches it, so a figure says nothing about which level of test did.

The figures measured by ``make coverage`` on the test data of the final RTL
of this release are listed below, after the exclusions.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Unit
     - Lines
     - Branches
   * - ``nfm_rx``
     - 273 of 273 (100.0 %)
     - 133 of 133 (100.0 %)
   * - ``nfm_parse``
     - 358 of 358 (100.0 %)
     - 134 of 134 (100.0 %)
   * - ``nfm_pbuf``
     - 344 of 344 (100.0 %)
     - 168 of 168 (100.0 %)
   * - ``nfm_exact``, ``nfm_wild``
     - 298 of 298 (100.0 %)
     - 91 of 91 (100.0 %)
   * - ``nfm_cmd``
     - 1,078 of 1,078 (100.0 %)
     - 461 of 461 (100.0 %)
   * - ``nfm_rcache``
     - 692 of 693 (99.9 %)
     - 316 of 317 (99.7 %)
   * - ``nfm_exec``
     - 223 of 223 (100.0 %)
     - 78 of 78 (100.0 %)
   * - ``nfm_export``
     - 45 of 45 (100.0 %)
     - 28 of 28 (100.0 %)
   * - ``nfm_out``
     - 478 of 478 (100.0 %)
     - 200 of 201 (99.5 %)
   * - ``nfm_csr``
     - 271 of 271 (100.0 %)
     - 110 of 111 (99.1 %)
   * - ``nfm_top``, package and wrappers
     - 29 of 29 (100.0 %)
     - 10 of 10 (100.0 %)
   * - Block
     - 4,089 of 4,090 (100.0 %)
     - 1,729 of 1,732 (99.8 %)

The three arms that no test reaches are listed below with the test that
would reach them.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Place
     - Missing test
   * - ``nfm_out_writer.sv:307``
     - A beat of an assembly register that neither ends an entry nor emits
       a write.
   * - ``nfm_rcache_tag.sv:411``
     - A flush step that finds lines still to flush but none ready, because
       every candidate line is held by a tracker or an operation in flight.
   * - ``nfm_csr_settings.sv:188``
     - A commit marker inserted in the cycle in which the exact table
       reports the commit done (unit test of ``nfm_csr``).

3.2 Cover Points
----------------

Each top-level test writes the cover points it reached to
``nfm_top_results.txt`` in the build directory, and ``make coverage`` adds up
the hits of all tests. Every point must be hit. A name in braces stands for
each of its values. The points are listed below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Point
     - Reached when
   * - ``check.{reset_cut,mac,keep,runt,oversize}.port{0,1}``
     - A frame fails each check of section 4.2 on each port.
   * - ``fate.{delivered,ring_full,aggregated,rule_drop,error,overload}.port{0,1}``
     - A frame ends in each fate of section 12 on each port.
   * - ``backlog_write.{wild,exact}.port{0,1}``
     - A wildcard or an exact add fetched one cycle after a last beat on
       each port, with descriptors queued.
   * - ``match.{exact,wild,default}``
     - Exact, wildcard and default classification.
   * - ``action.{whole,trim,header,record,drop}``
     - Each action kind.
   * - ``instruction.{0..3}``
     - Each record instruction.
   * - ``parse.{truncated,malformed,fragment,later_fragment,ipv4_options}``,
       ``parse.vlan{1,2}``, ``parse.mpls{1..4}``, ``parse.ipv6_ext{1..4}``
     - Each parser flag, one and two VLAN tags, one to four MPLS labels and
       one to four IPv6 extension headers. A stack counts only when the
       walk does not end malformed, so a fifth header gives no
       ``parse.ipv6_ext4``.
   * - ``entry.type{1..5}``
     - Each entry type read from a ring.
   * - ``ring.wrap.type{1..4}``
     - An entry of each type split at the ring end. A completion entry
       (type 5) is one 16-byte unit and is never split, which the ring
       reader checks on every completion.
   * - ``export.reason{0..3}``
     - Each export reason.
   * - ``completion.status{0..6}``
     - Each completion status that the full build can return. Status 7
       (unsupported) cannot occur, because ``nfm_top`` contains every opcode.
   * - ``exact_add.way{0..3}``, ``exact_add.stash``
     - An exact add placed in each way and in the stash.
   * - ``exact_add.contested``
     - An exact add took another place than in ring order because adds or
       deletes of other keys were open with it.
   * - ``error.{host_read,host_write,dram_read,dram_write}``
     - An error response on each AXI read and write path.
   * - ``held_fill.chain``
     - A fence completed while updates waited on a held DRAM fill.
   * - ``completion_ring.{full,disabled}``
     - Commands waited behind a full and a disabled completion ring.
   * - ``latency.{older_moves,behind_fence,record_time}``
     - The bound of a rule command in the shared latency check counted the
       moves of an older command it waited for, the command waited behind a
       fence, and the time of a record command or flush ahead of that fence
       was added.


4 Running
=========

The model tests and the top-level tests run under pytest. A top-level test
module builds ``nfm_top`` once, with the bound checkers of the units that the
top contains, and runs all its tests in one simulation. The commands are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Command
     - Runs
   * - ``python3 -m pytest -q dv/model``
     - Model unit tests.
   * - ``python3 -m pytest -q dv/top``
     - Testbench unit tests and the CI tests of section 2.
   * - ``NFM_LONG=1 python3 -m pytest -q -m long dv/top``
     - The 20,000-cycle target runs.


5 Results
=========

``nfm_top`` is built with all its units and every bound checker, and the
shared latency check holds every rule command of every top-level test to its
bound of section 7.7 of the specification. The tests of section 2 pass in
``make test`` except those listed in ``dv/known_failures.txt``. Ten of them
fail their completion latency checks alone and are listed with the latency
scope: ``InsertFailLatency``, ``ExactInsertFail``, ``CuckooDepthClamp`` and
``ContestedAdds`` have adds that fail after an eight-level search,
``BacklogRuleLatency``, ``BacklogRuleWrites`` and ``WritesBehindBacklog`` have
adds fetched behind descriptors queued by bursts above line rate, the
completions of ``CompletionAheadOfBursts`` and ``CompletionRingFull`` wait
while the host write channels are held and while the completion ring is
disabled, and in ``RuleRace1`` an exact add completes 68 cycles after its fetch
behind two fences under traffic. The command engine's ``test_replan_bound``
fails its check that an add completes after at most a bounded number of
re-plans. In ``make targets`` the churn runs of ``SearchChurn`` fail their
latency checks alone on three of five seeds, ``SearchChurnRecords`` on its
failed add, and ``ReducedChurnSeed20265230`` on one add. ``SearchChurnSeed20265227``
fails its check that an add searches. ``FullSetFlows``
reports its drops and does not assert them. The checkers ignore their
evaluation at time zero, which sees the random initial state before any
reset. The figures of ``make targets`` are listed below. The rows of the
churn runs, ``CompletionLatencyAllMiss`` and ``StashChurn`` were measured on
the final RTL of this release, the others on the RTL of an earlier release,
and those runs passed again on this release's RTL.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Measured
     - Target
   * - ``NoOverloadAllMiss``, 20,000 cycles
     - 10,350 frames, no overload drop, 11,278 DRAM reads. The export
       issued at cycle 6,666 completed at cycle 16,095, and the flush at
       cycle 39,334.
     - No overload drop, both commands complete.
   * - ``NoOverloadSweep``, 20,000 cycles
     - 10,350 frames, no overload drop.
     - No overload drop.
   * - ``HeavyFlows``, 20,000 cycles
     - 10,350 frames on 16 records, no overload drop.
     - No overload drop.
   * - ``RuleUpdateRate``, 20,000 cycles
     - Seeds 20261221 and 20261223: 34,783 and 34,809 rules, one update per
       16.0 cycles, 609 and 622 adds, no insertion failure, no overload drop,
       at most 4 and 5 stash entries in use. Latency from fetch at most 45
       and 44 cycles, worst margin 19 and 20, none late. Seed 20261222 had not
       finished on the final RTL.
     - Under 1 % failures, 64 cycles plus 64 per move.
   * - ``WholeDelivery64``, 20,000 cycles
     - 10,350 frames, every entry checked, no overload drop.
     - No overload drop.
   * - ``WholeDelivery69``, 20,000 cycles
     - 9,768 frames, every entry checked, no overload drop.
     - No overload drop.
   * - ``FullSetFlows``, 20,000 cycles
     - 10,350 frames on 16 records of one set, 3,692 aggregated, 6,658
       overload drops, every record consistent, fence and flush complete.
     - No stop of the record path. The rate is not a target.
   * - ``HotSetMixed``, 20,000 cycles
     - 10,350 frames in 19,993 cycles, 1,034 of them on 16 records of set 7.
       No overload drop. Every record consistent with the model.
     - No overload drop.
   * - ``StashChurn``, 20,000 cycles
     - 34,618 rules (84.5 %). The eight opening adds took stash entries.
       1,250 updates at one per 16.0 cycles, 526 adds, no insertion failure,
       no overload drop. 396 stash placements and 277 keys moved out of the
       stash, no path search. Latency at most 43 cycles, worst margin 21, 0
       late. Stash entries known held 1 to 5 in the first 2,000 cycles and 0
       to 4 after.
     - Under 1 % failures, 64 cycles plus 64 per move.
   * - ``SlowHostExports``, 20,000 cycles
     - 10,350 frames, no overload drop. Heads held until cycle 10,008. 4,096
       timeout exports by cycle 46,413, 2,372 of them after a record of
       higher index, ``EXPORT_RETRY`` 4,735. The export-and-reset completed
       with ring full and 407 of 1,024 sent, and the second export sent
       1,024.
     - No overload drop.
   * - ``RuleCommandsBehindExport``, 65,536 records
     - Add and delete 33 cycles after fetch. The export wrote 4,096 entries,
       169,251 cycles after the doorbell.
     - 64 cycles.
   * - ``ExportRateQuiet``, 65,536 records
     - 129,187 cycles from the doorbell (0.5073 records per cycle), 129,129
       from the fetch to the completion write.
     - 368,136 cycles from the doorbell, and 136,085 cycles from the fetch at
       the rate that the trackers allow.
   * - ``CompletionLatencyAllMiss``, 20,000 cycles
     - 34,816 rules (85.0 %), 10,350 frames on 10,350 records, every one a
       miss, no overload drop. 1,251 updates at one per 16.0 cycles, 657
       adds, all with no move, no insertion failure. Update latency from
       fetch at most 50 cycles, mean 31.5, worst margin 14, 0 late, and no
       add of the table fill late. Every record and completion equal to the
       model.
     - Under 1 % failures, 64 cycles plus 64 per move, no overload drop.
   * - ``SearchChurn``, 10,000 cycles, seeds 20261227, 20262227, 20263227,
       20264227 and 20265227
     - 34,816 rules (85.0 %), 626 updates at one per 16.0 cycles, 313 adds
       on each seed, 61, 20, 105, 122 and 0 of them searching, no overload
       drop. Insertion failures 0, 0, 0, 1 (0.32 %) and 0. Late are an add
       with one move at 137 cycles against 128 on seed 20261227 and the
       failed add of seed 20264227 at 182 against 64. On seed 20263227 one
       add of the table fill fails after its search at 114 against 64, and
       every other fill add meets its bound. On seed 20265227 no add
       searches, so that run fails its check that one does. Every status
       equal to the model.
     - Under 1 % failures, 64 cycles plus 64 per move, no overload
       drop.
   * - ``ReducedSearchChurn``, 20,000 cycles, seeds 20261230, 20264230,
       20265230, 20269230 and 20270230
     - 870 rules (85.0 %), 1,251 updates at one per 16.0 cycles, 626 adds
       on each seed, 201 to 275 of them searching, no insertion failure, no
       overload drop, no fill add late. Four seeds meet every bound (at most
       259 cycles, worst margin 5). On seed 20265230 an add placed in the
       stash with no move completes at 74 cycles against 64. Every status
       equal to the model.
     - Under 1 % failures, 64 cycles plus 64 per move, no overload
       drop.


In ``HotRecordSetContention`` (``make test``) every export, timeout export and
completion equalled the model and arrived within its watchdog deadline. 4,115
of the 10,350 frames were dropped for overload, about 111 in every 500 cycles
from the third 500 on, and the hot record held exactly the other 6,235. The
241 record commands wrote 1,265 export entries. The 120 single-record commands
ahead of the range completed at most 2,351 cycles after their fetch, because
while the hot flow backs up record commands are paced to one record per 256
cycles. The 20 timeout exports came 236 to 408 cycles after the commit that
moved the scan to their record. ``HotFlowAfterBriefScan`` dropped no frame.
On the previous release's RTL it dropped 511 of 1,552, all after the scan had
stopped.

The 15 tests of section 2 from ``DeleteWithFillHeld`` to
``CuckooDepthClamp`` were added in this release after an audit of the
specification against the tests. They pass on the final RTL when run on the
shared build without line coverage on two cores, at 5 to 22 processor seconds
each and 200 s in all. They have not yet run in ``make test``.

The eight tests of section 2 from ``ReceiveReadyOverloadAndReset`` to
``CommitWritesWhilePending`` were added after a second audit, for the rules of
sections 3.2, 8.4, 11.4, 11.6 and 13.13 of the specification that no test
checked. They were run on the shared build without line coverage on two cores,
at 7 to 27 processor seconds each and 139 s in all, and have not yet run in
``make test``. Seven passed. ``CompletionAheadOfBursts`` failed: its
completion burst came at positions 4, 2, 8, 2, 2 and 3 after the release in
the six rounds, behind up to 56 beats of receive entries, where the rule
allows position 0 or 1. With the completion burst queue of ``nfm_out`` and
its frame read queue as deep as the delivery slots (microarchitecture,
section 13), the completion burst comes at position 1 in all six rounds and
the test passes. In ``RingEnableTiming`` each
port delivered 344 and dropped 156 of its 500 frames, and one entry written
before the disable was never read because the tail followed ``HEAD``. In
``HeadWriteOnSpaceCheck`` the racing frame was dropped up to 20 cycles before
the ``HEAD`` write was offered and delivered from 19 cycles before it. In
``CommitWritesWhilePending`` the first commit was held for 690 cycles, both
``COMMIT`` writes responded in 4 cycles, and one further commit followed the
held one.

The thirteen tests of section 2 from ``CheckPriorityPairs`` to
``ErrorResponseCounts`` were added after a third audit, for the rules of
sections 4, 5, 9.2, 9.4, 11.7 and 11.8 of the specification that no test
checked. They were run on the shared build without line coverage on two cores,
at 3 to 16 processor seconds each and 115 s in all. Eleven passed at first,
and two failed.

For an IPv4 header with an IHL of 15 or 12 that ends past the end of a 60-byte
frame, the design wrote the flags 0x4000 (``truncated`` alone), where the
model wrote 0x4080. Section 5.2 of the specification set ``ipv4_options`` for
an IHL above 5, and section 5.1 gives a header that was not parsed no field.
Section 5.2 now states that such a header sets ``truncated`` alone, as the
design and the parser unit model did, and the reference model follows it.
A command fetch beat returned with SLVERR or with DECERR set ``ERR_STATUS``
bit 3 but was not counted in ``HOST_ERROR``. The register block now counts a
fetch error cycle in ``HOST_ERROR`` unless a host write error of the same
cycle already counts. Both tests pass with these changes, together with the
``nfm_csr`` unit tests and ``AxiErrorResponses``.
``DRAM_ERROR`` counted all four DRAM errors. ``AxiErrorResponses`` bounds
``HOST_ERROR`` by the write errors alone, so it could not show this.

The model now sets ``truncated`` for a TCP, UDP, ICMP or ICMPv6 header that
starts exactly at the limit (section 5.1), a case that no earlier frame
reached, and the design agrees. In ``ChecksAheadOfOverload`` 191 and 192 good
frames per port were dropped for overload while all 100 errored frames of each
port were counted under their causes. In ``MergeRoundRobin`` the 64 entries
alternated between the ports from the first. A copy of
``TimeoutScanCountRestart`` whose commit changed ``SCAN_INTERVAL`` alone, run
once, exported from the seventh record of the range, where the walk stood, so
the test tells a restart from none. The rules of the audited
sections still without a test are the split between ``OVERLOAD_NO_CELL`` and
``OVERLOAD_FIFO``, the limit of two waiting rule marks, the equality case of
the timeout comparisons, a set and a clear of an ``ERR_STATUS`` bit in one
cycle and the holding register of the counter high words. None of them shows
at the ports in a short test.

The four ``ChainFail`` tests of section 2 run at the full size and at the
layout size in ``make test``, and the figures below come from its run on the
final RTL. In every one of them each add on a hidden chain completed with insertion
failed and info 0, ``INSERT_FAIL`` counted it, the lookups found the table
unchanged, and each one-move add was placed in way 0 after one move, as the
model gives. The failed adds completed 71 to 73 cycles after their fetch alone,
72 to 78 beside the one-move add, 75 to 82 under lookups and 72 to 88 under
lookups beside the one-move add, beyond their bound of 64 cycles with no move,
so the four tests fail their latency checks alone. On the same build an add
on a closed slot tuple with no chain, in ``InsertFailPlaces``, fails 38 cycles
after its fetch. The one-move adds completed 41 to 49 cycles after their fetch
against 128.

The record-load tests of ``make test`` start from a cache whose 8,192 lines
are valid and dirty and run 3,000 cycles of all-miss traffic. Without
commands (``NoOverloadDirtyCache``) 1,552 frames pass with no overload drop,
with 0.517 DRAM reads per cycle, outstanding reads at a peak of 61 and a mean
of 60.0, read lifetimes of 115 to 116 cycles and outstanding writes at a
peak of 37, all at the DRAM port. With an export of 64 records and a flush
beside it (``NoOverloadDirtyCacheExport``) there is no overload drop either,
with outstanding reads at a peak of 63.

The command tests of section 2 measured the figures listed below in the
previous release, and they were not measured again in this one. The known
failures and the README give the figures of this release where they differ.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Measured
     - Target
   * - ``DisplacementBothPorts``
     - Paths of 1 to 8 moves completed 42, 57, 65, 81, 92, 107, 118 and
       131 cycles after fetch, with place and moves as the model predicts.
       228 to 246 frames per add, all exact hits, each counted once.
     - 64 cycles plus 64 per move.
   * - ``StashAddBothPorts``
     - Stash entry 0, no move, 111 cycles after fetch (108 before the
       revision). Fails.
     - 64 cycles.
   * - ``RuleCommandsBehindExport``, 4,096 and 65,536 records
     - Add 29 and delete 32 cycles after fetch in both runs. The exports
       completed 8,630 and 135,984 cycles after the doorbell, with 256 and
       4,096 entries. Before the revision both rule commands waited for the
       export, 8,628 and 135,981 cycles.
     - 64 cycles.
   * - ``RuleRace1`` to ``RuleRace3``
     - 143, 145 and 143 commands, with 11, 13 and 10 rule completions
       ahead of an older rule command. 3,251, 4,263 and 4,460 frames, of
       which 67, 73 and 166 fell in a window with more than one allowed
       outcome. 230, 279 and 388 record updates and 11, 20 and 18 export
       entries explained by the record order, DRAM equal to the model after
       the last flush. Adds by moves 18, 18 and 18 with none, 4, 2 and 0
       with one, 0, 1 and 0 with two, 1, 0 and 1 with three, each as the
       model predicts. Worst latency margins 31, -6 and 32 cycles. One, one
       and two frames saw a wildcard write fetched 2 to 4 cycles after
       their last beat. All three fail.
     - Sections 13.1 and 13.9, 64 cycles plus 64 per move.
   * - ``WildcardWritesLineRate``
     - 38 of 2,116 frames saw a write fetched 2 to 4 cycles after their
       last beat. Writes completed within 19 cycles of fetch. Fails.
     - Section 13.1.
   * - ``DeleteFenceExportReset``
     - 68, 64, 67, 61, 96 and 90 frames matched in the six rounds, each
       export equal to the model.
     - Section 13.7.
   * - ``AddBehindFourRecordCommands``
     - 2,085 cycles after fetch, 18 cycles after the first range completed.
       Fails. With three ranges (``AddBehindThreeRecordCommands``) 30 cycles.
     - 64 cycles.
   * - ``ExportCreditQueueFull``
     - All eight exports done with 8 of 8 entries sent, 14,532 cycles in
       all, with 7 to 18 deliveries of the ring not yet read at each export.
     - Done with every entry sent.
   * - ``ExactInsertFail``
     - Insertion failed 64 cycles after fetch, the add into the freed
       stash entry 66 cycles, the second failure 64 cycles. Reported, not
       checked by the test.
     - 64 cycles.
   * - ``ContestedAdds``
     - With the stash full, the second add took the free slot 29 cycles
       after fetch. The first planned again and failed after 202 cycles.
       Fails.
     - 64 cycles.
   * - ``ContestedDelete``
     - With the stash full, the delete completed 29 cycles after fetch and
       the add, after two moves, 89 cycles after fetch.
     - 64 cycles plus 64 per move.
   * - ``WritesBehindBacklog``
     - At least 13, 13, 27, 27, 41 and 41 descriptors queued at the six
       fetches. Wildcard adds completed 49 cycles after fetch, exact adds 90,
       76 and 91. In the fifth round the wildcard add classified the frames
       whose last beats came 1 to 7 cycles before its fetch, seven on each
       port. Fails.
     - Section 13.1.
   * - ``StashChurn``
     - 1,992 rules (4.9 %), 188 updates in 3,008 cycles, 90 adds, no
       insertion failure, no overload drop. The eight opening adds took
       stash entries 0 to 7. Latency at most 33 cycles, worst margin 31. No
       move out of the stash was seen, because the deletes took the stash
       keys first.
     - 64 cycles plus 64 per move, under 1 % failures.
   * - ``SlowHostExports``
     - 1,552 frames in 2,994 cycles, no overload drop. Heads held until
       cycle 1,508. 512 timeout exports by cycle 6,878, 193 of them after a
       record of higher index, ``EXPORT_RETRY`` 401. The export-and-reset
       completed with ring full and 123 of 256 sent, and the second export
       sent all 256.
     - No overload drop, every missed export retried or counted.
   * - ``HostWriteStall``
     - Stall from cycle 749 of the traffic, with 7 export entries read
       before it. ``AGGREGATED`` rose by 498 during the stall against 362
       frames required, but 7 of 2,070 frames were dropped at full
       descriptor queues. Both exports sent all 512 records. Fails.
     - No overload drop, updates through the stall.

6 Formal Proofs
===============

The SymbiYosys tasks of ``formal/`` run through ``formal/run.sh`` in two
groups. ``make formal`` runs the short group in CI, with a limit of 1,800 s of
wall time a task. ``make formal-long`` runs the tasks named in ``formal/long_tasks.txt``,
one proof and task a line, outside CI, with a limit of 4 hours a task. Both
targets run their tasks side by side, ``FORMAL_JOBS`` at a time, which is the
``JOBS`` of make and by default the core count. A task goes on the long list when its
processor time passes ten minutes, because its wall time depends on the load
of the machine. ``formal/run.sh`` records both times of each task.

A task passes only when SymbiYosys reports PASS. A failure, an unknown
result, an error, a time-out or a missing result fails the run, unless the
task is listed in ``dv/known_failures.txt`` as ``formal.<proof>.<task>``. A
line of the long list that names no task, a proof file without tasks and a
group without tasks fail the run as well. A bounded task checks every trace
from its start state up to its depth, and a cover task shows that the
antecedents of its properties are reached within its depth. The tasks are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 36 20 20

   * - Task
     - Properties
     - Kind
     - Sizes
   * - ``nfm_cmd_path`` bmc, cover
     - A cuckoo path moves a rule without losing it, with its action, into
       its own slots, and visits no slot twice.
     - Bounded, 12 cycles, which hold a one-move path with both writes and
       the first write of a longer one.
     - One path search, 4-bit keys.
   * - ``nfm_cmd_write_log`` prove, cover
     - A write made to a set after that set's own read is reported to the
       re-plan check, and a write the read had already seen is not (cover).
     - Unbounded, k-induction of 20 steps.
     - Write log of 16 entries.
   * - ``nfm_rcache_order`` bmc, cover, cover_writeback
     - Operations of one record reach ``nfm_exec`` in arbiter order, and
       none twice. A miss parked behind the write-back of its own record
       reaches ``nfm_exec`` (cover_writeback).
     - Bounded, 16 cycles (cover_writeback 20), from any cache contents
       with dirty lines.
     - 2 sets, 2 ways, 2 trackers, 6 records.
   * - ``nfm_rcache_order`` response, response_cover
     - An operation reaches ``nfm_exec`` at most 70 cycles after the
       arbiter while DRAM answers within three cycles and an operation is
       offered in every cycle (undecided). An arrival of 26 cycles is
       reached (response_cover).
     - Bounded, 74 cycles, operations taken by step 3.
     - As bmc.
   * - ``nfm_cmd_visibility`` bmc, reach
     - A rule stays visible with its action through every table write until
       its delete, and no rule is held twice after the last write of a
       command or once the commands are done.
     - Bounded, 10 cycles, first table writes of any exact command.
     - 4 ways of 4 slots, 2 stash entries, 4-bit keys.
   * - ``nfm_cmd_visibility`` move, cover
     - The same properties through every write of a displacement.
     - Bounded, 18 cycles, which hold both writes of a one-move path.
     - One add into a full candidate set with a full stash, 4 ways of 2
       slots, 2 stash entries, 3-bit keys.
   * - ``nfm_cmd_visibility`` stash, stash_cover
     - The same properties through a background stash move, with the end
       of the move in place of the last write of a command.
     - Bounded, 12 cycles, which hold the slot write and the stash clear.
     - One stash move into a free slot beside one exact command, 4 ways of
       2 slots, 2 stash entries, 3-bit keys.
   * - ``nfm_cmd_visibility`` path, path_cover
     - The same properties through every write of a two-move path.
     - Bounded, 26 cycles, which hold the three writes of a two-move path.
     - One add into a full candidate set with a full stash and a cuckoo
       depth of 2, from cycle 1, against a table without stalls, 4 ways of
       2 slots, 2 stash entries, 3-bit keys.
   * - ``nfm_cmd_visibility`` path_wide
     - The same as path.
     - Bounded, 26 cycles.
     - As path, with 4 ways of 4 slots and 4-bit keys.

6.1 Record Order
----------------

``formal/nfm_rcache_order_harness.sv`` drives ``nfm_rcache`` at
``CACHE_SET_COUNT`` 2, ``CACHE_WAY_COUNT`` 2, ``TRACKER_COUNT`` 2 and
``RECORD_COUNT`` 8, which gives a chain buffer of 4 entries and 2 write-back
slots. Two operations on one symbolic record are marked by bits 0 and 1 of
their time stamp, in the order in which they pass the record arbiter. Every
other operation carries zeros there, so each marked operation can be told
apart at the inputs of ``nfm_exec`` (the replay port and the data stage port).
Because the record and the two operations are free, the properties hold for
every pair of operations on every record. The properties are these:

- a marked operation reaches ``nfm_exec`` only after it passed the arbiter,
  and only once,
- the second marked operation never reaches ``nfm_exec`` before the first.

The proof starts from any cache contents. The script of the task connects
the asynchronous load of the valid and dirty bits of the tag stage to its
inactive level, so these bits keep their start value, and the tag RAM has no
reset, so tags, valid and dirty bits and the pseudo-LRU state all start free.
The harness assumes that a dirty line is valid and that the valid lines of a
set hold different records. Every other register is reset, so the pipeline,
the trackers and the write-back buffer start empty. The record path leaves
such contents whenever it has drained, so the start state is reachable, and a
miss whose victim is dirty starts a write-back from cycle 4 on.

The environment of the proof is listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Behaviour
   * - Record FIFO, command and timeout ports
     - Updates and fences, exports, export-and-resets and invalidates, and
       timeout checks on records 0 to 5 (three per set). One new operation
       is offered per cycle at most, and the arbiter still chooses between
       the record FIFO and the other ports.
   * - Flush request
     - Free in every cycle.
   * - DRAM
     - Takes every address and data beat at once. Each read and each write
       is answered two or three cycles after its address was taken (one to
       three in the arrival tasks), with an OKAY response and zero data.
   * - Export credit
     - Always refused.
   * - Time and timeouts
     - Zero.

The export credit is refused, so whether ``nfm_exec`` marks a line dirty
depends on the operation kind alone. The record data then has no effect on
any control signal, and Yosys removes the data path from the proof. The
16-cycle depth holds hits, misses, fills, chain joins and replays, operations
held behind a replay, dirty evictions with their B responses (cycle 10 at the
earliest), flush walks that write dirty lines back, and a miss that waits at
the tag stage for the write-back of its own record and then reaches
``nfm_exec`` (cycle 13). Order and the single arrival are therefore proved
through write-backs within the depth.

The ``cover_writeback`` task (20 cycles, engine ``btormc``) reaches a miss
that parks behind the write-back of its own record and then reaches
``nfm_exec`` in step 13.

An arrival bound is checked by two tasks of their own, in which DRAM answers
every read and write one to three cycles after its address was taken. One
cycle is the shortest that AXI allows. The harness offers an operation in
every cycle, because the lookup path can deliver one record update per cycle
from a backlog, and timeout checks and command operations on any record. The
microarchitecture bounds the arrival at this size at 1,980 cycles (section
10.7 there, with *D* = 3). The ``response`` task asserts a tighter figure, that
the first marked operation reaches ``nfm_exec`` at most 70 cycles after it
passed the arbiter, to a depth of 74 cycles. Only an operation taken by step
3 can fail within that depth, so the harness marks no later one. The task
leaves out the order properties, which the ``bmc`` task proves, because with
them ``abc bmc3`` took over a minute for step 14 alone. The
``response_cover`` task reaches an arrival that takes exactly 26 cycles.

The ``response`` task was not decided on the final RTL. Its ``abc bmc3``
run found no failure in steps 0 to 72 and was stopped after 47 minutes, 46 of
them on step 73, at a machine load of 8 to 24. An ``abc pdr`` run of the same
property was stopped after 28 minutes at frame 23. An undecided task is a
failure, so the task stays in ``make formal-long`` and is listed as a known
failure, and the bound of the microarchitecture is not proved at this size.
The unit tests and the checker assertion of section 6.4 check it in
simulation only.

Before the replay port served the chains in fill order with the closure, and
before the turns and the set claim, the task failed with every bound tried
(26, 40 and 56 cycles, at steps 28, 42 and 58). A returned fill waited in the
ready FIFO while updates of one record joined the chain being replayed in
every cycle, and a miss parked for a way retried and parked again while hits
on the other records of its set kept both ways in flight. On the RTL with
closure at once and strict turns, runs with bounds of 30 and 40 cycles failed
at steps 33 and 43, where parked entries retried one at a time behind a
claimed set, so the longest arrival at this size is above 40 cycles.

The record cache unit tests ``test_hot_chain_beside_waiting_fill`` and
``test_hot_set_miss_waits`` come from these two counterexamples (section 6.4).

6.2 Rule Visibility
-------------------

``formal/nfm_cmd_visibility_harness.sv`` runs the whole ``nfm_cmd_engine``
(command slots, read tags, four path searches, re-plan check, commit and
stash moves) against an abstract rule table, so this is a proof of the
engine's write sequence against an abstract table. The table answers each read with the
slots that the table holds when the read passes the read point, and applies
each write at its place in the stream, as the lookup read point of
``nfm_exact`` does. Every lookup read point therefore sees the table after
some number of whole writes, and a property that holds after every write
holds at every read point.

The table starts from any legal contents. Apart from its copy of the stash,
the engine keeps no table state between commands, so an engine leaving reset
meets every table that earlier commands could have built, and a nearly full
table needs no long run of adds. The stash copy is treated below. Keys and actions are narrow, and the hash of each key to its slot in
each way is a free symbol. One key is watched, and since it is a free symbol
too, the properties hold for every key. The properties are these:

- a write never removes the last copy of a rule, except a write of the
  delete of that rule,
- the action a lookup finds for a rule (way 0 first, stash last) changes
  only by a modify of that rule, and all copies of a rule carry one action,
- a rule is written only to its own slot of a way,
- a rule is held twice for one write at most, and the next write removes
  the older copy,
- no rule is held twice after the last write of a command, so none is left
  twice when a displacement ends, and none once every command has
  completed.

The environment of the tasks is listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Input
     - bmc
     - move
     - stash
     - path
   * - Commands
     - Exact add, delete and modify, with any key and action, at any time.
     - One exact add, at any time, whose four candidate slots are taken
       when it is issued.
     - One exact add, delete or modify, with any key and action, at any
       time.
     - One exact add, offered from cycle 1, whose four candidate slots are
       taken.
   * - Table
     - 4 ways of 4 slots, 2 stash entries, 4-bit keys.
     - 4 ways of 2 slots, 2 stash entries, both taken, 3-bit keys.
     - 4 ways of 2 slots, 2 stash entries, 3-bit keys.
     - 4 ways of 2 slots (4 in path_wide), 2 stash entries, both taken,
       3-bit keys (4-bit in path_wide).
   * - Engine stash copy
     - Empty after reset.
     - Empty after reset.
     - Equal to the table's stash, every entry untried.
     - Empty after reset.
   * - Table operation ready
     - Free in every cycle.
     - Free in every cycle.
     - Free in every cycle.
     - Asserted in every cycle.
   * - Read results
     - In stream order, one cycle or more after the read was taken.
     - In stream order, one cycle or more after the read was taken.
     - In stream order, one cycle or more after the read was taken.
     - In stream order, one cycle after the read was taken.
   * - Cuckoo depth
     - 1 or 2.
     - 1 or 2.
     - 1 or 2.
     - 2.
   * - Completion ready
     - Free in every cycle.
     - Free in every cycle.
     - Free in every cycle.
     - Free in every cycle.

The engine registers each table result on entry, so every read takes one
cycle more than in the earlier version of this proof. The first table write
of a command comes in cycle 9 at the earliest, so the 10-cycle ``bmc`` task
holds the first write of a delete, a modify, or an add into a free slot or
the stash, from any legal table, with other commands in flight. The
``reach`` task covers a write, a delete, a modify and a stash write of the
watched rule within the same 10 cycles. The 9-cycle depth of the earlier
version holds no table write on this engine.

An add whose candidate slots are taken goes to the lowest free stash entry
at once and searches for a path only when the stash is full. The ``move``
task therefore starts with both stash entries taken. A displacement needs a
candidate read and a round of walk reads before its first move. The first
move write comes in cycle 15 and the last write of a one-move path in cycle
17, so the 18-cycle ``move`` task holds every write of a one-move path, and
an insert failure when no path is found. A two-move path writes from cycle 21
on, past this depth, and is held by the ``path`` task. A second add that
plans again after the first one moved a rule commits past the depth, so the
``move`` task has one command. The task constrains the
design in three ways:

- one add into a full candidate set with a full stash, so deletes,
  modifies, adds into a free slot or the stash and overlapping commands are
  left to the ``bmc`` task, the write-log proof and the command engine
  tests,
- 2 slots per way and 3-bit keys,
- every register without reset gets a zero start value, Yosys removes the
  bits that then stay constant (the wide key, action and index bits that the
  narrow commands never set), and the start value is taken off the
  remaining registers again, which start free.

With a cuckoo depth of 2, an add whose four walks find no free slot at the
first level moves two rules, a candidate rule into the slot of a second rule
and the second rule into a free slot. The second rule is written to the free
slot in cycle 21, the candidate rule over the old slot of the second rule in
cycle 23, and the new rule over the old slot of the candidate rule in cycle
25, so the 26-cycle ``path`` task holds every write of a two-move path. The
writes came two cycles earlier before walks 2 and 3 took their victims from
index bits, which keeps the search open until those walks are settled. A table of 2 slots per way with 3-bit keys can hold such
a path, because the new rule, the two stash rules, the four candidate rules
and one rule outside the candidate set take all eight keys. The properties
are checked at every write, and the table changes only at writes, so a rule
that is visible after each write is visible in every cycle. In particular
each moved rule is in its new slot before its old slot is overwritten
(``a_visible``), and its old copy goes with the next write
(``a_old_copy_next``). These are the assertions of the other tasks, and
``nfm_cmd_visibility_checker`` already carries them as concurrent
assertions.

The ``path`` task keeps no free table timing. With table ready and read
latency free, and also with either one of them fixed, the 24-cycle check
reached step 17 or 18 after 4 to 6 minutes on the loaded machine, and each
step took about twice as long as the one before, so it would not finish
within hours. The task therefore differs from ``move`` in three ways:

- the add is offered from cycle 1, which loses no trace, because with an
  empty stash copy the engine keeps nothing from the cycles before its
  first command, and a later add writes the same rules later,
- the table takes every operation and answers every read one cycle after it
  was taken,
- the cuckoo depth is 2.

A stall in either handshake moves the last write of a two-move path past 26
cycles, so free timing would only have added paths cut short by the depth.
Stalls between the writes of a one-move path are covered by ``move``, and
stalls between the writes of a longer path are not proved. The
``path_wide`` task repeats the ``path`` task with 4 slots per way and 4-bit
keys, so the four walks can meet different rules outside the candidate
set. It has no cover task of its own. The covers of ``path_cover``, run once
at the size of ``path_wide`` outside the task list, were all reached, the last
write of a two-move path in step 23.

The engine moves stash rules into the ways in the background, with an
internal command of kind ``KIND_STASH_MOVE``. Its slot write holds the rule
twice and its stash clear, the last write of the move, removes the stash
copy (Nectarine-FMU Interface Specification, section 6.4). The engine flags
the clear as the move's last write, so ``a_no_dup_after_write`` is checked at
the end of the move. While the move is in flight the commands can all be
complete, so ``a_no_dup_idle`` applies only when ``u_engine.move_active`` is
low. After reset the engine's copy of the stash is empty, and it learns only
of the stash writes it makes itself. In the ``bmc`` and ``move`` tasks the
rules of the start stash are therefore never moved in the background, and a
background move starts only after an add into the stash, past their depths.
These tasks leave out a background move beside the commands, and the
``stash`` task adds it. The ``stash`` task
takes the reset off the valid bits of that copy in its script and starts the
copy equal to the table's stash, with every entry untried, which is the
state after a write that freed a slot. A stash rule with a free candidate
slot is then moved with its slot write in cycle 10 and its clear in cycle
11, so the 12-cycle task holds both writes beside one command of any kind.
A stash move whose candidate slots are all taken searches for a path, and
its moves lie past this depth.

The ``cover`` task reaches the first move write, a moved watched rule held
twice and the last write of a path within 18 cycles. The ``path_cover``
task reaches the same covers and the three writes of a two-move path in
cycles 21, 23 and 25 (``c_path_first`` and ``c_path_second``, each with the
moved watched rule held twice, and ``c_path_last``, the new rule written
last). The ``stash_cover``
task reaches the slot write with the rule held twice and the stash clear
that ends the move within 12 cycles. A copy of the design whose add writes
the free way at the slot index of way 0 failed ``a_own_slot`` in the 9-cycle
check of an earlier version of this proof, and it was not run again.

The rule that commands on one key complete in ring order (Nectarine-FMU
Interface Specification, section 13.9) is not in the proofs, because no two
completions fall within their depths. It is ``a_key_order`` of the
visibility checker in simulation.

6.3 Results
-----------

The results below come from ``make formal JOBS=3`` on the final RTL of this
release, on a shared machine at a load of 11 to 16 on 8 threads. Two tasks
(``reach`` and ``path`` of ``nfm_cmd_visibility``) ran past the wall limit
of that run, which was then 600 s, and passed when run again alone with the
SymbiYosys command of ``formal/run.sh``. The wall limit of ``make formal`` is
now 30 minutes, and a task is placed in ``make formal-long`` by its processor
time. The processor time is the one SymbiYosys reports. The rows of the
two long tasks come from ``make formal-long JOBS=2`` on the final RTL at a
load of 13 to 25, except ``response``, and the five rows of
``nfm_rcache_order`` from runs of each task alone with the SymbiYosys command
of ``formal/run.sh`` on the final RTL of the record cache, at a machine load of
8 to 24. An earlier run of ``path_wide`` alone took 647 s of processor time
and 788 s of wall time.

After the command engine changes of this release (fetch limit, walk reads
in the cycle of their result, victim choice of walks 2 and 3) every task of
``nfm_cmd_path``, ``nfm_cmd_write_log`` and ``nfm_cmd_visibility`` except
``path_wide`` was run again, each alone with the SymbiYosys command of
``formal/run.sh``, and passed. The two-move path now writes two cycles later,
so ``path``, ``path_cover`` and ``path_wide`` are 26 cycles deep instead of
24. The ``path_wide`` row below comes from the earlier RTL at 24 cycles, and
the task was not run at 26 cycles.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Task
     - Depth
     - Result
     - Processor time
     - Wall time
   * - ``nfm_cmd_path`` bmc
     - 12 cycles
     - PASS
     - 50 s
     - 56 s
   * - ``nfm_cmd_path`` cover
     - 16 cycles
     - PASS, 8 covers
     - 142 s
     - 184 s
   * - ``nfm_cmd_visibility`` bmc
     - 10 cycles
     - PASS
     - 178 s
     - 190 s
   * - ``nfm_cmd_visibility`` reach
     - 10 cycles
     - PASS, 4 covers (run again alone)
     - 417 s
     - 600 s
   * - ``nfm_cmd_visibility`` move
     - 18 cycles
     - PASS
     - 196 s
     - 360 s
   * - ``nfm_cmd_visibility`` cover
     - 18 cycles
     - PASS, 3 covers
     - 103 s
     - 137 s
   * - ``nfm_cmd_visibility`` stash
     - 12 cycles
     - PASS
     - 177 s
     - 409 s
   * - ``nfm_cmd_visibility`` stash_cover
     - 12 cycles
     - PASS, 2 covers
     - 81 s
     - 185 s
   * - ``nfm_cmd_visibility`` path
     - 26 cycles
     - PASS (run again alone)
     - 215 s
     - 341 s
   * - ``nfm_cmd_visibility`` path_cover
     - 26 cycles
     - PASS, 6 covers
     - 153 s
     - 370 s
   * - ``nfm_cmd_visibility`` path_wide (``make formal-long``)
     - 24 cycles (earlier RTL)
     - PASS
     - 742 s
     - 818 s
   * - ``nfm_cmd_write_log`` prove
     - k-induction, 20 steps
     - PASS
     - 28 s
     - 46 s
   * - ``nfm_cmd_write_log`` cover
     - 20 cycles
     - PASS, 3 covers
     - 24 s
     - 52 s
   * - ``nfm_rcache_order`` bmc
     - 16 cycles
     - PASS
     - 149 s
     - 171 s
   * - ``nfm_rcache_order`` cover
     - 16 cycles
     - PASS, 6 covers
     - 17 s
     - 17 s
   * - ``nfm_rcache_order`` cover_writeback
     - 20 cycles
     - PASS, reached in step 13
     - 4 s
     - 5 s
   * - ``nfm_rcache_order`` response_cover
     - 31 cycles
     - PASS, an arrival of 26 cycles reached in step 28
     - 21 s
     - 27 s
   * - ``nfm_rcache_order`` response (``make formal-long``)
     - 74 cycles
     - undecided, stopped on step 73 (known failure)
     - 2,762 s
     - 2,837 s

The earlier version of the visibility proof was run on the merged engine
before the rework. Its 9-cycle ``bmc`` task passed in 136 s but holds no
table write, its 16-cycle ``move`` task passed in 343 s without reaching the
last write of a path, and its ``cover`` task failed, because ``c_move_last``
is reached only in cycle 17.

A copy of the command engine whose stash move ends at its slot write,
without the stash clear, fails ``a_no_dup_after_write`` of the ``stash``
task in cycle 10, when the move ends with its rule held twice. Two copies
with a fault in the commit stage were run in the earlier ``move`` task,
before the engine registered its table results. A copy that writes the new
rule in place of every moved rule failed ``a_own_slot`` in cycle 13, and a
copy that writes an empty entry in place of every moved rule failed
``a_visible`` in cycle 15. They were not run again. A copy of the
record cache whose tag stage lets a hit pass a record with a miss tracker
failed ``a_order`` of the record order proof at cycle 7, on the earlier
version of that proof, which started from reset. It was not run again.

6.4 Checkers in Simulation
--------------------------

The same properties are written as concurrent assertions in two bound
checkers, which the unit tests of ``nfm_rcache`` and ``nfm_cmd`` compile.
``nfm_rcache_order_checker`` queues every operation that passes the arbiter
and requires each operation that reaches ``nfm_exec`` to be the oldest queued
one of its record. It also requires every queued operation to arrive within
the arrival bound that the record cache checker asserts, under the same DRAM
condition (below), and it takes both from that checker, so the two are
switched off together.
The record cache checker also requires every DRAM read and write address to
equal the DRAM base plus 64 times the record of its tracker or write-back
slot, because the addresses are added ahead and held per tracker and slot.
It asserts the arrival bound of the microarchitecture (section 10.7 there)
for one watched operation at a time, from the arbiter to ``nfm_exec``, with
the sizes of its build and a DRAM answer time of 255 cycles, for as long as
DRAM has taken every request at once and answered every read and write
within 255 cycles since reset. The testbench DRAM answers reads after 115
cycles and writes after 20 to 90, so the assertion is live in every top-level
test and in the unit tests whose ready signals stay high. No test has fired
it. The record cache unit tests ``test_hot_chain_beside_waiting_fill`` and
``test_hot_set_miss_waits`` time every operation from the arbiter to
``nfm_exec`` at the ports, compare the longest arrival with the bound written
out in the test from the same formula and the longest DRAM answer seen, and
report it. At full size they saw 1,071 cycles (the other fill waited 1,046
cycles, the closure delay of 1,024 and the closed chain) and 54 cycles, and
at the small size (4 ways, 16 trackers) 303 and 84 cycles, where the miss
claimed its set for 8 cycles. Their bounds are 2,296,472 and 145,112 cycles
for the DRAM answer of 20 cycles that they saw. ``test_all_miss_beside_commands``
times updates that all miss, offered at random at a mean of 0.5176 per cycle
beside a command export every 97 cycles and a timeout check every 131. At
full size it saw 8,921 cycles against a bound of 2,298,372, because misses
that find every tracker busy park and wait for one. ``nfm_cmd_visibility_checker`` keeps a shadow of every slot written since
reset and checks each table write as the proof does, for all keys at full
size, including ``a_no_dup_after_write`` at the last write of each command.
It also keeps the open commands in dispatch order and requires that no exact
command completes while an older one on its key is open (``a_key_order``).
The record cache checker passes ``test_hits_misses_evictions``,
``test_miss_during_writeback`` and ``test_back_to_back_one_record`` at full
size, and the command engine checker passes ``test_cuckoo``,
``test_cuckoo_depth_limit``, ``test_stale_path``, ``test_overlap_stale``,
``test_random_quiet`` and ``test_completion_latency`` on its nine seeds,
where rule commands on different keys complete out of ring order. The record
cache copy with the tag-stage fault of section 6.3 stops
``test_back_to_back_one_record`` with ``a_record_order``.


7 Gate-Level Checks
===================

``make gates UNIT=<unit>`` synthesizes one unit with ``make synth`` at the size
of its own tests, with ABC's area script, and simulates the netlist in Icarus
with the ASAP7 cell models and the macro models. The cell models start every
flip-flop and RAM word unknown (X). Two checks run on the netlist, and a check
that cannot run, or a declared test that does not run, fails. The whole block
has a flow of its own, described in section 7.4.

7.1 Reset Check
---------------

The reset check holds every input at 0, holds ``rst_n`` low for 16 cycles and
releases it. Every flip-flop with a reset pin must be known in the first cycle
after the release and 200 cycles later. Flip-flops without a reset hold data,
which the RTL leaves unreset by design, and they are counted but not checked.
For the 200 cycles after the release the outputs are checked as in section
7.2.

7.2 Outputs
-----------

Every output is either a control output or a payload output. A payload output
is qualified by one valid output of its stream or AXI channel, and must be
known at every rising clock edge at which that valid is high. A valid of
several bits qualifies an output of as many equal elements, element *i* by
bit *i*. Every other output, including each valid, ready, request, interrupt,
error, counter increment and register output, is a control output and must
be known at every rising clock edge from the first one after a reset release.
The classes come from one table per unit in ``dv/gates/gates_ports.py``,
written from the port names, the stream table of the microarchitecture and
the AXI channels of the specification. An output that the table does not
name is a control output, and a table entry that names no output of the unit
fails the check. The README lists the classes of each unit.

The unit's port-only tests then run on the netlist, each with an output
monitor beside it that applies the same rules from the first rising edge
after each reset release until the test ends. A test fails on its own checks
or on an unknown output. The sample counts of each test (cycles checked and
cycles in which each qualifying valid was high) are printed in the log.

7.3 Tests on Netlists
---------------------

A test that reads an internal signal cannot run on a netlist, whose internal
names are gone, so those tests run on the RTL only. Each unit that has such
tests also has a port-only test module, which runs in ``make test`` on the
RTL in Verilator and in ``make gates`` on the netlist. ``NFM_GATES_MODULE``
names another port-only module of the unit for ``make gates``, and
``NFM_GATES_CASES`` a comma-separated list of its tests. A unit's entry in
``dv/gates/run_gates_unit.py`` can set ``NFM_PORTS_FULL=1`` for the netlist
run, and its port-only module then runs the length of the RTL tests, while
``make test`` keeps the shorter run. The port-only modules reuse the
environment and reference model of the RTL tests, with the internal reads
replaced as listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Unit
     - Tests on the netlist
     - RTL-only tests and how the port-only tests differ
   * - ``nfm_export``
     - ``test_nfm_export``, all 8 tests.
     - None.
   * - ``nfm_parse``
     - ``test_nfm_parse``, all 8 tests.
     - None.
   * - ``nfm_exec``
     - ``test_nfm_exec_ports``, 6 tests with the operation counts and rates
       of the 6 RTL tests (3,000 operations, 1,500 for sparse traffic) and
       seeds of their own. ``make test`` runs half of each count.
     - All 6 tests of ``test_nfm_exec`` read the E0 stage signals. The port
       tests take *now* of an operation from its line write, five cycles
       after the cycle whose ``ptp_time`` it uses (E1 to E4 move every
       cycle), and count a hold in E0 as an offered operation not taken.
   * - ``nfm_csr``
     - ``test_nfm_csr_ports``, one counter test of about 1,050 cycles.
       ``test_walking_patterns`` is run by name.
     - ``test_counters`` preloads the counter flops to reach the carries of
       the low halves, which the ports cannot reach in a short test. The
       port test checks the summed increments of all five sources, reads
       during traffic, exact totals and the clear by reset. The other 11
       tests of ``test_nfm_csr`` read ports only. They are not run on the
       netlist by default, which Icarus simulates at 5 to 20 cycles per
       second on a loaded machine, and can be run by name.
       ``test_walking_patterns`` is the longest of them. The counters are
       read only and cleared by reset (Nectarine-FMU Interface Specification, section 11.7), so a
       carry of a low half needs 2^32 increments of one counter, at least
       858,993,460 cycles with all five sources, and no port-only test
       reaches it.
   * - ``nfm_out``
     - ``test_nfm_out_ports``, 2 tests of 2,500 cycles of traffic each, the
       length of the RTL tests. ``make test`` runs 700 cycles.
     - Every test of ``test_nfm_out`` reads the reservation count registers
       (``open_slots``, ``slots_q``, ``taken_next``, ``port_enable_q``). The port
       tests drive each cycle just after the clock edge and read the
       registered reservation ready from its port, so the ready is not
       predicted, and the final check that the design holds no reservation
       is left out.
   * - ``nfm_rcache``
     - ``test_nfm_rcache_ports``, 3 tests at the small size (64 sets, 4
       ways, 16 trackers, 65,536 records): updates, record commands and
       flushes, timeout passes, and the three streams at once.
     - Every test of ``test_nfm_rcache`` reads the record arbiter, and some
       the tag stage. The port test applies a packet update to the model
       when its port takes it, with one stream busy at a time and a flush
       between the phases, so that the port order is the arbiter order.
       ``test_ports_streams_race`` offers packet updates, record commands
       and timeout checks together on the records of one set and two hot
       records, with one channel refusing credit. The arbiter order is not
       seen, so each record's operations are searched for an order that
       keeps each stream's own order, puts commands and checks in the
       order of their handshakes and every packet update after the
       commands and checks taken before its own handshake, and gives the
       record's exports in turn and its DRAM image after the flush. One
       such order per record must also give the completions per slot and
       the refused checks counted. A packet update is never held to pass
       the arbiter before a later command (Nectarine-FMU Interface Specification, section 13.9).

7.4 Block Netlist
-----------------

``make gates UNIT=nfm_top`` checks the whole block at gate level. Yosys reads
the RTL with slang at the default sizes, which are the sizes of the top-level
tests, and synthesizes one flat netlist of its generic gates
(``synth -flatten -noabc``, so neither ABC nor a cell library is used). The
RAM wrappers ``nfm_ram_1rw`` and ``nfm_ram_1r1w`` stay black boxes with their
parameters, and the simulation links their RTL models to them.
``nfm_reset_sync`` is synthesized with the rest. The netlist runs in
Verilator, with only the ports of ``nfm_top`` visible to the testbench. A flat
netlist has no unit for a checker to bind into, so these runs have no bound
checker modules and no concurrent assertions.

Verilator has two states and cannot show an unknown value. The reset check
therefore runs from five random initial states (``--x-initial unique`` with
``+verilator+rand+reset+2`` and seeds 1 to 5) and requires the same outputs
in every cycle of every run. Each run holds the inputs at 0, holds ``rst_n``
and ``por_n`` low for 16 cycles and releases them. For 400 cycles after the
release it records every control output, and every payload output while its
valid is high, with the classes of section 7.2 and the AXI channels of the
top. ``rx_mac0_tready`` must rise within the 400 cycles. An output that
differs between two runs depends on the initial value of a register or RAM
word, and fails the check. Note that five random states can miss a
dependence that a start from the unknown state would show.
``CHECKS=reset-icarus`` runs the same check in Icarus, four-state from the
unknown state, with the output monitor of section 7.2. Icarus did not finish
compiling the netlist within 45 minutes on the project's machine, so the check
that was run is the one in Verilator.

The top-level test ``AxiErrorResponses`` then runs unchanged on the netlist,
with the output monitor beside it. In two states the monitor cannot see an
unknown output, so it only counts the cycles in which each valid is high and
the handshakes of the receive ports and the AXI channels. The test carries
whole deliveries, a record with its updates, flush and export, and rule add,
cache flush and rule delete commands through the ports, with error
responses on both AXI masters, and checks every result against the reference
model. ``NFM_GATES_CASES`` names other tests of ``test_nfm_top``.

``nfm_rx`` has no port-only test of its own (section 7.3). Its ports are run
at gate level inside the block netlist only, where they are no longer
visible. The receive port handshakes and the frames that the test checks
through the counters and the host rings show what passed through them.
