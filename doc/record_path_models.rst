==================
Record Path Models
==================

The record path (nfm_rcache and nfm_exec) was model-checked in Murphi before its RTL was written. Two models cover it. The message model checks the protocol between record operations, miss trackers, DRAM, the write-back buffer, nfm_out and the flush. The pipeline model follows the same path cycle by cycle through the tag stage, the exec input register and the two nfm_exec stages. Both run at small sizes at which requests collide, with every record in one set. The sizes are listed in section 1.

``make model`` runs both models through ``model/run.sh``. The script also builds a copy of each model with one rule removed, and it fails unless every copy stops with the expected counterexample. Every counterexample is listed as a directed test for the RTL in section 6.

1 Models
========

1.1 Message model
-----------------

``model/nfm_rcache_msg.m`` treats every unit as an agent that exchanges messages in any order. A hit executes in one step, so the model is free of pipeline timing. It contains the following parts:

- the arbiter grant of a record operation into the tag stage (update, export-and-reset, invalidate), and the flush request,
- the tag stage: hit, join of a record's wait chain, and miss with tracker and victim allocation,
- DRAM read requests and fills per tracker, write-back requests and B responses,
- chain replay through the replay port, in order, with the tracker freed when its last operation enters nfm_exec,
- the export credit claim in nfm_exec, granted while the export ring has space and refused otherwise,
- the flush: flush point, drain, walk over the ways and completion.

A message that its receiver does not expect stops the run with an error. This covers a fill for a free tracker, a fill for a tracker that is not reading, a fill for a line that its tracker does not hold, a B response that the write-back buffer does not expect, and an overrun of the write or B channel.

The sizes of the message model are listed below.

===============================  =========
Item                             Size
===============================  =========
Records (one set)                3
Ways                             2
Miss trackers                    2
Chain buffer entries, shared     2
Operations per record in flight  4
Write-back buffer entries        1
Tag stage                        1
Export ring free entries         1
Flushes in progress              1
===============================  =========

1.2 Pipeline model
------------------

``model/nfm_rcache_pipe.m`` advances the whole record path by one clock edge per step. DRAM fills and B responses arrive between edges at any time, so every DRAM latency is covered. The arbiter input is a choice of each edge: a record operation, the flush request or nothing. An operation that finds the tag stage busy is offered again at a later edge. The stages are these:

- the tag stage (T), which checks tags and makes the one data array read of the cycle (hit line, dirty victim or flush step),
- the exec input register (X), which holds a hit with its line,
- nfm_exec stage 1 (E1), which takes the replay port and X in turns when both have an operation, and computes the new line. An operation of a chain after the first takes its line from E2 or from the data array, which stands for the forwarding of the later nfm_exec stages across the one operation from X that can come between two operations of a chain,
- nfm_exec stage 2 (E2), which makes the one data array write of the cycle and forwards its line to E1.

The tables are the tags and dirty bits, the trackers with their chains and fill data, the fill-order queue of the replay port, the write-back buffer, the park, and the flush state. The data array read returns the line as it was at the start of the cycle. The two 32-bit halves of nfm_exec are one step.

A record operation never waits in the tag stage. A miss that finds no eligible way, or whose record waits for its B response, is parked at the tail of the park, and so is every later miss and every later operation of a parked record. A hit that finds X held, and a miss or chain join that finds no free tracker or chain entry, is parked ready to retry. While an entry waits for a tracker or a chain entry, a new chain join is parked as well, unless two trackers, two chain entries and two write-back slots are free, which never holds at the model's sizes. A join on a chain whose fill has returned is parked while the chains are closed, which the model's single tracker never reaches. A head that has retried twice for want of a way claims the set, and every new operation is then parked behind it until it leaves. Since all records share one set, only the head of the park can retry. The head is woken by a freed tracker, by a B response, by the departure of the retry ahead of it, or at once when a way is held only by X or E2 or when it was parked for a busy resource. A woken head takes the tag stage ahead of the arbiter at any later edge, and a retry that still cannot finish returns to the head. An event that comes while the head is in the tag stage is kept for it. A flush step still waits in the tag stage.

The model runs at two sizes, listed below. Size B is the one written in the file. Size A is a copy made by ``model/run.sh`` that trades a way for a record, so that misses of several records park in a full set.

===============================  =========  =========
Item                             Size B     Size A
===============================  =========  =========
Records (one set)                2          3
Ways                             2          1
Miss trackers                    1          1
Chain buffer entries, shared     2          2
Park entries                     2          2
Operations per record in flight  2          2
Write-back buffer entries        1          1
Stages                           T, X,      T, X,
                                 E1, E2     E1, E2
===============================  =========  =========

2 Properties
============

Each copy of a record (line, exec input register, E2, fill data, write-back entry, DRAM) carries two ghost bits instead of a counter value. A copy is fresh while it holds every operation applied so far, and it is flush-complete when it holds every operation accepted before the flush point. A stale copy that happens to hold the right value is still an error, so this is stricter than a packet count modulo 4. Each operation also carries its position among the operations on its record that are in flight, and a ghost count per record holds the operations accepted and not yet applied.

The properties and their checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Property
     - Check
   * - Ownership
     - At most one line holds a record. A record never has a DRAM read outstanding while its write-back waits for its B response. Trackers and reserved lines agree. In the message model a clean line equals the write-back entry of its record, or DRAM when there is none. In the pipeline model an operation in X or E2 belongs to the record of its line.
   * - Data
     - Every operation that nfm_exec applies uses a fresh copy. Every accepted operation is applied exactly once. The copy that owns each record is fresh at all times in the message model, and at rest in the pipeline model.
   * - Order
     - nfm_exec applies the operations of one record in the order in which they passed the arbiter.
   * - Park
     - An operation that must park always finds an entry, because the arbiter takes a record operation only while the park has room for it.
   * - Flush
     - When the flush completes, DRAM holds every record with every operation accepted before the flush point.
   * - Deadlock
     - A rule may stop all sources at any time. From then on the record path must reach rest (empty stages, no tracker, no write-back, no flush), or the run stops in a state in which no rule changes anything. This includes the full set, with both ways reserved by trackers and a third record missing, and the full chain buffer. Once the sources stop, every rule that changes the state moves an operation or a message forward, so the record path cannot cycle without progress.
   * - Unexpected message
     - A message that its receiver does not expect stops the message model (section 1.1).

Cover properties make sure that the runs reach the collisions of interest. Both models reach a full chain buffer and a flush waiting for a noted tracker. The message model also reaches a miss waiting for a B response, a miss waiting in a full set, an invalidate allocating without a fetch, an export meeting a full ring and a flush waiting for its own write-back. The pipeline model also reaches a miss parked in a full set, a miss parked behind its write-back, an operation parked behind one of its own record, a retry that allocates, a retry that parks again, and a flush step meeting a dirty line. At size B it also reaches an operation held in X by the replay port behind an operation on its own line, a replay that follows X's turn and takes its line from the data array, a hit parked while X is held and a miss parked for want of a tracker. At size A it also reaches a new operation parked behind a head that holds the set. A cover that is never reached fails the run.

3 Results
=========

The results below come from ``model/run.sh``, which ``make model`` runs. Each model is translated with ``rumur FILE --output X.c``, compiled with ``cc -O2 -mcx16 -o X X.c -lpthread`` and run with a limit of 300 s. The machine had 8 hardware threads and was shared with other work at a load average of about 20 to 27, so the times are those of a heavily loaded machine.

=====================  ===========  ==========  ===========  =========
Model                  States       Rules       State size   Time
=====================  ===========  ==========  ===========  =========
nfm_rcache_msg         953,218      3,981,072   151 bits     42 s
nfm_rcache_pipe        1,601,156    14,914,572  164 bits     207 s
nfm_rcache_pipe_a      445,566      5,633,153   150 bits     43 s
=====================  ===========  ==========  ===========  =========

The rows come from one run of ``make model`` on the pipeline model with the turns at E1, the closure of chains and the set claim. Every model passed with every cover reached. Each bug copy removes one rule from a model and is translated with ``--symmetry-reduction off --counterexample-trace full``, so that the records and trackers keep their names along the trace. The whole run, including 25 compilations, took 1,022 s, most of it in the compiler on the loaded machine. Every bug copy stopped with its expected counterexample. The bug copies and the properties that stopped them are listed below. The traces are left in the build folder as ``NAME.log`` and ``NAME.trace``, and the test numbers refer to section 6.

.. list-table::
   :header-rows: 1
   :widths: 22 44 28 6

   * - Bug copy
     - Rule removed
     - Stopped by
     - Test
   * - msg_wait_b
     - A miss behind its record's write-back waits for the B response
     - Ownership, one DRAM transaction per record
     - 1
   * - msg_credit
     - A refused credit claim leaves the line unchanged
     - Data, owning copy
     - 2
   * - msg_replay_order
     - The replay port takes the head of the chain
     - Order
     - 3
   * - msg_victim_tracker
     - A victim has no tracker
     - Ownership, trackers and lines agree
     - 4
   * - msg_replay_port
     - Replays do not wait for the tag stage
     - Deadlock
     - 5
   * - msg_flush_point
     - The walk waits for the noted operations and trackers
     - Flush
     - 6
   * - msg_flush_trackers
     - The walk waits for the noted trackers
     - Flush
     - 7
   * - msg_flush_joined
     - A tracker that a noted operation allocates or joins is noted
     - Flush
     - 7
   * - msg_flush_evict
     - Completion waits for write-backs issued after the flush point
     - Flush
     - 8
   * - pipe_snoop_hold_b
     - X snoops the write port while held (size B)
     - Data, stale copy
     - 9
   * - pipe_snoop_read
     - X snoops the write port in its read cycle
     - Data, stale copy
     - 10
   * - pipe_join_last
     - A join in the cycle of the last replay keeps the tracker
     - Data, applied exactly once
     - 11
   * - pipe_victim_inflight
     - A victim has no operation in X or E2
     - Ownership, E2 writes its own line
     - 12
   * - pipe_replay_array_b
     - A chain's later operation takes its line from the forwarding that reaches back across X's turn (size B)
     - Data, operation without its line
     - 19
   * - pipe_wait_b
     - A miss behind its record's write-back waits for the B response
     - Ownership, one DRAM transaction per record
     - 1
   * - pipe_flush_point
     - The walk waits for the noted operations and trackers
     - Flush
     - 14
   * - pipe_flush_evict
     - Completion waits for write-backs issued after the flush point
     - Flush
     - 15
   * - pipe_flush_write
     - A flush step waits while E2 writes its way
     - Flush
     - 16
   * - pipe_park_record
     - A later operation of a parked record parks behind it
     - Order
     - 17
   * - pipe_park_room
     - A record operation is accepted only while the park has room
     - Park
     - 18
   * - pipe_wake_tracker
     - A freed tracker wakes the parked operations
     - Deadlock
     - 18
   * - pipe_wake_b
     - A B response wakes the parked operations
     - Deadlock
     - 17

The counterexample of pipe_replay_array_b is a chain of two operations whose replay X's turn interrupts, so that the second operation enters nfm_exec with neither its fill nor a line from E2. The earlier copy pipe_replay_port, in which replays waited for the tag stage, is no longer a fault, because the later operations of a chain no longer depend on following each other in consecutive cycles. In the pipeline model the walk is also kept off a chain under replay by decision 14 of section 4, because E2 writes a replaying line in every cycle. Removing the noted-tracker rules there changes no result, so only the message model has bug copies for them. For the same reason a flush step never clears a dirty bit in the cycle in which E2 writes that line.

4 Decisions
===========

The models forced the following decisions. Each is stated as it should read in the specification.

1. An operation that has read its line compares its set and way with the nfm_exec write port in every cycle until it enters nfm_exec, from its read cycle on and also while the replay port holds it. On a match it takes the written line. This settles the held hit that used stale data (test 9).
2. The snoop includes the read cycle because the data array read returns the line from before a write in the same cycle. Without it, an update that follows another on the same line after a one-cycle gap reads the line in the cycle in which the first is written, gets the old line, and nothing forwards to it (test 10). The RAM wrapper needs no bypass for this.
3. nfm_exec forwards the line of its write stage to an operation entering its first stage on the same line. With decision 1 no other forwarding path is needed.
4. Once the replay port starts a chain it sends its operations in order until the chain is empty, and no other chain comes between. It takes turns with X, so at most one operation from X comes between two operations of a chain. Each operation after the first takes its line from the forwarding of nfm_exec, which reaches back across that one operation (decision 3 and the later nfm_exec stages of the RTL). Fills are replayed in the order in which they return. This replaces the earlier rule that the replay port goes first, under which a chain joined as fast as it replays held X back without a bound (test 19).
5. A tracker is freed in the cycle its last chained operation enters nfm_exec, unless an operation joins its chain in that cycle. The joining operation replays in the next cycle (test 11). The RTL frees it one cycle earlier, when the last operation leaves the chain for the replay register, and counts the line of the replay register as in flight until nfm_exec takes it.
6. A victim way has no tracker, no operation in the exec input register and no write in the nfm_exec write stage (tests 4 and 12).
7. A miss on a record whose write-back waits for its B response is parked until that B response, and its DRAM read follows it. The miss never takes the data from the write-back buffer (test 1). The message model still lets such a miss take a tracker that waits for the B response, which orders the DRAM read the same way.
8. An invalidate that misses takes a tracker and a victim like any miss. It marks its line dirty, issues no DRAM read and is ready for replay at once, and later operations on the record join its chain.
9. A record operation never waits at the tag stage. A miss that finds no free tracker, no free chain entry, or a dirty victim and a full write-back buffer is parked ready to retry, and so is a join while the chain buffer is full and a hit while the exec input register is held. While an operation is parked for a tracker or a chain entry, new misses and joins are parked as well unless at least two of each are free, so that a retry always finds the freed resource. A miss that finds no eligible way is parked until an event frees one (decision 16). Replays, fills and write-backs never wait for the tag stage (tests 5 and 13).
10. A refused export credit claim leaves the line and its dirty bit unchanged (test 2).
11. A write that changes a record sets the dirty bit. A line that has been filled and then only exported stays clean, and a clean line always equals the write-back entry of its record, or DRAM when there is none.
12. The flush request takes the arbiter grant in its own cycle, which is the flush point. Every operation passes the arbiter either before or after it.
13. At the flush point the flush notes every operation between the arbiter and the data write (tag stage, exec input register, chains, nfm_exec) and every busy tracker. A tracker that a noted operation allocates or joins later is noted too. The walk starts when every noted operation has written its line and every noted tracker has been freed. This settles the flush that missed an update waiting for a fill (tests 6, 7 and 14). Waiting for the noted operations alone is not enough, because a line whose chain still replays later operations stays reserved, and the walk skips reserved lines (test 7).
14. A flush step skips a way that a tracker holds. It waits at the tag stage while the nfm_exec write stage writes its way. Otherwise it reads a line allocated by an invalidate before its first write, which still holds the victim's bytes (test 16).
15. The flush completes when the walk has ended and every write-back issued from the flush point to the end of the walk has its B response, whether it was pending at the flush point or came from an eviction or from the walk. Waiting only for write-backs pending at the flush point loses a line that was dirty at the flush point and is evicted before the walk reaches it (tests 8 and 15).

16. A miss that finds no eligible way, or meets its record's write-back, is parked. Every later operation of a parked record is parked behind it, and so is every later miss of its set. Hits and chain joins on other records pass. Without the record compare, a later operation joins the chain of a tracker that the oldest parked operation of its record has just allocated, and overtakes the operations still parked (test 17).
17. A parked operation retries only when it is woken, by a freed tracker of its set, by a B response of its set or record, by the departure of the retry ahead of it, or at once when a way is held only between tag check and data write. An event that comes while the operation is on its retry is kept for it. Without the tracker or B response event a parked operation waits for ever (tests 17 and 18).
18. A record operation is accepted only while every operation that may still park finds an entry (test 18).
19. The flush point notes the parked operations as well, and the walk waits for them.

5 What the models leave out
===========================

The models leave out the following, to stay within the time limit or because the RTL tests cover it:

- record values and instruction arithmetic (the ghost bits of section 2 stand for them),
- more than one set, set indexing and record addresses,
- DRAM latency (fills and B responses come after any delay, and 115 cycles is not modelled),
- more than one write-back entry, so two outstanding write-backs of one record are never checked,
- pseudo-LRU, since any eligible way can be the victim,
- arbiter priorities between packets, commands, timeout checks and flush steps, and the age limit, so starvation is not checked (the deadlock check lets the sources stop),
- the fence, which appears only through the flush point at the arbiter,
- AXI IDs, bursts, error responses and reset,
- export and timeout check as kinds of their own. They take the path of an export-and-reset whose claim is refused or granted, so the message model issues export-and-reset only,
- the entry queue reservation that exports, export-and-resets and timeout checks take before the record arbiter (microarchitecture section 13.1). The credit claim in nfm_exec never waits, so the reservation changes no timing inside the record path,
- a third chain buffer entry (cut from three to two to stay within the limit on a loaded machine).

The pipeline model also leaves out the following:

- the export credit (an operation that keeps its line stands for a refused claim),
- the clean-line invariant of the message model,
- a second miss tracker, and more than two operations of one record in flight (the arbiter holds back a third), both cut to stay within the limit on a loaded machine,
- two ways and three records in one run, which are covered by the two sizes instead,
- separate packet and command inputs to the arbiter, which are one choice per edge here. The RTL arbiter holds command operations, timeout checks and flush steps back while few trackers or write-back slots are free. For operations that is one of the choices the model makes at each edge, and for a flush step it stands in for the step's wait in the tag stage for the write-back slot,
- T0 and T1 of the RTL tag stage, which are one stage T here. The RTL forms the valid, dirty, held and match masks of a set in T0, one cycle before the T1 decision, with the update of that cycle's T1 decision merged in, and it delays the tracker and B events of the park by one more cycle to match. The model decides on the state of the cycle itself, so neither the one-cycle-old view nor the delayed events are modelled. The record cache unit tests and the record order proof cover them,
- the race of a retry in T0 or T1 with a new operation of its record in the other stage. The RTL keeps the entry of a retry valid until the retry leaves, so the new operation still finds it,
- the data stage of the RTL, of which X stands for the room that a hit or an invalidate needs,
- the replay register of the RTL between the chain and nfm_exec, which nfm_exec takes at once here. The RTL frees the tracker when the last operation enters that register and counts its line as in flight, which the record order proof and the unit tests cover, with a checker assertion that no chain join meets the last pop of its chain,
- the spare rule with more than one tracker, because the model has one. A new miss or join beside an entry parked for a resource is parked here in every case,
- a flush step that parks for another pass over its set. Here it waits in the tag stage, as it did before the RTL parked it,
- the retry order of the RTL park among several sets, and the hit or join parked for room that waits for no older entry of its set. Here every entry waits behind the head. Whether parked operations retry in turn (a liveness property) is not checked, only that the record path drains once the sources stop,
- the park reserve of 5 entries and the retry choice among sets, because the model has one tag stage and one set. The reserve is checked by an assertion in the RTL checker instead,
- the two 32-bit halves of nfm_exec,
- the hold of an operation in the first nfm_exec stage behind an export-and-reset or timeout check of its line, because the model applies every result in E1 and has no late reset decision,
- the forwarding of nfm_exec stages E1 to E4 of the RTL, for which the data array read of a chain's later operations stands here,
- the two replays that the RTL replay port takes before X's turn. The model gives X a turn after every replay, which puts the same single operation from X between two operations of a chain,
- the closure of chains whose fills have returned, which needs a second tracker, and its delay,
- progress. The turns at E1, the closure and the set claim bound the waits of the record path, which the models do not check, because their properties are safety properties and the deadlock check lets the sources stop. The models check that these rules keep order and data. The bound is proved by the arrival task of the record order proof and asserted by the record cache checker.

6 Directed tests
================

Each counterexample becomes a directed test of the record path RTL. The tests use records of one set, and "hold" means that the testbench DRAM model delays a fill or a B response. Where a test needs the model's full set, the RTL test fills all eight ways. Every test ends by checking every record against the transaction-level model.

The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 52 42

   * - Test
     - Stimulus
     - Expected outcome
   * - 1
     - Update record A, which then sits dirty in its set. Misses on other records evict A, and its B response is held. Update A again. Run it once with gaps and once at full rate with the operations back to back.
     - A's DRAM read is issued only after the B response of its write-back, and the second update applies on top of the first.
   * - 2
     - Leave one free entry in A's export ring. Send two export-and-reset commands on A back to back, the first one a miss.
     - The first exports A and resets it. The second completes with ring full and leaves A and its dirty bit unchanged. After the ring drains, a third one exports the value that A kept.
   * - 3
     - Invalidate record A, which is not cached, and update A while the invalidate waits in its chain.
     - A holds the update alone (a packet count of 1).
   * - 4
     - Send misses on records A and B of one set back to back, holding A's fill.
     - B takes a different way, and A's fill lands in A's way.
   * - 5
     - Invalidate records of one set that are not cached until trackers hold every way. Send an update of one more record C of that set, and return the fills while C is parked.
     - The replays drain, a way becomes free, C is woken and completes. Nothing hangs.
   * - 6
     - Accept an export-and-reset on record A just before a flush request.
     - The flush completes only after A's operation has written its line and A has been written back and acknowledged.
   * - 7
     - Invalidate record A, which is not cached, just before a flush request, and update A right after the flush point so that it joins A's chain.
     - The walk starts only after A's tracker is freed. A is written back with the invalidate before the flush completes.
   * - 8
     - Invalidate record A just before a flush request. After the flush point, a miss on record B of the set evicts A before the walk reaches A's set, and the B response is held.
     - The flush completes only after the B response of A's write-back.
   * - 9
     - Record A is cached. Update A twice back to back, so that the second update reads the line while the first is in nfm_exec stage 1. Return the fill of a miss on record Y in that cycle, so that Y's replay holds the second update in X while the first is written (held hit using stale data).
     - The second update uses the result of the first.
   * - 10
     - Invalidate record A, which is not cached, then update A with a one-cycle gap, so that the update reads A's line in the cycle in which the invalidate is written.
     - The update sees the invalidated record (a packet count of 1) without any hold.
   * - 11
     - Update record A, which is not cached. Send a second operation on A so that it reaches the tag stage in the cycle in which the fill's only chained operation is replayed.
     - Both operations apply in order. The tracker is freed one cycle later, after the joined operation enters nfm_exec.
   * - 12
     - Record A is cached. Send an update of A, then a miss on record B of A's set in the next cycle, with every other way held by a tracker.
     - B does not take A's way while A's update is in X or nfm_exec. It is parked while no other way is eligible, and retries once A's update has been written.
   * - 13
     - Update record A, which is not cached, until A's chain fills the chain buffer, and send one more operation on A. Return A's fill while that operation is parked.
     - The fill replays A's chain, the freed entries take the waiting operation, and all of them apply in order.
   * - 14
     - Update record A, which is not cached, and request a flush while A waits for its fill. Hold the fill for 115 cycles (flush missing an update that waits for a fill).
     - The walk waits for A's fill, replay and write. A is written back and acknowledged before the flush completes, so a reset after completion keeps A's update.
   * - 15
     - Record A is dirty at the flush point. A miss on record B, accepted just after the flush request, evicts A before the walk reaches A's way.
     - The flush completes only after the B response of A's write-back.
   * - 16
     - After the flush point, invalidate record A, which is not cached, so that it takes a way that held another record. Time the walk so that its step on that way meets the invalidate's write.
     - The flush step waits one cycle and writes back the invalidated A. DRAM never receives the other record's bytes as A.
   * - 17
     - Update every way of one set, then evict them with misses on other records of the set while every B response is held for 2,000 cycles. Send seven updates of three of the evicted records among line-rate updates of other sets (``test_stalled_set_passed``, first part).
     - The updates of the evicted records are parked behind their write-backs and apply in order after the B responses. The record FIFO never pushes back.
   * - 18
     - Fill every way of one set with lines that a flush writes back, holding every B response for 2,000 cycles, and send misses on other records of that set among line-rate updates of other sets (``test_stalled_set_passed``, second part).
     - The misses are parked until the B responses free the ways, and the record FIFO never pushes back. The park never overflows.
   * - 19
     - Update record A, which is not cached, then miss on record B of another set, then update A in every cycle, so that A's chain is served and joined as fast as it replays while B's fill waits (``test_hot_chain_beside_waiting_fill``, from the counterexample of the arrival task of the record order proof).
     - A's chain is closed once B's fill has waited its delay, and every operation reaches nfm_exec within the arrival bound of the microarchitecture. The test reports the longest arrival.
   * - 20
     - Cache every way of one set, then send hits on these records in every cycle with one miss on another record of the set among them (``test_hot_set_miss_waits``).
     - At four ways the miss claims the set after two retries, the hits park behind it, and it takes a way. Every operation reaches nfm_exec within the arrival bound. The test reports the longest arrival.
