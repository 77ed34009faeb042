# Nectarine-FMU

Nectarine-FMU is a flow-monitoring offload engine for two 100 GbE receive
ports, written in SystemVerilog for a probe ASIC. It time stamps, checks and
parses every frame, classifies it against 32,768 exact-match rules and 64
wildcard rules, and then delivers the frame whole, trimmed or as a parsed
header to one of 16 host rings, aggregates it into a flow record, or drops it.
Flow records (1,048,576 of 64 bytes) live in DRAM behind a 512 KB record cache
and are exported on command or on timeout. Monitoring software changes rules
and exports records through a command ring while traffic runs. The block runs
in one clock domain at 575 MHz.

## Block diagram

```
  mac0_rx ─┐   ┌────────┐ cells  ┌──────────┐ frame data ┌─────────┐
  mac1_rx ─┼──▶│ nfm_rx │──────▶│ nfm_pbuf │──────────▶│         │──▶ m_host (AW/W/B)
  ptp_time ┘   └───┬────┘        └──────────┘            │         │──▶ irq[16:0]
                   │ descriptors                          │ nfm_out │
                   ▼                                      │         │
             ┌───────────┐   ┌────────────┐ deliveries    │         │
             │ nfm_parse │──▶│ nfm_exact  │─────────────▶│         │
             └───────────┘   │ nfm_wild   │              │         │
                             └────────────┘              │         │
                     table ops ▲      │ record updates    │         │
  m_host (AR/R) ◀─▶ ┌─────────┐│      ▼                   │         │
                    │ nfm_cmd │┘ ┌────────────┐ exports   │         │
                    │         │─▶│ nfm_rcache │─────────▶│         │
                    │         │  │ nfm_exec   │◀──▶ m_dram│         │
                    │         │──────────────────────────▶│         │
                    └─────────┘  └────────────┘ completions└─────────┘
                                       ▲
                                 ┌────────────┐
                                 │ nfm_export │   s_csr ◀─▶ nfm_csr
                                 └────────────┘
```

## Contents

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file, a file list per build (`nfm_top.f` is the whole block) |
| `rtl/check/` | Bound checker modules with the concurrent assertions (simulation only) |
| `include/nfm_regs.h` | Register header for software |
| `doc/interface.rst` | Specification: ports, formats, registers, ordering |
| `doc/microarchitecture.rst` | Units, pipelines, RAMs and budgets |
| `doc/design_review.rst` | Faults found in the architecture and later, their fixes and the tests that cover them |
| `doc/record_path_models.rst` | Murphi models of the record path protocol |
| `doc/test_plan.rst` | Test plan, coverage and formal results |
| `dv/` | cocotb testbenches, the reference model, the mutant table, gate-level testbench |
| `model/` | Murphi models (`make model`) |
| `formal/` | SymbiYosys proofs (`make formal`) |
| `syn/` | Elaboration checks, the ASAP7 synthesis and layout set-up and their report scripts, and the gate-level scripts |
| `tools/` | Hash table generator, the mutant script and the coverage script |

## Running

The test command is `make ci`, which runs `format`, `lint`, `elab`, `test`,
`coverage`, `formal` and `mutants`. `.ci/run` installs the Python packages into
a virtual environment and ccache from Debian, and runs it. Test modules run in
parallel with pytest-xdist, and mutants and proof tasks run side by side, all
from the core count (`JOBS`, default `nproc`). Each top-level test is its own
simulation on one shared build, and every Verilator build shares one compiler
cache. The tools expected on the path are Verilator 5.052, slang, Yosys with
`read_slang`, Verible, SymbiYosys and Python 3.11 with the packages in
`dv/requirements.txt`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang (warnings fail) on every file list in `rtl/` at full size, and again at the reduced size for `nfm_cmd`, `nfm_exact`, `nfm_pbuf`, `nfm_rcache` and `nfm_top` (waivers with reasons in `lint/waivers.vlt`, and 50 in-source `lint_off` pragmas in 31 RTL and checker files, most of them for signals read only by a checker, each beside its reason) |
| `make format` | Verible format check with the project's alignment settings |
| `make elab` | Yosys reads `nfm_top` and fails on a latch, a combinational loop, an undriven or multiply driven net, or a flip-flop that the reset sets (which it lists) |
| `make test` | Every unit test (full size and a small size) and the top-level tests, with assertions on, random initial state and line coverage |
| `make coverage` | Line and branch coverage of the unit and top-level tests, per unit and for the block, against 90 % each (exclusions with reasons in `dv/coverage_exclusions.txt`), and the test plan's cover points |
| `make formal` | SymbiYosys proofs of the cuckoo path, the re-plan write log, rule visibility against an abstract table and per-record order in the record cache, side by side from the core count; a task listed in `dv/known_failures.txt` may fail and is reported |
| `make formal-long` | The proof tasks listed in `formal/long_tasks.txt`, which take over ten minutes of processor time (outside CI) |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` against its row's test, side by side from the core count. Only a failing test, the cycle watchdog or a checker assertion is a kill |
| `make targets` | The 20,000-cycle rate runs of the requirements at the top level, one simulation per run, side by side (outside CI) |
| `make model` | The Murphi models (outside CI) |
| `make synth UNIT=...` | Synthesis of one unit or layout piece, or of `nfm_top` without `UNIT`, with timing at the WC and BC corners. It fails on a negative setup, hold, recovery or removal slack (outside CI) |
| `make pnr` | Layout of every unit at the reduced size through the stock OpenROAD flow, units over about 60,000 cells as the pieces of `syn/config.mk`, with a summary and sign-off of each piece. It fails if a piece misses the sign-off or stops. `UNIT=<piece>` lays out one piece (outside CI) |
| `make gates UNIT=...` | One unit synthesized by `syn/gates.sh` at the size of its tests (ABC's area script), in Icarus: a reset check from all-X state and the unit's own tests. `UNIT=nfm_top` makes one flat netlist of Yosys generic gates of the whole block instead and runs a reset check and one top-level test on it in Verilator (outside CI) |

Each stage prints its wall and processor time, and `.ci/run` closes with the
wall time, the processor time of the whole run and the load. Format, lint and
elaboration run beside the tests, and the later stages one after another.
Tests, proof tasks and mutants start longest first, from their measured
processor times, and the shared top-level build is made first. Verilator
builds compile the model code at -O1, except the reduced-size top-level test
and the mutant builds of `nfm_exact`, whose short simulations make -O0
cheaper, and a mutant stops at its first failing test. Each mutant's copy of
`rtl/` and its build are removed once its verdict is read, so that `make
mutants` needs under 1 GB of disk beside the logs. A listed known failure
that fails is reported as an xfail with its reason, one that passes as an
XPASS, and `make coverage`, `make formal` and `make mutants` print a line for
each listed item they accept. A test listed as `Name:latency` is accepted
only while the completion latency checks are all that failed, so a failure
of any other check of that test still fails the run and kills a mutant.

The CI times of this release are listed below. Processor time is user plus
system time.

| Machine | Run | Wall | Processor time |
|---|---|---|---|
| 8 cores (`JOBS=8`) | whole `.ci/run` on a clean clone with an empty HOME, on the final RTL and tests, alone on the machine: format 2 s, lint 22 s and elaboration 52 s beside the tests, test 334 s (198 passed, 18 xfailed, 1 xpassed, 26 skipped), coverage 4 s, formal 496 s (16 of 16), mutants 236 s (58 killed, 1 proved equivalent); passed | 1,086 s (18.1 minutes) | about 6,248 s |
| 2 cores (`taskset -c 0,1`, so `JOBS=2`) | whole `.ci/run` on a clean clone with an empty HOME, on the final RTL and tests of an earlier release: lint 29 s and elaboration 51 s beside the tests, test 669 s (197 passed, 10 xfailed, 1 xpassed, 18 skipped), formal 440 s (16 of 16), mutants 344 s (58 killed, 1 proved equivalent); passed. Not run on this release | 1,464 s (24.4 minutes) | about 2,887 s |

The xpassed test is the 3,000-cycle run of `SearchChurn`, which passes,
while its long run in `make targets` is a listed known failure under the
same name. The 26 skipped tests are the long runs, which `make targets`
runs. After the 8-core run only the README, a regrouping of `syn/config.mk` that
leaves every setting of every piece as it was, and one RTL comment changed
(format and lint were run on them).

The long target runs, the long proof tasks, the Murphi models, synthesis,
layout and the gate-level checks are not part of `make ci`, because together
they take far longer than the CI budget.

## Size parameters

The sizes are parameters of `nfm_top`, passed down to the units, with the full
sizes as defaults from `nfm_pkg`. Interface fields keep their full widths at
every size. The reduced size is the one used for layout and the reduced
top-level test (`dv/top/test_nfm_reduced.py`). It keeps every RAM that is a
macro at full size on a macro, which is why it has 32 trackers.

| Parameter | Full size | Reduced size |
|---|---|---|
| `EXACT_WAY_DEPTH` | 10,240 | 256 |
| `EXACT_STASH_DEPTH` | 8 | 4 |
| `CACHE_SET_COUNT` | 1,024 | 64 |
| `CACHE_WAY_COUNT` | 8 | 8 |
| `TRACKER_COUNT` | 64 | 32 |
| `CELL_COUNT` | 2,048 | 256 |
| `RECORD_COUNT` | 1,048,576 | 65,536 |

## Features

Every unit below is in `nfm_top` and runs in the top-level tests.

| Unit | What it does |
|---|---|
| `nfm_rx` | Two receive ports, time stamps at the first beat, frame checks with a counter per cause, cell writes, 256-byte window capture, descriptor FIFOs, round-robin merge with settings-commit markers and rule marks (a snapshot of both queues at each command fetch), reset-cut frames through the power-on in-frame flag, `tready` from a two-stage synchronizer so that it falls at a clock edge beside the flag |
| `nfm_parse` | Header walk at one packet per cycle: Ethernet, two VLAN tags, four MPLS labels, IPv4 with options, IPv6 with four extension headers, fragments, TCP, UDP, ICMP, ICMPv6; flow key and the 48-byte parsed-header record |
| `nfm_pbuf` | 2,048 cells of 256 bytes in eight 1R1W banks, writers kept in different banks by a choice searched on flops, one cell link RAM, chained reads at one beat per cycle, trimming, frees from four sources into per-bank bitmaps |
| `nfm_exact`, `nfm_wild` | Lookup arbiter with packets first and a 32-slot age limit, four H3-hashed ways of 10,240 entries, 8-entry stash, 64 ternary rules, one read point that also reports the newest rule mark, dispatch |
| `nfm_cmd` | Command ring fetch of no more commands than there are free command slots, started by the end of the exact table clear, every opcode, a rule mark request per fetched command with every table write held until its mark has passed the read point, duplicate check, four parallel cuckoo walks up to the depth setting (at most 8), two of them taking victims from a start way given by index bits, four read tags per command slot with walk reads ordered by the bound they can still meet, a search on a closed slot tuple ended after its first level, a search given up when a write frees a candidate slot or a stash entry of the add, candidate reads kept up to date write by write, re-plan only when a write fell in a set that the plan rests on, rule commands committed by rule (ring order per rule), adds into a full candidate set placed in the stash at once and moved into the ways in the background, two moves at a time, each giving up its slot to a waiting command, move count in add completions, record ranges and flushes issued beside rule commands and paced while packet updates back up, fence |
| `nfm_rcache`, `nfm_exec` | Record FIFO and arbiter (packet updates take trackers without a reserve, other sources wait while fewer than four are free, with one aged operation passed every 256 cycles), 1,024 x 8 tags in a two-stage tag pipeline (set state formed in T0, tag compare and a short action choice in T1, which never waits), 8,192-line 1R1W data array, 64 miss trackers with wait chains and a replay port (DRAM read issued from the tag stage, its address added a cycle ahead and held per tracker, tracker free at the pop of its last chained operation, 119 cycles for a chain of one, fills served in the order they return, chains closed to joins once a waiting fill has waited 1,024 cycles, a turn for the data stage after two replays), 16 parked operations for stalled sets, busy resources and records, with a set claimed by a miss that has retried twice without a way, write-back buffer, flush walker, DRAM master; NetFlow, NetFlow Extended, TCP flag counters and inter-arrival times with forwarding, export, export-and-reset, invalidate and timeouts that skip records with no packet since their reset |
| `nfm_export` | Timeout scan over the configured record range, each check issued with an entry queue slot reserved |
| `nfm_out` | Register slice on the buffer read data, 17 rings, entries packed on 16-byte boundaries through assembly registers, a 128-entry queue whose export slots are reserved at issue, so that export claims never wait and are refused only by a full or disabled ring, four queue slots kept from deliveries, a frame read queue as deep as the delivery slots, ring-full drops, bursts within 4 KB with completion bursts queued apart and written ahead of ring bursts, tails and interrupts on B responses, tails that move only forward over written entries, and a restart at `HEAD` after a `BASE` or `SIZE` write, whose values a ring takes only while it has no entry in flight |
| `nfm_csr` | AXI4-Lite registers, shadow settings and commit, 64 counters of 64 bits, ring and command-ring registers, interrupts and errors |

## Measured results

Each figure below was measured by the make target named beside it, in simulated
cycles at the 575 MHz clock. The targets are the customer's figures. The long
runs of `make targets` take one to ten minutes of processor time each.
All 26 were run in one run with four jobs (58.8 minutes, beside CI and
layout runs) on the final RTL of this release. The results are those of
the previous release, and the figures read again (`CompletionLatencyAllMiss`
and the listed latency misses) are unchanged. Twenty passed, among
them `CompletionLatencyAllMiss`, the three seeds of `RuleUpdateRate`,
`StashChurn`, `StashChurnBounds`, `SearchChurnSeed20262227` and four of the
five seeds of `ReducedSearchChurn`, and six failed and are listed known
failures: `SearchChurn`, `SearchChurnRecords`, `SearchChurnSeed20263227`,
`SearchChurnSeed20264227` and `ReducedChurnSeed20265230` on their latency
checks alone (known issues 3 and 30), and `SearchChurnSeed20265227`, on
which no add searched a path. The column "RTL" says which design each
figure comes from. A figure of an earlier release was measured on that
release's final RTL. Those runs were not read again for figures, and every
one of them passed again, or failed its latency check alone where it is
listed, on this release's RTL (`make targets` above, `make test`).

The requirement figures are listed below.

| Requirement | Target | Measured | RTL | Make target |
|---|---|---|---|---|
| No overload drop, both ports of back-to-back 64-byte wire frames, every frame a NetFlow update, 65,536 records so every access misses, 115-cycle DRAM, 20,000 cycles | 0 drops | 0 of 10,350 frames dropped, with an export issued at cycle 6,666 (done at 16,095) and a flush (`NoOverloadAllMiss`); 0 drops with a sequential record sweep (`NoOverloadSweep`) | an earlier release | `make targets` |
| The same traffic for 3,000 cycles on a cache whose 8,192 lines are all valid and dirty (filled by an invalidate range), so every miss writes back | 0 drops | 0 of 1,552 frames dropped; at the DRAM port 0.517 reads per cycle, outstanding reads peak 61 and mean 60.0 against 64 trackers, read lifetime 115 to 116 cycles, outstanding writes peak 37; with an export of 64 records and a flush beside it also 0 drops (outstanding reads peak 63) | an earlier release | `make test` (`NoOverloadDirtyCache`, `NoOverloadDirtyCacheExport`) |
| Rule updates at 85 % table load with lookups at full rate | one add or delete every 16 cycles, insertion failures under 1 % of adds | seeds 20261221, 20261222 and 20261223: 34,783, 34,801 and 34,809 rules (85 %), one update per 16.0 cycles, 0 insertion failures of 609, 618 and 622 adds, 0 overload drops, at most 5, 6 and 6 of 8 stash entries in use, at the reset `CUCKOO_DEPTH` of 8; every add was placed in a free slot or the stash, so no search was needed | an earlier release | `make targets` (`RuleUpdateRate`) |
| Completion latency under full traffic | 64 cycles from fetch, plus 64 per move of the command's own path and of the older commands it waits for by rule | `CompletionLatencyAllMiss` (the traffic of the first row for 20,000 cycles, 34,816 rules, 85.0 %): 1,251 adds and deletes at one per 16.0 cycles, 657 adds, all with no move, 0 insertion failures, 0 overload drops, every completion and record equal to the model, latency at most 50 cycles, mean 31.5, worst margin 14, 0 late, and 0 late in the table fill before the traffic. Under the lookup traffic of `RuleUpdateRate` on seeds 20261221, 20261222 and 20261223 at most 44 cycles, worst margin 20, 0 late; `StashChurn` at most 43, 0 late; `StashChurnBounds` at most 54, 1,254 rule completions after the fill, 0 late; sixteen adds and sixteen deletes in one doorbell at most 34 cycles (`BurstFetchLatency`). Adds that search a path with random IPv4 keys at 85 % load under line-rate lookups: `ReducedSearchChurn` at the reduced size on five seeds, 1,251 updates in 20,000 cycles each, 201 to 275 searching adds, no insertion failure, 0 late on four seeds (latency at most 259); `SearchChurn` at full size on five seeds, 626 updates in 10,000 cycles each, 0 to 122 searching adds, 0 late on seeds 20262227, 20263227 (after its fill) and 20265227. **Missed** by two updates, an add with 1 move 137 cycles after its fetch against 128 (`SearchChurn`, seed 20261227) and an add placed in the stash with no move at 74 against 64 (`ReducedChurnSeed20265230`), known issue 30. Adds into a place freed during their search 28 to 32 cycles (`StashDeleteAdd`, `FreedWaySlot`), at most 34 under line-rate lookups (`FreedPlacesLineRate`); adds that fail on a closed slot tuple 38 to 39 cycles (`InsertFailLatency`, `InsertFailPlaces`), 40 to 43 under line-rate lookups (`InsertFailLineRate`). **Missed** by an add that fails after a search of every level: 71 to 88 cycles in the four `ChainFail` tests, 100 in `ContestedAdds`, 98 in `CuckooDepthClamp` and `ResetReuseSettings`, and under line-rate lookups 161 for the one failed add of `SearchChurnRecords` (8,000 cycles with all-miss record traffic, where every other update met its bound), 182 on `SearchChurn` seed 20264227 and 114 for a failed fill add on seed 20263227, known issue 3; and behind an overload backlog (`BacklogRuleLatency`), known issue 5 | final | `make targets`, `make test` |
| Rule commands behind a record export | as above | an add and a delete 32 cycles after fetch behind an export over 65,536 records (4,096 entries written) (`RuleCommandsBehindExport`) | an earlier release | `make targets` |
| Command engine update rate at 85 % load (unit test, table model) | one per 16 cycles | one per 14.0 cycles, 0 of 200 adds failed | an earlier release | `make test` (`test_update_rate`) |
| Export of 65,536 records without traffic | no slower than before the export reservations (368,136 cycles), and from fetch to completion write within 1.1 n / R + 179 cycles, where R = min(1, 61 / 115, 64 / 80) records per cycle is the rate that trackers, DRAM and host allow (136,085 cycles, test plan section 2) | 129,187 cycles from the doorbell rung after the exact table clear (0.5073 records per cycle) and 129,129 cycles from fetch to completion write, both met (`ExportRateQuiet`) | an earlier release | `make targets` |
| Whole delivery of 64-byte and 69-byte wire frames on both ports | no drop | 0 drops at 20,000 cycles, 10,350 and 9,768 frames, every entry checked | an earlier release | `make test` (`WholeDelivery64`, `WholeDelivery69`), `make targets` |
| Sixteen heavy flows at line rate | no drop | 10,350 frames on 16 records, 0 drops | an earlier release | `make targets` (`HeavyFlows`) |
| Sixteen flows on one cache set at a tenth of line rate among all-miss traffic | no drop of other flows | 0 of 10,350 frames dropped, 0 records differing (`HotSetMixed`) | an earlier release | `make targets` |
| Sixteen flows on one cache set at line rate | no drop | **missed**: 6,658 of 10,350 frames dropped for overload, records correct (`FullSetFlows`, known issue 8) | an earlier release | `make targets` |
| One flow at line rate on both ports on a record that misses at the start, beside a timeout scan (a check every 4 cycles), twelve exports or exports-and-reset every 1,000 cycles and an export-and-reset of 1,025 records at 10,000 cycles on its cache set, 20,000 cycles | every export and completion equal to the model and within its watchdog deadline | 241 record commands, 1,265 export entries and 20 timeout exports, all equal to the model and in time; the 120 single-record commands ahead of the range completed at most 2,351 cycles after fetch, paced at one record per 256 cycles while the flow backs up; single records at most 15,228 cycles and the range 14,699 cycles from submission to the completion read; timeout exports 236 to 408 cycles after the commit that moved the scan; 4,115 of 10,350 frames dropped for overload (reported, known issue 26), the hot record equal to the rest (`HotRecordSetContention`) | an earlier release | `make test` |
| One flow at line rate on both ports after a timeout scan of one record every 16 cycles for 400 cycles | no drop | 0 of 1,552 frames dropped (`HotFlowAfterBriefScan`) | an earlier release | `make test` |
| Slow host during exports: host takes one write beat in four, all-miss traffic, timeout burst over 4,096 records and an export-and-reset of 1,024, 20,000 cycles | 0 drops, every export checked | 0 of 10,350 frames dropped, 4,096 timeout exports done by cycle 46,285 with 4,735 retries, the export-and-reset completed with ring full after 407 and its second pass sent all 1,024 (`SlowHostExports`) | an earlier release | `make targets` |
| Host write channel stalled for 1,000 cycles during a timeout burst and a command export, all-miss traffic | 0 drops | 0 of 2,070 frames dropped (`HostWriteStall`) | an earlier release | `make test` |
| Adds and deletes every 16 cycles at 85 % load with the stash full at the start, 20,000 cycles | every completion in its bound, failures under 1 % | `StashChurn`: 34,618 rules (84.5 %), the eight opening adds in the stash, 1,250 updates at one per 16.0 cycles, 526 adds, 0 insertion failures, 0 overload drops, 396 stash placements and 277 keys moved out, latency at most 43 cycles, worst margin 21, 0 late. `StashChurnBounds`: 34,618 rules, six opening adds in the stash and two that failed on the full stash before the deletes that follow them in the ring took effect (section 13.9 of the specification), 1,250 updates at one per 16.0 cycles, 527 adds, 2 insertion failures (0.4 %), 386 stash placements and 248 keys moved out, 1,254 rule completions after the fill checked against their bounds, latency at most 54, worst margin 10, 0 late | final | `make targets` (`StashChurn`, `StashChurnBounds`) |

Coverage, proofs and mutants are listed below.

| Check | Target | Measured | Make target |
|---|---|---|---|
| Line coverage of the RTL, unit and top-level tests merged | 90 % | 4,530 of 4,535 lines (99.9 %), lowest unit `nfm_rcache` at 99.6 %; the five lines no test reaches are listed in the known issues | `make coverage` |
| Branch coverage (if, case and conditional arms) | 90 % | 1,905 of 1,910 arms (99.7 %), lowest unit `nfm_out` and `nfm_csr` at 99.1 %; the five arms no test reaches are listed in the known issues | `make coverage` |
| Test plan cover points | every point hit | every point hit, by 119 top-level tests | `make coverage` |
| Cuckoo path (`nfm_cmd_path`) | proof | bounded, 12 cycles, pass | `make formal` |
| Re-plan write log (`nfm_cmd_write_log`) | proof | unbounded (k-induction, 20 steps), pass | `make formal` |
| Rule visibility against an abstract table (`nfm_cmd_visibility`), 2 stash entries, 2 to 4 slots per way, 3- and 4-bit keys | proof | bounded, pass: 10 cycles for the first table writes of any exact command, 18 cycles for every write of a one-move path from a full stash, 12 cycles for a background stash move into a free slot, 26 cycles for every write of a two-move path (cuckoo depth 2, table without stalls; 4 slots per way and 4-bit keys in `make formal-long`, passed at 24 cycles on the RTL before the command engine changes of this release, in 647 s and 742 s of processor time in two runs, and not run at 26 cycles) | `make formal`, `make formal-long` |
| Per-record order into `nfm_exec` (`nfm_rcache_order`), 2 sets x 2 ways x 2 trackers, from any cache contents with dirty lines | proof | bounded, 16 cycles, pass (273 s of processor time on the final RTL, beside other jobs); order and at most one arrival per operation through write-backs; a miss parked behind the write-back of its own record reaches `nfm_exec` in a 14-step trace (`cover_writeback`); an arrival of exactly 26 cycles is reached (`response_cover`); the arrival task (`response`, 70 cycles against the bound of 1,980 cycles at this size, 74 cycles deep, an operation offered in every cycle) is **undecided**: no failure in steps 0 to 72, stopped after 47 minutes on step 73 (known issue 11) | `make formal`, `make formal-long` |
| Mutants | 60 drawn, each caught or proved equivalent, at most two waived | 59 rows on the final RTL: 58 caught, row 30 proved equivalent (17,326 equivalence cells, `dv/mutants/equiv_30.ys`). Row 23 left the table in an earlier release because its line went with the old fetch space counter of the command engine. Rows 22 (`nfm_cmd_search.sv`), 31, 32, 37, 38, 39 and 41 (`nfm_cmd_engine.sv`), 33 (`nfm_cmd_order.sv`) and 40 (`nfm_cmd_commit.sv`) carry the line numbers to which the changes of this release moved their text. Rows 22, 26, 34, 44 and 48 name the test case that catches them, so each runs that case alone. Row 22 (the depth clamp) survived its former test `test_cuckoo` on this release's RTL, whose random table no longer needs a path longer than the depth setting, and names `test_cuckoo_depth_limit` now, which kills it | `make mutants` |

The coverage, proof and mutant figures come from runs of `make test`,
`make coverage`, `make formal` and `make mutants` on the final RTL of this
release, with `make formal` and `make mutants` run after `make coverage` on
the same build (CI timing above). CI repeats the checks on every run.

## Synthesis and layout

Unit synthesis in ASAP7 (`make synth UNIT=...`, the stock OpenROAD flow with
ABC's default speed script, pre-placement buffering and OpenSTA at the WC and
BC corners, ideal clock, port budgets of 35 % of the cycle measured from the
clock at one of the block's own flops) is listed below. A row whose first
column names no RTL comes from the final RTL. The target is a setup slack of
at least 0 at WC and a hold slack of at least 0 at BC, at 575 MHz. The reset
release is timed as recovery at WC and removal at BC from `rst_n`, which keeps
the port budget of the other inputs, with the reset nets ideal because they
have no buffer tree before placement. Its target is the same.

| Unit | Cells | Flip-flops | Macros | Area (um2) | Setup slack WC (ps) | Hold slack BC (ps) | Recovery slack WC (ps) | Removal slack BC (ps) |
|---|---|---|---|---|---|---|---|---|
| nfm_rx | 51,415 | 11,017 | 96 | 15,554 | +292.5 | +16.4 | +1,120.7 (from `por_n` through the reset gate of the receive ready synchronizer) | +12.5 |
| nfm_parse | 75,365 | 15,730 | 0 | 10,954 | +441.5 | +17.3 | +1,146.7 | +12.5 |
| nfm_pbuf | 126,617 | 7,675 | 528 | 158,531 | +44.9 | +17.3 | +1,146.7 | +12.5 |
| nfm_exact (RTL of the previous release, with `nfm_wild` before its rule groups) | 266,931 | 58,674 | 200 | 712,523 | +177.3 (`cmd_exact_op_valid` to `cmd_exact_op_ready`, port to port) | +17.1 | +1,146.7 | +12.5 |
| nfm_cmd, flat (RTL of an earlier release) | 259,034 | 32,805 | 28 | 38,196 | +87.9 | +12.0 | not timed | not timed |
| nfm_cmd, synthesized by modules (the engine, fetch and decode kept for ABC), RTL of the previous release | 249,448 | 35,666 | 16 | 37,477 | +76.4 (a best length register of one path of `u_search` into the need register of another) | +11.6 | not reported | not reported |
| nfm_rcache, reduced size (64 sets, 8 ways, 32 trackers), RTL before the E1 select change of `nfm_exec` and the packet output of the record arbiter | 94,870 | 16,496 | 60 | 24,942 | +185.4 | +0.2 | not timed | not timed |
| nfm_rcache, full size, RTL before the register changes of this release | 277,959 | 37,757 | 546 | 185,034 | +102.5 (worst path from `m_dram_bvalid` into the spare register of `u_tag`; `u_exec` +306.6, `u_track` +251.3) | +10.8 | +1,146.7 | +12.5 |
| nfm_exec | 21,919 | 4,405 | 0 | 3,316 | +207.2 (replay valid to replay ready, port to port) | +17.1 | +1,146.7 | +12.5 |
| nfm_export | 1,059 | 184 | 0 | 155 | +135.3 | +17.3 | +1,146.7 | +12.5 |
| nfm_out (RTL before the pop decisions moved out of `nfm_out_writer`) | 142,024 | 25,491 | 24 | 24,138 | +157.6 (a beat of `u_writer` into its position register) | +12.4 | +1,146.7 | +12.5 |
| nfm_csr | 41,751 | 7,335 | 0 | 5,995 | +748.5 | +17.1 | +1,146.7 | +12.5 |

With ideal reset nets the recovery and removal slack is set by the port
budget and the flip-flop pin, so it is the same in every unit. No flip-flop
is set by the reset (`make elab` fails on one), so every reset pin is a
RESETN pin, and removal at WC is +1.0 ps in every unit: the pin needs 29.0 ps
against the 30 ps minimum arrival of `rst_n`. The registers of `nfm_rx`,
`nfm_csr`, `nfm_cmd`, `nfm_exact`, `nfm_out` and `nfm_rcache` whose reset
value has 1 bits are held inverted, XOR-ed with that value or as the
complementary quantity. In this release `nfm_wild` (its rule groups),
`nfm_cmd`, `nfm_rcache` and `nfm_out` changed for their layout pieces, and
no unit synthesis at full size was run on their new RTL.

`make synth` without `UNIT` synthesizes and times `nfm_top` at full size,
with the larger units kept as modules for ABC, and ends with a sign-off line:
it fails on a negative setup, hold, recovery or removal slack at either
corner, as a unit run does. It was run on the final RTL of the previous
release, which differs from this release in the `nfm_wild` rule groups
(proved equivalent to the old `nfm_wild`, see below) and in the register
copies added to `nfm_cmd` and `nfm_rcache` for their layout pieces. It took
2 hours 32 minutes of wall time with the default three cores beside layout
runs, 1 hour 40 minutes of it in Yosys at a peak of 2.9 GB, and the timing
step held about 7.5 GB (its resident size, read while it ran). It misses setup at WC, so `make synth` fails.
The timing script counts cells per instance before the pre-placement
repair, which then added 165,316 buffers. The reset release is timed from
the last stage of the reset synchronizer, whose output net is ideal, to
every reset pin of the block. The per-instance figures are listed below.

| Instance | Cells | Flip-flops | Macros | Setup slack WC (ps), failing endpoints | Hold slack BC (ps) | Recovery slack WC (ps) | Removal slack BC (ps) |
|---|---|---|---|---|---|---|---|
| nfm_top (whole block) | 1,242,583 | 201,058 | 1,410 | -279.2, 1,079 | +10.8 | +1,146.7 (`por_n` into its synchronizer, from the port budget) | +12.5 (the same path) |
| u_rx | 41,001 | 11,017 | 96 | +267.0 | +31.1 | +1,662.8 | +17.9 |
| u_parse | 75,106 | 15,730 | 0 | +651.2 | +46.1 | +1,675.7 | +17.9 |
| u_pbuf | 130,261 | 7,675 | 528 | +101.1 | +36.7 | +1,675.7 | +17.9 |
| u_exact | 260,734 | 58,674 | 200 | +573.2 | +36.2 | +1,675.7 | +17.9 |
| u_cmd | 241,386 | 35,666 | 16 | -279.2, 556 (a walk's length register into the need register of another walk, across the kept `nfm_cmd_path` modules) | +12.0 | +1,675.7 | +17.9 |
| u_rcache | 275,182 | 39,101 | 546 | -109.4, 522 (the tracker's current id into the flush flag of the tag view) | +10.8 | +1,675.7 | +17.9 |
| u_export | 184 | 184 | 0 | +672.9 | +43.5 | +1,675.7 | +17.9 |
| u_out | 146,557 | 25,671 | 24 | -8.9, 1 (a writer beat into the entry queue read pointer) | +12.4 | +1,675.7 | +17.9 |
| u_csr | 46,797 | 7,335 | 0 | +748.7 | +29.3 | +1,675.7 | +17.9 |

The unit runs of `nfm_cmd`, `nfm_rcache` and `nfm_out` meet setup, because
there ABC maps the modules on each side of these paths together. A second
block run with a keep size of 50,000 cells, which would map them together
in the block as well, was stopped by the kernel's out-of-memory handler in
Yosys beside the layout runs and was not repeated.

Removal at WC is +1.0 ps at worst in the block run, on the `por_n` input,
so the release from the reset synchronizer is no worse at either corner.
Removal at BC is +17.9 ps at every reset pin behind the synchronizer. Every array over 4,096 bits sits on macros in
every run above, as the RAM mapping step of `make synth` reports.

Most cells of the larger units are accounted for as follows (from the
synthesis reports of the unit runs). In `nfm_pbuf` a 64:1 x 512-bit read
multiplexer over the 128-word bank macros takes about 68,000 cells. In
`nfm_exact` the 64 wildcard rules take about 43,000 flip-flops and their
compares about 20,000 XOR cells, the flop enables about 100,000 cells, and the
311-bit key is buffered to all 64 rules. `nfm_wild` stores a full 311-bit mask
per rule where two prefix lengths and six field enables would do, which is
listed in the known issues.

Layout runs at the reduced sizes, from one config (`syn/config.mk`) and one
SDC (`syn/constraint.sdc`). `make pnr` lays out every unit, and `make pnr
UNIT=<piece>` one piece. `nfm_top` is not laid out as one block: at the
reduced size it is about 918,000 cells, and a whole-block run failed in clock
tree synthesis after 8.4 hours. A unit of up to about 60,000 cells at the
reduced size is laid out whole. A larger unit is laid out as pieces: each of
its larger submodules alone, read from the unit's file list, with identical
instances laid out once, and the rest of the unit, in which
`syn/canonicalize.tcl` cuts out every instance of those submodules and makes
their connections ports of the unit (Yosys `expose -evert`). Every port of a
piece keeps the budgets of the SDC, so a path through a piece boundary is
timed as two port paths of 35 % of the cycle each. To make `nfm_wild` (about
184,000 cells flat) a set of pieces, its rules sit in eight `nfm_wild_group`
modules of eight rules each. A Yosys equivalence run on the bit-blasted
netlists of the old and new `nfm_wild`, with every flip-flop matched
(`equiv_make`, `equiv_simple`, `equiv_status -assert`), proved the two equal
at the ports. Its script is not part of the repository. The pieces are
listed below, with their cells and macros after synthesis at the reduced size
(`NFM_LAYOUT=1 NFM_SIZE=reduced make synth UNIT=<piece>`, run on the RTL
before the register changes of this release in `nfm_cmd`, `nfm_rcache` and `nfm_out`).

| Piece | Unit | Holds | Cells | Macros |
|---|---|---|---|---|
| `nfm_rx` | `nfm_rx` | the whole unit (no size parameters) | 51,415 | 96 |
| `nfm_pbuf` | `nfm_pbuf` | the whole unit | 54,343 | 64 |
| `nfm_parse` | `nfm_parse` | the unit without its five header steps | 53,062 | 0 |
| `nfm_parse_step` | `nfm_parse` | one header step | 10,281 | 0 |
| `nfm_exact` | `nfm_exact` | the unit without `nfm_wild` | 57,278 | 48 |
| `nfm_wild` | `nfm_exact` | the rule write decode and the group select | 8,364 | 0 |
| `nfm_wild_group` | `nfm_exact` | eight wildcard rules | 22,005 | 0 |
| `nfm_cmd` | `nfm_cmd` | the unit without the six pieces below | 70,633 | 6 |
| `nfm_cmd_fetch` | `nfm_cmd` | command fetch | 16,832 | 0 |
| `nfm_cmd_path` | `nfm_cmd` | one of the four path searches | 22,899 | 0 |
| `nfm_cmd_reads` | `nfm_cmd` | walk read order | 23,823 | 0 |
| `nfm_cmd_commit` | `nfm_cmd` | commit stage | 15,672 | 10 |
| `nfm_cmd_write_log` | `nfm_cmd` | write log | 10,683 | 0 |
| `nfm_cmd_replay` | `nfm_cmd` | read replay | 7,712 | 0 |
| `nfm_rcache` | `nfm_rcache` | the unit without the three pieces below | 47,051 | 34 |
| `nfm_exec` | `nfm_rcache` | the record instructions (a unit of its own as well) | 21,919 | 0 |
| `nfm_rcache_dram` | `nfm_rcache` | DRAM master and write-back buffer | 18,287 | 12 |
| `nfm_rcache_track` | `nfm_rcache` | miss trackers, fill RAM and chains | 15,586 | 14 |
| `nfm_out` | `nfm_out` | the unit without the two pieces below | 62,412 | 11 |
| `nfm_out_writer` | `nfm_out` | ring writer | 55,511 | 0 |
| `nfm_out_burst` | `nfm_out` | host write bursts | 29,811 | 13 |
| `nfm_out_reserve` | `nfm_out` | the queue reservation stage of `nfm_top` | 26 after layout | 0 |
| `nfm_csr` | `nfm_csr` | the whole unit | 41,751 | 0 |
| `nfm_export` | `nfm_export` | the whole unit | 1,059 | 0 |
| `nfm_reset_sync` | `nfm_top` | one reset synchronizer of `nfm_top` (two instances) | 5 | 0 |

Two pieces, the rest of `nfm_cmd` and the rest of `nfm_out`, are still above
60,000 cells.

`make pnr` runs the pieces from the list in the Makefile, as many at once as
the memory allows at 12 GB each (one on a 24 GB machine), and shares the
cores between them. Each piece goes through the stock flow to `finish`, then
`syn/pnr_sta.tcl` times the final layout at both corners with its extracted
parasitics and `syn/pnr_report.sh` prints the figures and a sign-off line.
A piece passes with every net routed, no violation left by the detailed
router, and no negative setup or hold slack at WC and BC. `make pnr` prints
the sign-off of every piece and fails if any piece misses, stops in the flow
or leaves no report. A run is judged at the end of detailed routing. Cells
are the standard cells of the final layout without tap and fill cells, and
utilization is their area with the macros over the core area. The runs of
this release are listed below. A run made outside `make pnr` used the same
flow, config and settings, and its figures were read with the same two
report steps.

| Piece | RTL | Result | Cells | Macros | Utilization | Nets routed / unrouted | Router DRC | WC setup / hold (ps) | BC setup / hold (ps) |
|---|---|---|---|---|---|---|---|---|---|
| `nfm_export` | final | pass | 1,175 | 0 | 43.5 % | 1,402 / 0 | 0 | +168.5 / +25.2 | +356.8 / +25.8 |
| `nfm_exec` | final | pass | 23,441 | 0 | 43.1 % | 24,447 / 0 | 0 | +121.2 / +17.1 | +329.5 / +19.2 |
| `nfm_reset_sync` | final | pass | 9 | 0 | 2.2 % | 10 / 0 | 0 | +980.2 / +22.6 | +1,062.2 / +23.2 |
| `nfm_out_reserve` | final | pass | 26 | 0 | 1.1 % | 34 / 0 | 0 | +308.7 / +26.4 | +423.1 / +24.7 |
| `nfm_parse_step` | final | pass | 12,847 | 0 | 16.7 % | 15,395 / 0 | 0 | +36.9 / +12.4 | +560.8 / +16.7 |
| `nfm_cmd_write_log` | final | pass | 14,622 | 0 | 11.5 % | 19,195 / 0 | 0 | +314.7 / +43.1 | +738.2 / +33.2 |
| `nfm_rx` | final | not finished: global routing left no overflow (27.8 % of the routing resource in use) and WC setup +15.2 ps with no hold violation, and detailed routing was stopped twice by the out-of-memory handler in its first iteration, at 15.9 GB | 56,303 after placement | 96 | 34 % after clock tree synthesis | | | +15.2 / 0 violations, after global routing | |
| `nfm_wild` | final, before its pin grouping | not finished: after global routing WC setup -1.9 ps on a pass-through path (a rule write bit to one group's port, placed on a far edge), detailed routing stopped by the out-of-memory handler at 9.4 GB | | 0 | | | | | |
| `nfm_out` (rest) | before the pop decisions moved out of `nfm_out_writer` | not finished: after clock tree synthesis WC setup -55.2 ps (the `ring_tail` input through the idle compare to the `ring_reload` output), global routing left 1,501 routing cells over capacity by one at the left and right die edges after 30 extra iterations and was stopped | 62,856 after synthesis | 11 | 33 % after clock tree synthesis | | | -55.2 / after clock tree synthesis | |
| `nfm_cmd_fetch` | final | pass | 17,438 | 0 | 42.4 % | 17,740 / 0 | 0 | +255.9 / +29.2 | +395.4 / +24.8 |
| `nfm_rcache_dram` | final | not finished: clock tree synthesis placed its cells beside the twelve macros with no detailed placement failure, after global routing WC setup -17.3 ps at 11 endpoints (`m_dram_bid` to the write-back release outputs, port to port), detailed routing left 5,021 violations after its first iteration and was stopped in its second | 18,287 after synthesis | 12 | | | | -17.3 / after global routing | |

The other pieces were not laid out in this release: `nfm_pbuf`, `nfm_csr`,
`nfm_parse`, `nfm_exact`, `nfm_wild_group`, `nfm_cmd`, `nfm_cmd_path`,
`nfm_cmd_reads`, `nfm_cmd_commit`, `nfm_cmd_replay`, `nfm_rcache`,
`nfm_rcache_track`, `nfm_out_writer` and `nfm_out_burst`. Their floorplan
settings in `syn/config.mk` (the die sizes of pieces bound by their ports,
the pin layers of the rest of `nfm_parse`, and `syn/pins_feedthrough.tcl`,
which places an input that only passes through beside the outputs it
drives) have not been run. So `make pnr` was not run whole, and it fails
today. Synthesis of the pieces at the reduced size with their port budgets
(`NFM_LAYOUT=1 NFM_SIZE=reduced make synth UNIT=<piece>`) showed setup misses
in the pieces of `nfm_cmd`, `nfm_rcache` and `nfm_out`, from paths that read
a register of another piece through a port and drive a port of their own
within the 521 ps left between two budgets. The register copies and moved decisions of this
release mend these in `nfm_cmd_path` (+140.7 ps in synthesis),
`nfm_cmd_replay`, `nfm_cmd_commit`, `nfm_out_writer` (+56.7 ps), the rest
of `nfm_out` (+57.9 ps) and `nfm_rcache_data` (the rest of `nfm_rcache`
from -719.5 ps to -214.6 ps), all cycle for cycle at the unit ports. Known
issue 2 lists what is left.

The detailed router needs more memory than the cell count suggests: about
6 GB for `nfm_parse_step` (13,000 cells), 8.6 GB for `nfm_exec`, over 9.4 GB
for the rest of `nfm_wild` and over 15.9 GB for `nfm_rx`. Several runs of
this release were stopped by the kernel's out-of-memory handler when two or
three detailed routing runs met on the 24 GB machine, so `make pnr` runs one
piece at a time there. At about an hour a piece, a whole `make pnr` takes
about a day on such a machine. The `nfm_exec` figures above come from its
third detailed routing run, restarted from the global routing result after
the first two were stopped, which took seven iterations (7,067, 1,028, 679,
33, 4, 4 and 0 violations) and 1 hour 27 minutes. The `nfm_export` run was
made before the piece mechanism was added to `syn/config.mk`, which does not
change a unit without pieces.

The gate-level checks (`make gates UNIT=...`) run on `make synth` netlists at
the size of each unit's own tests, in Icarus with the ASAP7 cell models and the
project's macro models, from the all-X state of the cell models (test plan,
section 7). The reset check holds the inputs at 0 and requires every
flip-flop with a reset to be known after the release. Data registers have no
reset by design, so flip-flops without one are counted but not checked. The
unit's port-only tests then run on the netlist beside an output monitor. In
both checks a control output must be known in every cycle from the first one
after reset, and a payload output in every cycle in which its valid is high.
The runs are listed below.

| Unit | RTL | Netlist | Reset check from all-X | Port-only tests on the netlist, with the output monitor |
|---|---|---|---|---|
| nfm_export | final | 1,337 cells, 184 flip-flops, 100 of them with a reset | pass: the 100 known, the 84 data flip-flops X, both control outputs known for 200 cycles | `test_nfm_export`, 8 of 8 pass; 6,944 cycles checked, `export_rcache_op` in 1,600 with its valid high; no unknown output |
| nfm_exec | an earlier release | 28,478 cells, 4,404 flip-flops, 10 of them with a reset | pass: the 10 known, 3,906 data flip-flops X, 10 control outputs known for 200 cycles | `test_nfm_exec_ports` with `NFM_PORTS_FULL=1`, 6 of 6 pass at the operation counts of the 6 RTL tests (16,504 line writes checked against the model); 22,625 cycles checked, with `exec_write_valid` high in 16,498, `exec_out_claim_valid` in 2,487, `exec_out_export_valid` in 1,775 and `exec_cmd_done_valid` in 2,881; no unknown output; 514 processor seconds for both checks, 119 for synthesis |
| nfm_parse | final | 68,348 cells, 15,730 flip-flops, 13 of them with a reset | pass: the 13 known, 15,717 data flip-flops X, both control outputs known for 200 cycles | `test_nfm_parse`, 8 of 8 pass; 8,421 cycles checked, `parse_exact_parsed` in 7,622 with its valid high; no unknown output |
| nfm_csr | final | 45,987 cells, 7,335 flip-flops, 7,161 of them with a reset | pass: the 7,161 known, 174 data flip-flops X, 12 control outputs known for 200 cycles | `test_nfm_csr_ports` (counters), 1 of 1 pass; 1,072 cycles checked, read data in 239 with `s_csr_rvalid` high, write response in 4; no unknown output; 404 s wall for synthesis and both checks. `test_reset_values` and `test_first_cycle_after_reset` of `test_nfm_csr`, run by name on the same netlist, 2 of 2 pass; 1,402 cycles checked with read data in 279, and 29 cycles over 3 reset releases; no unknown output |
| nfm_out | final | 144,234 cells, 25,491 flip-flops, 5,782 of them with a reset, 24 macros | pass: the 5,782 known, 19,709 data flip-flops X, 15 control outputs known for 200 cycles | `test_nfm_out_ports` with `NFM_PORTS_FULL=1`, 2 of 2 pass at 2,500 cycles of traffic each, the length of the matching RTL tests; 5,622 cycles checked, with `m_host_awvalid` high in 3,443, `m_host_wvalid` in 3,673, `out_pbuf_read_valid` in 988 and `out_pbuf_free_valid` in 2,195; no unknown output; about 1,870 processor seconds for synthesis and both checks |
| nfm_rcache, small size | final | 107,335 cells, 20,167 flip-flops, 1,115 of them with a reset, 40 macros | pass: the 1,115 known, 18,320 data flip-flops X at the release and 18,268 after 200 cycles, 19 control outputs known for 200 cycles | `test_nfm_rcache_ports`, 3 of 3 pass; 6,309 cycles checked, with `m_dram_awvalid` high in 301, `m_dram_wvalid` in 335, `m_dram_arvalid` in 234, `exec_out_claim_valid` in 137, `exec_out_export_valid` in 106 and `rcache_cmd_done_valid` in 100; no unknown output. Of these, `test_ports_streams_race` (three streams at once) checked 3,992 cycles, with 600 packet updates, 88 record commands and 74 timeout checks taken, 74 exports and 113 write-backs; the whole run (synthesis and both checks) took 1,195 s wall beside other jobs |
| nfm_rx | final | 54,393 cells, 11,017 flip-flops, 203 of them with a reset, 96 macros | pass: the 203 known, 10,814 data flip-flops X, 11 control outputs known for 200 cycles; 270 processor seconds for synthesis, timing and the check | none of its own (known issue 19). Its logic ran inside the `nfm_top` netlist below, of the RTL before the frame limit and merge port change, where five top-level tests took 1,795 beats on receive port 0 and 709 on port 1 |

The netlists of `nfm_export` and `nfm_parse` come from earlier releases whose
RTL of those units is the final RTL, synthesized with ABC's area script. The
`nfm_exec` row comes from the RTL of an earlier release, and its E1 select
change has not been run at gate level. The `nfm_csr`, `nfm_out`, `nfm_rcache` and
`nfm_rx` rows come from the final RTL, in which no flip-flop is set by the
reset, and ran two at a time beside other jobs. `nfm_cmd` and `nfm_exact`
have no gate-level run, because their unit tests read internal signals and
`dv/gates/gates_ports.py` has no output classes for them. A copy of the
`nfm_csr` netlist in which one flip-flop of `MAX_FRAME` resets to 0 instead
of 1 passes the reset check and fails `test_reset_values` (0x1ee read against
1,518), so a wrong reset value is found only where a port-only test reads it.
The `nfm_rcache` netlist is at the small size of its own tests (64 sets, 4
ways, 16 trackers, 65,536 records) rather than at the reduced size of the
layout. Processor times are user plus system time of `make gates` steps on a
shared machine. No netlist left a control output unknown
in any cycle after reset, or a payload output unknown while its valid was
high. A copy of the
`nfm_export` netlist with `export_out_reserve` driven from an undriven net
fails the reset check on that output from the first cycle after the release,
which shows that the check can fail.

`make gates UNIT=nfm_top` checks the whole block on one netlist (test plan,
section 7.4). Yosys reads the RTL with slang at the default sizes of the
top-level tests and synthesizes it flat into its own generic gates
(`synth -flatten -noabc`, no ABC and no cell library). The 33 RAM wrapper
instances (28 `nfm_ram_1r1w`, 5 `nfm_ram_1rw`) stay black boxes and are
simulated with their RTL models, and `nfm_reset_sync` is synthesized with the
rest. The netlist runs in Verilator with only the ports of `nfm_top` visible.
It runs without the bound checker modules, because a flat netlist has no unit
for them to bind into. Verilator has two states, so the reset check compares
five random initial states instead of starting from X. The netlist and the
runs, of the RTL of an earlier release, are listed below.

| Netlist | Check | Result |
|---|---|---|
| `nfm_top`, the RTL of an earlier release, default sizes: 768,052 cells, of which 579,604 generic gates (280,586 `$_MUX_`, 106,751 `$_AND_`, 95,411 `$_OR_`, 60,464 `$_XOR_`, 36,392 `$_NOT_`), 188,415 flip-flops (33,317 with an asynchronous reset, 5,280 with a synchronous reset or clear that Yosys found in the logic, 149,818 without a reset) and 33 RAM wrappers | synthesis | 584 processor seconds (831 s wall), 3.5 GB peak |
| | Verilator model | 352 processor seconds to verilate (4.9 GB), 879 C++ files compiled at -O0, 1,231 processor seconds for the model and the test together. An earlier build with every net public took 6.6 GB to verilate, and one of its files compiled at -O1 took gcc past 13 GB, so both were dropped |
| | reset check, seeds 1 to 5, 400 cycles after release each | pass: the 18 control outputs, and the 41 payload outputs while their valid was high, were the same in every cycle of the five runs; `rx_mac0_tready` rose 3 cycles after the release (RTL before the receive ready synchronizer, which adds a cycle); 10 processor seconds |
| | `AxiErrorResponses` of `test_nfm_top` with the output monitor | pass in 13,095 cycles, with the test's own checks against the reference model. In two states the monitor cannot see an unknown output and only counts. It counted the receive handshakes in 13 cycles on port 0 and 8 on port 1, `m_host_awvalid` in 16, `m_host_wvalid` in 22, `m_host_arvalid` in 6, each DRAM channel in 1, `s_csr_rvalid` in 745 and `s_csr_bvalid` in 115 |
| | `FrameChecksAndCommandErrors` and `WholeDelivery64`, run by name with `NFM_GATES_CASES` | both pass: every frame check on both ports and the bad commands in 11,400 cycles, with receive handshakes in 62 cycles on port 0 and 151 on port 1; 1,034 frames of 60 bytes at line rate on both ports in 1,993 cycles with no overload drop and 1,034 ring entries checked, with receive handshakes in 517 cycles on each port; 27 processor seconds for both |
| | `OnePortEndToEnd` and `ResetMidTraffic`, run by name | both pass: 32 rule adds, 400 frames on port 0 with record updates and the export of 48 records in 19,039 cycles, with receive handshakes in 1,170 cycles; `rst_n` in the middle of a frame on each port in 3,899 cycles over 3 reset releases, with `ERR_RESET_CUT` counted once per port; 42 processor seconds for both |
| | reset check in Icarus (`CHECKS=reset-icarus`) | not run: `iverilog` was still compiling the netlist, at 2.8 GB and 55 to 70 % of one core on the loaded machine, when the 45-minute limit of the run stopped it, so the reset check ran in Verilator only. An earlier attempt, on the same logic before its nets were split into bits, was stopped after 13 minutes of compiling to keep memory for the Verilator build |

A stand-in netlist with the ports of `nfm_top`, in which `rx_mac1_tready` is
gated by a flip-flop without a reset, fails the Verilator reset check (seeds 1
and 2 differ from the first cycle after the release), and the same stand-in
without that flip-flop passes, which shows that the check can fail. The probe
ran on the stand-in only and not on a changed copy of the block netlist,
whose second model build would have taken another 5 GB.
A second run of the whole `make gates UNIT=nfm_top` in a new build folder
made the same netlist, byte for byte, and passed both checks by default, with
the same 13,095 cycles of `AxiErrorResponses`. It took 588 processor seconds
for synthesis, 947 for the model build and the reset check (with the compiler
cache of the first build) and 24 for the test.

The outputs of each unit are classed as listed below, from the port names, the
stream table of the microarchitecture and the AXI channels of the
specification. An output that no valid qualifies is a control output.

| Unit | Class | Outputs |
|---|---|---|
| nfm_exec | control | `exec_track_ready`, `exec_data_ready`, `exec_write_valid`, `exec_tag_flight_valid`, `exec_out_claim_valid`, `exec_out_export_valid`, `exec_out_reserve_return`, `exec_cmd_done_valid`, `exec_export_sent`, `exec_export_retry` |
| nfm_exec | payload of `exec_write_valid` | `exec_write_line`, `exec_write_dirty`, `exec_write_epoch`, `exec_write_data` |
| nfm_exec | payload of `exec_tag_flight_valid` | `exec_tag_flight_line` |
| nfm_exec | payload of `exec_out_claim_valid` | `exec_out_claim_channel` |
| nfm_exec | payload of `exec_out_export_valid` | `exec_out_export` |
| nfm_exec | payload of `exec_cmd_done_valid` | `exec_cmd_done_slot`, `exec_cmd_done_exported`, `exec_cmd_done_ring_full` |
| nfm_export | control | `export_out_reserve`, `export_rcache_op_valid` |
| nfm_export | payload of `export_rcache_op_valid` | `export_rcache_op` |
| nfm_parse | control | `rx_parse_ready`, `parse_exact_valid` |
| nfm_parse | payload of `parse_exact_valid` | `parse_exact_parsed` |
| nfm_csr | control | `s_csr_awready`, `s_csr_wready`, `s_csr_bvalid`, `s_csr_arready`, `s_csr_rvalid`, `csr_settings_snapshot`, `csr_settings_inserted`, `csr_settings_active`, `csr_rx_commit_request`, `csr_ring_config`, `csr_cmd_ring`, `irq` |
| nfm_csr | payload of `s_csr_bvalid` | `s_csr_bresp` |
| nfm_csr | payload of `s_csr_rvalid` | `s_csr_rdata`, `s_csr_rresp` |
| nfm_out | control | `exact_out_delivery_ready`, `out_pbuf_read_valid`, `pbuf_out_data_ready`, `out_pbuf_free_valid`, `out_export_reserve_ready`, `out_cmd_reserve_ready`, `out_exec_claim_grant`, `cmd_out_completion_ready`, `out_csr_ring_tail`, `out_csr_ring_irq`, `out_csr_counter_inc`, `out_csr_host_write_error`, `m_host_awvalid`, `m_host_wvalid`, `m_host_bready` |
| nfm_out | payload of `out_pbuf_read_valid` | `out_pbuf_read_handle`, `out_pbuf_read_byte_count` |
| nfm_out | payload of `out_pbuf_free_valid` | `out_pbuf_free_handle` |
| nfm_out | payload of `m_host_awvalid` | `m_host_awid`, `m_host_awaddr`, `m_host_awlen`, `m_host_awsize`, `m_host_awburst` |
| nfm_out | payload of `m_host_wvalid` | `m_host_wdata`, `m_host_wstrb`, `m_host_wlast` |
| nfm_rcache | control | `exact_rcache_op_ready`, `cmd_rcache_op_ready`, `export_rcache_op_ready`, `rcache_cmd_done_valid`, `rcache_cmd_fence_passed`, `rcache_cmd_flush_done`, `exec_out_claim_valid`, `exec_out_export_valid`, `exec_out_reserve_return`, `rcache_csr_flush_busy`, `rcache_csr_dram_read_error`, `rcache_csr_dram_write_error`, `rcache_csr_counter_inc`, `m_dram_awvalid`, `m_dram_wvalid`, `m_dram_bready`, `m_dram_arvalid`, `m_dram_rready` |
| nfm_rcache | payload of `rcache_cmd_done_valid` | `rcache_cmd_done_slot`, `rcache_cmd_done_exported`, `rcache_cmd_done_ring_full` |
| nfm_rcache | payload of `exec_out_claim_valid` | `exec_out_claim_channel` |
| nfm_rcache | payload of `exec_out_export_valid` | `exec_out_export` |
| nfm_rcache | payload of `m_dram_awvalid` | `m_dram_awid`, `m_dram_awaddr`, `m_dram_awlen`, `m_dram_awsize`, `m_dram_awburst`, `m_dram_awlock`, `m_dram_awcache`, `m_dram_awprot` |
| nfm_rcache | payload of `m_dram_wvalid` | `m_dram_wdata`, `m_dram_wstrb`, `m_dram_wlast` |
| nfm_rcache | payload of `m_dram_arvalid` | `m_dram_arid`, `m_dram_araddr`, `m_dram_arlen`, `m_dram_arsize`, `m_dram_arburst`, `m_dram_arlock`, `m_dram_arcache`, `m_dram_arprot` |
| nfm_rx | control | `rx_mac0_tready`, `rx_mac1_tready`, `rx_csr_commit_inserted`, `rx_parse_valid`, `rx_csr_counter_inc`, `rx_csr_ready`, `rx_pbuf_cell_request`, `rx_pbuf_cell_open`, `rx_pbuf_write_valid`, `rx_pbuf_link_valid`, `rx_pbuf_free_valid` |
| nfm_rx | payload of `rx_parse_valid` | `rx_parse_desc` |
| nfm_rx | payload of `rx_pbuf_write_valid`, by port | `rx_pbuf_write` |
| nfm_rx | payload of `rx_pbuf_link_valid`, by port | `rx_pbuf_link` |
| nfm_rx | payload of `rx_pbuf_free_valid`, by port | `rx_pbuf_free` |
| nfm_top | control | `rx_mac0_tready`, `rx_mac1_tready`, `s_csr_awready`, `s_csr_wready`, `s_csr_bvalid`, `s_csr_arready`, `s_csr_rvalid`, `m_host_awvalid`, `m_host_wvalid`, `m_host_bready`, `m_host_arvalid`, `m_host_rready`, `m_dram_awvalid`, `m_dram_wvalid`, `m_dram_bready`, `m_dram_arvalid`, `m_dram_rready`, `irq` |
| nfm_top | payload of `s_csr_bvalid` | `s_csr_bresp` |
| nfm_top | payload of `s_csr_rvalid` | `s_csr_rdata`, `s_csr_rresp` |
| nfm_top | payload of `m_host_awvalid` | `m_host_awid`, `m_host_awaddr`, `m_host_awlen`, `m_host_awsize`, `m_host_awburst`, `m_host_awlock`, `m_host_awcache`, `m_host_awprot` |
| nfm_top | payload of `m_host_wvalid` | `m_host_wdata`, `m_host_wstrb`, `m_host_wlast` |
| nfm_top | payload of `m_host_arvalid` | `m_host_arid`, `m_host_araddr`, `m_host_arlen`, `m_host_arsize`, `m_host_arburst`, `m_host_arlock`, `m_host_arcache`, `m_host_arprot` |
| nfm_top | payload of `m_dram_awvalid` | `m_dram_awid`, `m_dram_awaddr`, `m_dram_awlen`, `m_dram_awsize`, `m_dram_awburst`, `m_dram_awlock`, `m_dram_awcache`, `m_dram_awprot` |
| nfm_top | payload of `m_dram_wvalid` | `m_dram_wdata`, `m_dram_wstrb`, `m_dram_wlast` |
| nfm_top | payload of `m_dram_arvalid` | `m_dram_arid`, `m_dram_araddr`, `m_dram_arlen`, `m_dram_arsize`, `m_dram_arburst`, `m_dram_arlock`, `m_dram_arcache`, `m_dram_arprot` |


## Known issues

Each open issue is listed with its reason. Tests that fail on the design are
listed in `dv/known_failures.txt`, with the proof task whose bound fails,
and the test runner, `make coverage` and `make formal` accept these and no
others. An accepted failure is reported in the CI output as an xfail with its
reason, and a listed test that passes as an XPASS.

1. Timing closure is incomplete at full size, and `make synth` fails its
   sign-off. The block run, on the final RTL of the previous release, misses
   setup at WC by 279.2 ps at 556 endpoints in the command engine (a walk's
   length register into the need register of another walk, across the kept
   `nfm_cmd_path` modules), by 109.4 ps at 522 endpoints in the record cache
   (the tracker's current id into the flush flag of the tag view) and by 8.9
   ps at one endpoint in `nfm_out` (a writer beat into the entry queue read
   pointer). The unit runs at full size meet setup, `nfm_cmd` at +76.4 ps,
   `nfm_rcache` at +102.5 ps and `nfm_out` at +157.6 ps, and so does every
   other unit, `nfm_pbuf` at +44.9 ps, all on the RTL before the register
   copies of this release. No block or unit synthesis at full size was run
   on the final RTL of this release. Recovery and removal pass in every run
   (known issue 31).
2. `make pnr` fails. Seven of its 25 pieces meet the sign-off on the final
   RTL (`nfm_export`, `nfm_exec`, `nfm_reset_sync`, `nfm_out_reserve`,
   `nfm_parse_step`, `nfm_cmd_write_log` and `nfm_cmd_fetch`), and the
   others have no finished layout. `nfm_rx` passed global routing with
   no overflow and +15.2 ps at WC, but its detailed routing needs more than
   15.9 GB and was stopped twice by the out-of-memory handler.
   `nfm_rcache_dram` misses setup by 17.3 ps after global routing on a port
   to port path and was stopped in detailed routing. The rest of `nfm_wild`
   missed by 1.9 ps after global routing on a pass-through bit whose pins
   were placed apart (the pin grouping made for it is not run). The rest of
   `nfm_out`, on RTL before its pop change, missed by 55.2 ps after clock
   tree synthesis on the `ring_tail` to `ring_reload` path and did not clear
   global routing congestion at its pin-crowded die edges. Synthesis of the
   pieces shows misses still open in `nfm_cmd_reads` (-183.2 ps, the path
   read need into the read load), the rest of `nfm_cmd` (-316.3 ps at 1,999
   endpoints, and at 70,633 cells it is also above the routable size, so
   `nfm_cmd` needs another split), the rest of `nfm_out` (62,856 cells, also
   above it) and the rest of `nfm_rcache` (-214.6 ps, the replay tracker id
   into the T1 allocation decision of `nfm_rcache_tag`, and -30.9 ps on
   `cmd_rcache_op_valid` to `cmd_rcache_op_ready`). `nfm_pbuf`, `nfm_csr`,
   `nfm_parse`, `nfm_exact`, `nfm_wild_group`, `nfm_cmd_path`,
   `nfm_cmd_commit`, `nfm_cmd_replay`, `nfm_rcache`, `nfm_rcache_track`,
   `nfm_out_writer` and `nfm_out_burst` were not laid out. `make synth
   UNIT=nfm_wild` stops in its timing step, which requires a reset net that
   the rest of `nfm_wild` no longer has. So `make pnr` sign-off, and with it
   a release, is not reached.
3. An exact add that finds no slot, path or stash entry outside a closed
   slot tuple searches every level, one lookup round trip per level, and
   completes with insertion failed after its bound of 64 cycles, because a
   failure counts no move: 100 cycles in `ContestedAdds`, 98 cycles for a
   nine-move path at a depth setting of 15 (`CuckooDepthClamp`) and at the
   reset depth after an `rst_n` that follows use (`ResetReuseSettings`), and
   71 to 88 cycles for an add whose only path is a chain that no walk
   follows (the four `ChainFail` tests, alone, beside an add of one move and
   under lookups at 40 % of line rate). Under line-rate lookups a walk level
   takes about two round trips, because packets go first at the lookup
   arbiter, and such adds take longer: 161 cycles for the one failed add of
   the long `SearchChurnRecords` run (all-miss traffic), 182 cycles for the
   failed add of `SearchChurnSeed20264227` and 114 cycles for a failed add of
   the table fill of `SearchChurnSeed20263227`. A search on a closed slot
   tuple ends after its first level, so `InsertFailLatency`,
   `InsertFailPlaces` and `InsertFailLineRate` pass (38 to 43 cycles). An
   add that takes a place freed after several levels of its search counts no
   move either (design review section 8). A largest depth of 3 met the bound
   without traffic (56 and 57 cycles) but not under line-rate traffic (64 to
   66 cycles in a probe run of an earlier release), and a table model of the
   specification then failed about 4 % of adds at 85 % load over a long
   churn, so the largest depth stays at 8 (reset value 8). Meeting the bound
   needs the bound to count search levels or search reads to get lookup
   slots ahead of packets, which the requirements and the architecture rule
   out. Re-plans have no bound. A priority flag that bounded them at four
   held younger commands behind a re-planning add for its whole search (a
   delete up to 135 cycles after fetch in `StashChurnBounds`), so it was
   taken out, and the command engine unit test `test_replan_bound`, which
   checks the bound, fails (listed: adds whose searched sets younger
   modifies keep writing, up to 344 cycles after their fetch against 192).
   A stash write alone does not make a searching add plan again.

4. The fetch requests no more commands than there are free command slots
   (section 7.1 of the specification), so sixteen commands in one doorbell
   complete at most 34 cycles after their fetch (`BurstFetchLatency`). With
   four slots, at most four commands are in flight from the read request to
   their completion, so the update rate of one command per 16 cycles holds
   only while the host answers command reads within about 17 to 31 cycles
   (an estimate of the design review, not measured). The specification does
   not state a host read latency. Commands fetched in one burst behind a
   fence still wait for its marker trip (68 cycles against 64 behind two
   fences in `RuleRace1` with the shared latency check of the testbench, on
   the RTL of an earlier release).
5. A table write waits for the rule mark of its fetch, which waits behind
   every descriptor queued at the fetch, and then for a slot at the lookup
   arbiter. Behind 13 to 41 queued descriptors a wildcard add and an exact
   add complete 75 to 97 cycles after fetch (92 in `BacklogRuleLatency`,
   92 and 97 in `BacklogRuleWrites`, 75 to 94 in `WritesBehindBacklog`).
   The descriptors queue because the bursts of these tests are one-beat
   frames sent back to back, faster than line rate. The wait is the
   ordering rule of section 13.1 of the specification, and the engine
   cannot shorten it.
6. The shared latency check of the testbench is on in every top-level test.
   At the end of a test it holds every rule command to 64 + 64 x M cycles
   from its fetch, with M the moves of its own path and of the older
   commands it waited for by section 13.9, and with the time of a record
   command or flush ahead of a fence it waited behind added. It does not
   check record commands, whose bound is measured at the command engine's
   record port, which the testbench does not see, and it does not take off
   the cycles in which the completion ring is full. A test that fails this
   check alone is listed with the latency scope. In `make test` these are
   `CuckooDepthClamp`, `ResetReuseSettings`, `ContestedAdds` and the four
   `ChainFail` tests at both sizes (known issue 3), `BacklogRuleLatency`, `BacklogRuleWrites` and `WritesBehindBacklog`
   (known issue 5), `CompletionAheadOfBursts` and `CompletionRingFull`,
   whose completions wait while the test holds the host write channels (up
   to 521 cycles) or disables the completion ring (up to 3,111 cycles),
   waits that section 7.7 of the specification does not exclude, and
   `RuleRace1`, where an exact add fetched behind two fences under traffic
   completes 68 cycles after its fetch against 64. In `make targets` these
   are the long runs of `SearchChurn`, `SearchChurnRecords`,
   `SearchChurnSeed20263227`, `SearchChurnSeed20264227` and
   `ReducedChurnSeed20265230` (known issues 3 and 30). The 3,000-cycle
   `SearchChurn` run in `make test` passes and is reported as an XPASS under
   the same listing.
   The moves that an older command adds to the bound of a command waiting
   for it are exercised by `MovesOfWaitedCommands`, which passes (a modify
   behind a two-move add of its key 67 cycles and an add behind a fence 95
   cycles after fetch, each against 192). The own checks of `RuleRace1` to
   `RuleRace3` restart the 64-cycle clock at the completion of an older
   command or fence, which is looser than section 7.7.
7. Stash moves can be dropped and restarted by waiting commands without a
   limit on how often. Under one add or delete every 16 cycles at 85 % load
   the stash drains (unit test `test_stash_drain`: least 0 entries, mean
   2.60), and in the 20,000-cycle `StashChurn` run 0 to 4 entries are known
   held after the first 2,000 cycles. Stash moves keep at most three reads
   in flight and read only while no walk read of a command waits, a move
   takes a command slot only while more slots are free than commands have
   been requested, and a move starts no write while an add searches for a
   path. Under a steady stream of adds that search, moves therefore read and
   write little, and no test measures how long the stash then stays full.
8. Sixteen flows on one cache set at line rate lose frames for overload
   (`FullSetFlows`, 6,658 of 10,350 frames), because misses on the set wait
   for its ways. Records stay correct.
9. While trackers or write-back slots are short (fewer than four free),
   command operations, timeout checks and flush steps pass the record
   arbiter once every 256 cycles, so under all-miss traffic at line rate a
   command export runs at about one record per 256 cycles. Record ranges
   are also paced while packet updates back up, so under a very slow host a
   command export runs at one record per 256 cycles. Packet updates are not
   affected.
10. A miss parked for a tracker, chain entry or write-back slot retries once
    in three cycles, one retry at a time, so a burst of misses that finds
    the trackers all busy drains slowly. Every later operation of a parked
    record parks behind it, also when it was parked behind a closed chain or
    a claimed set, so a record offered faster than one operation per three
    cycles leaves the park only once its offers slow down. The closure delay
    keeps this off hot chains under packet traffic, and no target run showed
    it. The 64 write-back slots hold a mean
    DRAM write response time of up to 118 cycles, a figure the
    specification does not give. The testbench DRAM answers writes after 20
    to 90 cycles.
11. The formal proofs are bounded. The visibility proof covers every write
    of a path of one and two moves, but the two-move task assumes a table
    that never stalls, and no path of three or more moves, no stash move
    that needs a path, and no two overlapping commands beyond one command
    beside a stash move are proved. The visibility task `reach` took 572 s
    at a machine load of about 10, but about 33 minutes at a load of 24,
    past the 30-minute task limit of `make formal`. The record arrival
    bound of the microarchitecture is 1,980 cycles at the size of the
    record order proof, where task `response` of `nfm_rcache_order` asserts
    a tighter 70 cycles, 74 cycles deep, with an operation offered in every
    cycle and DRAM answering 1 to 3 cycles after each address. On the RTL
    of an earlier release the task was not decided: `abc bmc3` found no failure in steps 0 to
    72 and was stopped after 47 minutes on step 73, and an `abc pdr` run
    after 28 minutes, so it stays in `make formal-long` and is listed as a
    known failure, and the bound is checked in simulation only (known issue
    23). Before an earlier release's change the task failed at any bound (26, 40 and 56 cycles, at steps
    28, 42 and 58), because a returned fill waited while the chain ahead of
    it was joined as fast as it replayed, and a miss parked for a way was
    held off while hits kept every way of its set in flight. Fills are now
    served in the order they return with chains closed after a delay, the
    replay port gives the data stage a turn after two replays, and a miss
    that has retried twice claims its set. The harness offers timeout
    checks and command operations on any record, more freely than
    `nfm_export` and `nfm_cmd` do. The order proof (`bmc`, 16 cycles) does
    not reach the closure, whose delay is 32 cycles at that size.
12. Five branch arms are not reached by any test: in the record cache tag
    stage a flush step whose candidate lines are all busy (it parks and
    retries, and its line is one of the lines not reached), one arm in the
    settings commit (the commit done in the cycle of its insertion), one in
    the ring writer of `nfm_out`, the flush room choice of the completion
    ring in the same writer, and in `nfm_cmd_track` the lost flag of a
    candidate read that more writes passed while it was out than the write
    log holds (its line is one of the lines not reached). That flag guards
    a case the lookup pipeline does not produce, because a read is passed
    only by the writes that enter the pipeline during its round trip, about
    nine, against a log of 16; it was kept rather than relied on. They are
    not excluded, because the exclusion file works by line and the other
    arm of each line is reached. Three more lines are counted as not
    reached: the default arm of the command fetch state machine, which no
    state reaches, and the bodies of two functions of the record cache
    package, which are evaluated only when the design is elaborated. They
    are not excluded either.
13. `nfm_wild` stores a 311-bit mask per rule where two prefix lengths and
    six field enables would do, and `nfm_ram_1rw` holds its read data during
    a write, which the macro does not need.
14. The parse window is the first 256 bytes. A header stack that ends past
    byte 256 is flagged truncated and classified without its ports.
15. Several tests reach internal signal names: the counter test of
    `nfm_csr`, the record execution unit tests, the rule-visibility checker
    and the proofs of `nfm_cmd` and `nfm_rcache`, the receive unit test
    (buffer free lists) and `RuleUpdateRate` (the engine's stash copy). A
    rename there breaks them. These tests run on RTL only.
16. In-source lint pragmas (50, listed by `grep -rn lint_off rtl`) each carry
    a reason, but they are not collected in the waiver file. Those in the
    record cache hide unused bits that appear at the reduced size only
    (`track_tag_release_line` and `wb_tag_release_line` bits 12:9 in
    `nfm_rcache_tag`, `exec_write_line` and `track_tag_flight_line` bits
    12:9 in `nfm_rcache_tag_view`, and the top bit of `m_dram_bid` and
    `m_dram_rid` in `nfm_rcache_dram`), and the fields of the data stage
    item other than its way in `nfm_rcache_tag_view`.
17. `SearchChurn` and `SearchChurnRecords` (`make targets`) measure the
    insertion failure rate with random keys at 85 % load: 0 of 313 and 1 of
    251 adds failed, with 61 and 128 adds searching a path. In
    `RuleUpdateRate`, `StashChurn` and `CompletionLatencyAllMiss` every add
    is placed in a free slot or the stash. A table model of the
    specification built for the design review (4 ways of 10,240 slots, an
    8-entry stash, the walks as specified) fails 0.38 % of adds at depth 8
    over 50,000 churn adds, and about 4 % at depth 3, which is why the
    largest depth stayed at 8. The same model shows that the way index
    (h x 5) >> 3 maps some slots from twice as many hash values as others.
18. CI met its 60-minute aim on two cores with 24.4 minutes in the previous
    release, and this release was not run on two cores. On eight cores it
    took 14.9 minutes alone on the machine, against 13.0 minutes beside
    other jobs in the previous release, with 25 more test cases, eight of
    them in `make test`. Proof tasks still prepare the command
    engine design once per task, and every mutant rebuilds its whole unit
    model, because Verilator puts the model code of a one-job build in one
    compile unit.
19. The netlists run port-only tests, which check less than the RTL tests
    of the same units. `nfm_exec` runs six port scenarios at the operation
    counts and rates of the six RTL tests, with E0 holds seen only as
    operations not taken. `nfm_out` runs two tests at the 2,500 cycles of
    traffic of the matching RTL tests, without the check of the design's own
    reservation count, and the other 15 RTL tests do not run on a netlist.
    `nfm_rcache` runs at the small size only. Its stream race test cannot
    see the arbiter order, so it accepts any order per record that the port
    handshakes allow and that gives the record's exports and final image.
    It leaves the order of a packet update and a later command or check
    open as far back as the update's own handshake, and it compares the
    completions per slot and the refused checks in total rather than per
    operation. The `nfm_csr` counters are read only and cleared by reset,
    so a carry of a low half needs 2^32 increments of one counter, at
    least 858,993,460 cycles with all five sources. No port-only test
    reaches one, on the RTL or on a netlist, and only the RTL-only
    `test_counters` does, by preloading the counter flops. `nfm_rx` has a
    reset check on its netlist but no port-only test, because its unit
    tests drive it together with `nfm_pbuf` and the specification does not
    define the `rx_pbuf_*` cell handshake well enough for a model at the
    ports, so `make gates UNIT=nfm_rx` fails at its tests step. Its logic
    runs at gate level only inside the flat block netlist of `make gates
    UNIT=nfm_top`, where its own ports are gone. There five top-level
    tests, among them `FrameChecksAndCommandErrors` (every frame check on
    both ports), `WholeDelivery64` (line rate on both ports) and
    `ResetMidTraffic` (reset in mid-frame on each port), took 1,795 beats on
    receive port 0 and 709 on port 1 and checked the frames through the
    counters and the host rings. This covers less than the `nfm_rx` unit
    tests, for example no overload drop. Flip-flops without a reset are
    not checked in the unit netlists, so a data flip-flop that reaches a
    control output is found only when a test drives it there. The block
    netlist runs one top-level test by default and four more by name, in
    two-state Verilator and without the bound checker modules, and its
    reset check compares five random initial states for 400 cycles rather
    than starting from X, because Icarus did not finish compiling the
    netlist within 45 minutes.
20. The 20,000-cycle run of `StashChurnBounds` had never finished before this
    release, because the test searched the model table for a free slot in a
    way that the fill at full load leaves full, in a Python loop that never
    handed control back to the simulator, so the cycle watchdog could not
    stop it. The test now takes its slots from the empty table before the
    fill and passes. A testbench loop that never waits for a clock edge is
    still stopped only by the wall-clock limits of the runners.
21. A completion entry goes ahead of ring bursts already queued for the host
    (`CompletionAheadOfBursts` passes), and queued frame reads no longer
    refuse deliveries, because the frame read queue of `nfm_out` is as deep
    as the 124 entry queue slots that deliveries can hold. Once deliveries
    hold all 124 slots behind a stalled host, the delivery port closes, the
    held delivery stops the lookup stream, and a rule command behind it
    completes only after the host writes resume. Removing that hold needs
    the lookup stream to pass a held delivery in `nfm_exact`, which was not
    done.
22. Without packet traffic a record range runs at the rate that the miss
    trackers allow: 65,536 exports in 129,187 cycles from the doorbell
    (0.5073 records per cycle, `ExportRateQuiet`), because the range pacing
    now starts only after a 32-cycle wait at the record arbiter during which
    a packet update was offered beside the waiting operation. The check of
    `ExportRateQuiet` allows 1.1 n / R + 179 cycles, where the factor 1.1 is
    the test's allowance for tracker hold time beyond the DRAM round trip,
    a figure the specification does not give.
23. The record cache checker (for one watched operation at a time) and the
    record order checker (for every operation) assert the arrival bound of
    the microarchitecture (2,301,172 cycles at full size for their DRAM
    answer limit of 255 cycles) from the arbiter to `nfm_exec`, in every
    simulation in which DRAM takes every request at once and answers within
    255 cycles. No test has fired either. The bound is far above what the
    tests see: the longest arrival in the record cache unit tests is 8,921
    cycles (`test_all_miss_beside_commands`, updates that all miss offered
    at random at a mean of 0.5176 per cycle beside a command export every
    97 cycles and a timeout check every 131, where misses park for a free
    tracker). No test runs a record range beside a hot flow, or a DRAM
    slower than 115 cycles with one, where the closure delay is meant to
    keep the flow out of the park.
24. The testbench DRAM model answers reads in order and never holds its
    ready signals low, except in `DramFillsOutOfOrder`, which reorders read
    data in its own file. The unit testbenches read and write ports through
    `dv/unit/bench_signals.py`, which uses internals of cocotb 2.1.0 (the
    version that `dv/requirements.txt` pins), so another cocotb version
    would stop it with an error.
25. An add that reads its candidates and the stash full gives up its search
    when a write frees one of its candidate slots or any stash entry, and
    is placed there. `StashChurnBounds` and `StashChurn` pass their
    20,000-cycle runs with it. In the long `StashChurnBounds` run two of the
    eight opening adds of a closed slot tuple now take effect before the
    deletes behind them in the ring and fail on the full stash, which
    section 13.9 of the specification allows; the testbench counts a stash
    entry freed by a delete that has not completed as held when it checks a
    failed add. The command engine unit test `test_stash_freed_during_search`
    passes (at most 43 cycles against 64).

26. One flow at line rate on both ports, every frame an update of one
    record, loses frames for overload while timeout checks or record
    commands on its cache set keep the record path busy: 4,115 of 10,350
    frames beside a timeout check every 4 cycles and record commands on its
    set (`HotRecordSetContention`, which reports the drops), about 111 in
    every 500 cycles from the third 500 on. Updates of the record that have
    backed up run at about 0.3 per cycle against the 0.52 that the flow
    offers, and while the flow backs up, record ranges are paced at one
    record per 256 cycles (known issue 9), so known issue 9's statement that
    packet updates are not affected does not hold for this traffic. The
    cause was not found. A short disturbance no longer leaves the flow
    backed up: after a scan of one record every 16 cycles for 400 cycles the
    flow drops nothing (`HotFlowAfterBriefScan`, 1,552 frames), where an
    earlier release dropped 511.
27. When `rst_n` and `por_n` are asserted together, as at power-up, the
    receive `tready` outputs fall at once, between clock edges, and the
    in-frame flags are cleared at the same moment. A beat handed over at
    that edge is lost, and the rest of an open frame is taken as a new frame
    after initialization. With `rst_n` alone, `tready` falls at a clock
    edge (section 2.2 of the specification).
28. A ring marked for restart by a `BASE` or `SIZE` write takes its first
    entry one cycle after its restart, one cycle later than section 13.13
    of the specification gives for an enable, and after a `SIZE` write that
    changes the size the restart waits three cycles after the ring first has
    no entry in flight (both stated in section 11.6).
29. In a build with a smaller `RECORD_COUNT` the design takes record indices
    modulo `RECORD_COUNT` (section 6.1 of the specification), but the
    reference model and the arrival watch of the record cache checker key
    records by the full 20-bit index, and a timeout export reports the scan
    index modulo 2^20 (section 9.4). No reduced-size test names an index at
    or above `RECORD_COUNT`.

30. Under one add or delete every 16 cycles at 85 % load with random keys
    and line-rate lookups, the churn runs of `make targets`, five seeds at
    34,816 rules for 10,000 cycles each and five at 870 rules for 20,000
    cycles each, have two late updates besides the failed adds of known
    issue 3: an add with 1 move 137 cycles after its fetch against 128
    (`SearchChurn`, seed 20261227) and an add placed in the stash with no
    move 74 cycles after its fetch against 64 (`ReducedChurnSeed20265230`).
    Every other add, delete and table fill meets its bound. Walk reads go
    oldest command first, a search is given up once a write falls in a set
    it read, a stash move makes no write while an add searches, and a
    command of one write commits between the writes of a path on another
    rule. An add that takes a place freed late in its search still
    completes with no move after its bound of 64 cycles, because section
    13.9 of the specification gives it that place, and holding back the
    delete that frees it would make the delete late instead. On seed
    20265227 every churn add finds a free slot or stash entry, so
    `SearchChurnSeed20265227` fails its check that an add searches a path,
    with every command within its bound. A variant that held the level term
    of the read order at 2, sent a stale search's read again at once and held
    stash moves while any add that had searched was pending was run on the
    same seeds. It gave as many late updates, the worst 219 cycles against
    128, and was not taken.

31. The reset release is timed before placement only, with ideal reset
    nets. In the unit runs of `make synth` removal at WC passes by 1.0 ps,
    the 30 ps minimum arrival of the port budget against the 29.0 ps that a
    reset pin needs. The reset buffer tree, and the clock skew between the
    reset synchronizer and the flip-flops, are timed only in a layout, and
    only the finished layouts of this release have them (known issue 2).
    The block run of `make synth`, on the final RTL of the previous release,
    times the release from the last stage of the reset synchronizer with
    an ideal net to every unit (recovery at WC +1,662.8 ps and removal at BC
    +17.9 ps at worst). The reset of the receive ready synchronizer is
    formed as `por_n` OR `rst_n` by a gate inside each receive port, so it
    is timed with its real load (`reset_other_nets` 1) rather than as an
    ideal net, and it belongs next to the reset synchronizers in
    `nfm_top`.

## Tools and packages

All packages named by the requirements are served: cocotb 2.1.0, pyuvm 5.0.0,
cocotbext-axi 0.1.28 and scapy 2.8.0 from PyPI, and rumur from Debian. The
tests also use pytest and pytest-xdist from PyPI.
