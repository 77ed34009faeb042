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
| `syn/` | Elaboration checks, the ASAP7 synthesis and layout set-up and their report scripts |
| `tools/` | Hash table generator, the mutant script and the coverage script |

## Running

The test command is `make ci`, which runs `format`, `lint`, `elab`, `test`,
`coverage`, `formal` and `mutants`. `.ci/run` installs the Python packages into
a virtual environment and runs it. Test modules run in parallel with
pytest-xdist, and mutants run in parallel, both from the core count (`JOBS`,
default `nproc`). Each top-level test is its own simulation on one shared
build. The tools expected on the path are Verilator 5.052, slang, Yosys with
`read_slang`, Verible, SymbiYosys and Python 3.11 with the packages in
`dv/requirements.txt`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list in `rtl/` at full size (waivers with reasons in `lint/waivers.vlt`) |
| `make format` | Verible format check with the project's alignment settings |
| `make elab` | Yosys reads `nfm_top` and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Every unit test (full size and a small size) and the top-level tests, with assertions on, random initial state and line coverage |
| `make coverage` | Line and branch coverage of the unit and top-level tests, per unit and for the block, against 90 % each (exclusions with reasons in `dv/coverage_exclusions.txt`), and the test plan's cover points |
| `make formal` | SymbiYosys proofs of the cuckoo path, the re-plan write log, rule visibility against an abstract table and per-record order in the record cache |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` |
| `make targets` | The 20,000-cycle rate runs of the requirements at the top level (outside CI) |
| `make model` | The Murphi models (outside CI) |
| `make synth UNIT=...` | Synthesis of one unit, or of `nfm_top` without `UNIT`, with timing at the WC and BC corners (outside CI) |
| `make pnr UNIT=...` | Layout of one unit at the reduced size through the stock OpenROAD flow, with a summary of the final reports (outside CI) |
| `make gates` | The reduced `nfm_top` netlist from X in Icarus, and one top-level test on it (outside CI, not yet run to the end) |

One `.ci/run` on an 8-core machine took 1,406 s in all, of which the tests
took 435 s. It has not been timed on a 2-core machine. The long target runs,
the Murphi models, synthesis, layout and the gate-level checks are not part of
`make ci`, because together they take far longer than
the CI budget.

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
| `nfm_rx` | Two receive ports, time stamps at the first beat, frame checks with a counter per cause, cell writes, 256-byte window capture, descriptor FIFOs, round-robin merge with settings-commit markers, reset-cut frames through the power-on in-frame flag |
| `nfm_parse` | Header walk at one packet per cycle: Ethernet, two VLAN tags, four MPLS labels, IPv4 with options, IPv6 with four extension headers, fragments, TCP, UDP, ICMP, ICMPv6; flow key and the 48-byte parsed-header record |
| `nfm_pbuf` | 2,048 cells of 256 bytes in eight 1R1W banks, writers kept in different banks by a choice searched on flops, one cell link RAM, chained reads at one beat per cycle, trimming, frees from four sources into per-bank bitmaps |
| `nfm_exact`, `nfm_wild` | Lookup arbiter with packets first and a 32-slot age limit, four H3-hashed ways of 10,240 entries, 8-entry stash, 64 ternary rules, one read point, dispatch |
| `nfm_cmd` | Command ring fetch, every opcode, duplicate check, four parallel cuckoo walks up to the depth setting, re-plan check against older writes, rule commands committed by rule (ring order per rule), adds into a full candidate set placed in the stash at once and moved into the ways in the background, move count in add completions, record ranges and flushes issued beside rule commands and paced while packet updates back up, fence |
| `nfm_rcache`, `nfm_exec` | Record FIFO and arbiter, 1,024 x 8 tags, 8,192-line 1R1W data array, 64 miss trackers with wait chains and a replay port, 16 parked misses for stalled sets and records, write-back buffer, flush walker, DRAM master; NetFlow, NetFlow Extended, TCP flag counters and inter-arrival times with forwarding, export, export-and-reset, invalidate and timeouts that skip records with no packet since their reset |
| `nfm_export` | Timeout scan over the configured record range |
| `nfm_out` | Register slice on the buffer read data, 17 rings, entries packed on 16-byte boundaries through assembly registers, export credits refused only by a full or disabled ring (a claim waits for queue space, and four queue slots are kept for exports), ring-full drops, bursts within 4 KB, tails and interrupts on B responses |
| `nfm_csr` | AXI4-Lite registers, shadow settings and commit, 64 counters of 64 bits, ring and command-ring registers, interrupts and errors |

## Measured results

Each figure below was measured by the make target named beside it, in simulated
cycles at the 575 MHz clock. The targets are the customer's figures.

The requirement figures are listed below.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| No overload drop, both ports of back-to-back 64-byte wire frames, every frame a NetFlow update, 65,536 records so every access misses, 115-cycle DRAM, 20,000 cycles | 0 drops | **Missed:** 29 overload drops of 10,350 frames (`NoOverloadAllMiss`, fails); 0 drops with a sequential record sweep from reset (`NoOverloadSweep`); an export and a flush issued during each run completed | `make targets` |
| Rule updates at 85 % table load with lookups at full rate | one add or delete every 16 cycles, insertion failures under 1 % of adds | seeds 20261222 and 20261223: 34,801 and 34,809 rules, one update per 16.0 cycles, 0 failures of 618 and 622 adds, 0 overload drops | `make targets` (`RuleUpdateRate`) |
| Completion latency under full traffic | 64 cycles from fetch, plus 64 per move of the same command | `RuleUpdateRate` seeds 20261222 and 20261223: worst margin 19 and 16 cycles (latency at most 87 and 89 cycles, adds of 0 to 3 moves); command engine on nine seeds: smallest margin 13 cycles; **missed** by an add that goes to the stash after a failed search (108 to 177 cycles) | `make targets`, `make test` (`test_completion_latency`, `test_stash_add_latency`, `StashAddBothPorts`) |
| Rule commands behind a record export | as above | add 29 and delete 32 cycles after fetch behind an export of 65,536 records that completed 135,984 cycles after the doorbell | `make targets` (`RuleCommandsBehindExport`) |
| Command engine update rate at 85 % load (unit test, table model) | one per 16 cycles | one per 10.1 cycles, 0 of 200 adds failed | `make test` (`test_update_rate`) |
| Whole delivery of 64-byte wire frames on both ports | no drop | 10,350 frames in 19,993 cycles, 0 drops, every entry checked | `make targets` (`WholeDelivery64`) |
| Whole delivery of 69-byte wire frames on both ports | no drop | 9,768 frames in 19,992 cycles, 0 drops, every entry checked | `make targets` (`WholeDelivery69`) |
| Sixteen heavy flows at line rate | no drop | 10,350 frames on 16 records, 0 drops | `make targets` (`HeavyFlows`) |

Coverage, proofs and mutants are listed below.

| Check | Target | Measured | Make target |
|---|---|---|---|
| Line coverage of the RTL, unit and top-level tests merged | 90 % | 3,550 of 3,550 lines (100.0 %), every unit at 100 % | `make coverage` |
| Branch coverage (if, case and conditional arms) | 90 % | 1,520 of 1,527 arms (99.5 %), lowest unit `nfm_rx` at 98.2 % | `make coverage` |
| Test plan cover points | every point hit | **Missed:** all but the nine listed in the known issues | `make coverage` |
| Cuckoo path (`nfm_cmd_path`) | proof | bounded, 12 cycles, pass | `make formal` |
| Re-plan write log (`nfm_cmd_write_log`) | proof | unbounded (k-induction), pass | `make formal` |
| Rule visibility against an abstract table (`nfm_cmd_visibility`), depth 4, stash 2, 4-bit keys | proof | bounded, 9 cycles, pass; reaches the first table write of a command, no displacement move | `make formal` |
| Per-record order into `nfm_exec` (`nfm_rcache_order`), 2 sets x 2 ways x 2 trackers | proof | bounded, 15 cycles, pass; no dirty write-back within the depth; delivery within 11 cycles for operations accepted in the first 3 cycles | `make formal` |
| Mutants | 30 drawn, each caught or proved equivalent | 29 caught, 1 proved equivalent (row 30); row 21 left the table because its line is gone, and row 31 was drawn in its place | `make mutants` |

The coverage figures come from the `make coverage` run of `.ci/run` on this
release. CI repeats the check on every run.

## Synthesis and layout

Unit synthesis in ASAP7 (`make synth UNIT=...`, synthesis with pre-placement
buffering and OpenSTA at the WC and BC corners, ideal clock, port budgets of 35 %
of the cycle measured from the clock at one of the block's own flops) is listed
below for the RTL of this release. Units whose RTL changed after their last run
are marked as not re-run.

| Unit | Cells | Area (um2) | Setup slack WC (ps) | Hold slack BC (ps) |
|---|---|---|---|---|
| nfm_rx | 51,762 | 15,543 | +181.5 | +17.1 |
| nfm_parse | 74,992 | 10,901 | +412.0 | +17.3 |
| nfm_csr | 40,477 (7,317 flip-flops) | 5,919 | +768.9 | +17.1 |
| nfm_export | 1,053 (184 flip-flops) | 155 | +663.8 | +17.3 |
| nfm_out | 112,704 | 18,303 | -89.5 | +12.0 |
| nfm_exec | not re-run after the input registers; +30.1 ps before them | | | |
| nfm_cmd | 228,558 (27,497 flip-flops, 28 macros) | 34,023 | -304.4 | +12.0 |
| nfm_pbuf | not re-run at full size; its allocator alone 16,042 cells, +28.6 ps | | | |
| nfm_exact | not re-run after the size parameters (+297.7 ps before) | | | |
| nfm_rcache | full size not finished; reduced size (64 sets, 8 ways, 16 trackers) -118.1 ps setup, -12.8 ps hold | | | |
| nfm_top | not synthesized | | | |

At full size `nfm_top` holds 30 arrays over 4,096 bits on 1,410 macros, none on
flip-flops (read from the RAM mapping step of `make synth`), as listed below.

| Arrays | Size | Macros |
|---|---|---|
| Exact ways, 4 | 10,240 x 355 | 50 fakeram7_2048x39 each |
| Buffer banks, 8 | 1,024 x 512 | 64 fakeregfile_128x64 each |
| Record cache data | 8,192 x 512 | 512 fakeregfile_128x64 |
| Record cache tags | 1,024 x 87 | 16 fakeregfile_128x64 |
| Record cache chains | 128 x 119 | 2 fakeregfile_128x64 |
| Write-back and fill buffers | 64 x 512 each | 8 fakeregfile_64x64 each |
| Receive windows, 8 | 32 x 512 | 12 fakeregfile_32x46 each |
| Wildcard shadow | 64 x 622 | 10 fakeregfile_64x64 |
| Walk nodes | 128 x 355 | 6 fakeregfile_128x64 |
| Command fetch FIFO | 32 x 513 | 12 fakeregfile_32x46 |
| Output write queue | 32 x 577 | 13 fakeregfile_32x46 |
| Output entry queue | 32 x 660 | 15 fakeregfile_32x46 |

Layout runs unit by unit (`make pnr UNIT=<unit>`) at the reduced sizes, from one
config (`syn/config.mk`) and one SDC (`syn/constraint.sdc`). `nfm_top` stays far
above 40,000 cells at the reduced size, because the 512-bit datapaths of
`nfm_rx`, `nfm_parse`, `nfm_pbuf` and `nfm_out` do not shrink. Only `nfm_export`
has been laid out, as listed below.

| Unit | Cells | Core (um2) | Utilization | Nets routed / unrouted | Router DRC | WC setup / hold (ps) | BC setup / hold (ps) |
|---|---|---|---|---|---|---|---|
| nfm_export | 1,168 | 381.1 | 43.4 % | 1,393 / 0 | 0 | +465.1 / +26.3 | +826.3 / +26.7 |

## Known issues

Each open issue is listed with its reason. Tests that fail on the design, and
coverage misses, are listed in `dv/known_failures.txt`, which the test runner
and `make coverage` accept.

1. Timing closure is incomplete. `nfm_top` has not been synthesized at full
   size, and the full-size `nfm_rcache` run did not finish. `nfm_out` misses
   setup by 89.5 ps on the ring-enable path from `nfm_csr` through the entry
   decision. `nfm_cmd` misses setup by 304.4 ps from the table result port
   into the walk-node register, which the registered node RAM write moved but
   did not shorten. The reduced `nfm_rcache` misses setup by 118.1 ps from
   `ptp_time` through a subtraction in `nfm_exec` (registered since, not
   re-timed) and hold by 12.8 ps from `m_dram_rdata` into the fill RAM macro.
   `nfm_pbuf`, `nfm_exact` and `nfm_exec` were changed after their last
   full-size runs.
2. Layout covers `nfm_export` only. The `nfm_exec` and `nfm_csr` layouts were
   stopped before routing. The gate-level checks (`make gates`) have not run
   to the end.
3. Nine cover points of the test plan are not hit by any CI test:
   `fate.ring_full.port1`, `parse.truncated`, `parse.mpls2`,
   `parse.ipv6_ext3`, `ring.wrap.type2`, `ring.wrap.type3`,
   `ring.wrap.type5`, `completion.status3` and `exact_add.contested`. Each
   needs a new top-level test. Seven branch arms are not reached (test plan
   section 3).
4. An exact add whose search finds no path within depth 8 goes to the stash
   with no move and completes 108 to 177 cycles after fetch, against 64
   (`test_stash_add_latency`, `StashAddBothPorts`). Several such adds in a row
   take up to 784 cycles.
5. An export whose ring has room still completes with ring full when the
   output unit's entry queue is full (`ExportCreditQueueFull`). `nfm_out` now
   tells a full queue from a full ring, but `nfm_exec` does not yet hold a
   claim while the queue is full, and the signal is not connected.
6. A miss that finds its cache set full stops the whole record path. Sixteen
   flows on one set at a tenth of line rate among all-miss traffic cause
   overload drops of other frames (`HotSetMixed`), and sixteen flows on one set
   at line rate lose 8,532 of 10,350 frames (`FullSetFlows`). Records stay
   correct and nothing hangs.
7. `NoOverloadAllMiss` now drops 29 of 10,350 frames for overload, where the
   design at the start of this release dropped none with the same testbench.
   With the command engine of the earlier design put back, the same run drops
   none, while putting back the record path or the packet buffer leaves the
   29 drops. The cause is therefore in the revised command engine and has not
   been found yet. The model does not predict which frames are dropped for
   overload, so 29 records differ from it. Whether anything beyond the
   dropped frames differs was not checked.
8. The formal proofs are bounded and shallow. The visibility proof reaches the
   first table write of a command and no displacement move, and the record
   order proof reaches no dirty write-back. Moves are covered by the path
   proof, the write-log proof and the simulation checkers.
9. The command order by rule and the record ranges issued beside rule commands
   change the architecture and have not had an independent review.
10. The parse window is the first 256 bytes. A header stack that ends past
    byte 256 is flagged truncated and classified without its ports.
11. The counter test of `nfm_csr`, the rule-visibility checker of `nfm_cmd` and
    the receive unit test (buffer free lists) reach internal signal names, so
    a rename there breaks them.
12. At the reduced size Verilator warns that bits of `exec_write_line` are
    unused in `nfm_rcache_tag`, and `make lint` checks the full size only.
13. `make model` takes longer than its five-minute limit on a loaded machine
    (about 12 to 14 minutes each at a load of 50 on 8 cores); it was not
    re-run on an idle machine.

## Tools and packages

All packages named by the requirements are served: cocotb 2.1.0, pyuvm 5.0.0,
cocotbext-axi 0.1.28 and scapy 2.8.0 from PyPI, and rumur from Debian. The
tests also use pytest and pytest-xdist from PyPI.
