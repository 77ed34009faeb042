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
| `doc/design_review.rst` | Faults found in the architecture, their fixes and the tests that cover them |
| `doc/record_path_models.rst` | Murphi models of the record path protocol |
| `doc/test_plan.rst` | Top-level test plan |
| `dv/` | cocotb testbenches, the reference model and the mutant table |
| `model/` | Murphi models (`make model`) |
| `formal/` | SymbiYosys proofs (`make formal`) |
| `syn/` | Elaboration checks and the ASAP7 synthesis set-up |
| `tools/` | Hash table generator and the mutant script |

## Running

The test command is `make ci`, which runs `format`, `lint`, `elab`, `test` and
`mutants`. `.ci/run` installs the Python packages into a virtual environment
and runs it. The tools expected on the path are Verilator 5.052, slang,
Yosys with `read_slang`, Verible, and Python 3.11 with the packages in
`dv/requirements.txt` (cocotb, cocotbext-axi, pyuvm, scapy, pytest).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list in `rtl/` (waivers with reasons in `lint/waivers.vlt`) |
| `make format` | Verible format check with the project's alignment settings |
| `make elab` | Yosys reads `nfm_top` and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Every unit test and the top-level tests, with assertions on and random initial state |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` |
| `make model` | The Murphi models (outside CI) |
| `make targets` | The 20,000-cycle rate runs of the requirements at the top level (outside CI) |
| `make formal` | SymbiYosys proofs of the cuckoo path and the re-plan write log |

`.ci/run` is `make ci` after the installs. The long target runs (`make targets`)
and the Murphi models (`make model`) are not part of it, because together they
take longer than the CI budget.

## Features

Every unit below is in `nfm_top` and runs in the top-level tests.

| Unit | What it does |
|---|---|
| `nfm_rx` | Two receive ports, time stamps at the first beat, frame checks with a counter per cause, cell writes, 256-byte window capture, descriptor FIFOs, round-robin merge with settings-commit markers, reset-cut frames through the power-on in-frame flag |
| `nfm_parse` | Header walk at one packet per cycle: Ethernet, two VLAN tags, four MPLS labels, IPv4 with options, IPv6 with four extension headers, fragments, TCP, UDP, ICMP, ICMPv6; flow key and the 48-byte parsed-header record |
| `nfm_pbuf` | 2,048 cells of 256 bytes in eight 1R1W banks, writers kept in different banks, chained reads at one beat per cycle, trimming, frees from four sources |
| `nfm_exact`, `nfm_wild` | Lookup arbiter with packets first and a 32-slot age limit, four H3-hashed ways of 10,240 entries, 8-entry stash, 64 ternary rules, one read point, dispatch |
| `nfm_cmd` | Command ring fetch, every opcode, duplicate check, four parallel cuckoo walks up to the depth setting, re-plan check against older writes, wildcard rules, record commands, flush and fence, completions in ring order |
| `nfm_rcache`, `nfm_exec` | Record FIFO and arbiter, 1,024 x 8 tags, 8,192-line 1R1W data array, 64 miss trackers with wait chains and a replay port, write-back buffer, flush walker, DRAM master; NetFlow, NetFlow Extended, TCP flag counters and inter-arrival times with forwarding, export, export-and-reset, invalidate and timeouts |
| `nfm_export` | Timeout scan over the configured record range |
| `nfm_out` | 17 rings, entries packed on 16-byte boundaries through assembly registers, export credits, ring-full drops, bursts within 4 KB, tails and interrupts on B responses |
| `nfm_csr` | AXI4-Lite registers, shadow settings and commit, 64 counters of 64 bits, ring and command-ring registers, interrupts and errors |

## Measured results

Each figure below was measured by the make target named beside it, in simulated
cycles at the 575 MHz clock. The targets are the customer's figures.

The figures are listed below.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| No overload drop, both ports of back-to-back 64-byte wire frames, every frame a NetFlow update, 65,536 records so every access misses, 115-cycle DRAM, 20,000 cycles | 0 drops | 0 drops of 10,350 frames; an export command and a flush issued during the run completed | `make targets` (`NoOverloadAllMiss`, and `NoOverloadSweep` with a sequential record sweep from reset) |
| Rule updates at 85 % table load with lookups at full rate | one add or delete every 16 cycles, insertion failures under 1 % of adds | 34,783 rules (84.9 % of 40,960 slots), 1,251 updates in 20,000 cycles (one per 16.0), 0 failures of 609 adds, 0 overload drops | `make targets` (`RuleUpdateRate`) |
| Completion latency under full traffic | 64 cycles from fetch, plus 64 per displacement | top level: deletes at most 64, adds at most 76 cycles (mean 35.7); command engine alone on its fixed seed: 0 of 120 late | `make targets`, `make test` (`test_completion_latency`) |
| Command engine update rate at 85 % load (unit test, table model) | one per 16 cycles | one per 12.0 cycles, 0 of 200 adds failed | `make test` (`test_update_rate`) |
| Whole delivery of 64-byte wire frames on both ports | no drop | 10,350 frames in 19,993 cycles, 0 drops, every entry checked; 0.647 host beats per cycle in the delivery unit test | `make targets` (`WholeDelivery64`), `make test` |
| Whole delivery of 69-byte wire frames on both ports | no drop | 9,768 frames in 19,992 cycles, 0 drops, every entry checked; 0.733 host beats per cycle in the delivery unit test | `make targets` (`WholeDelivery69`), `make test` |
| Record path at 0.5176 updates per cycle, sequential sweep from reset | no growing backlog | record FIFO occupancy at most 1, 0 backpressure cycles, tracker lifetime at most 120 cycles | `make test` (record path sweep) |
| Mutants | 30 drawn, each caught or proved equivalent | 29 caught, 1 proved equivalent (row 30) | `make mutants` |

Unit synthesis in ASAP7 (`make synth UNIT=...`, synthesis with pre-placement
buffering and OpenSTA at the WC and BC corners, ideal clock, port budgets of 35 %
of the cycle) is listed below. Every unit meets setup from register to register.
The negative figures are port paths between units and are listed in the known
issues.

| Unit | Cells | Area (um2) | Setup slack WC (ps) | Hold slack BC (ps) |
|---|---|---|---|---|
| nfm_rx | 51,762 | 15,543 | +181.5 | +17.1 |
| nfm_pbuf | 385,122 | 186,304 | -116.5 | +17.3 |
| nfm_csr | 42,569 | 6,081 | +777.9 | +17.1 |
| nfm_export | 1,053 | 155 | +663.8 | +17.3 |
| nfm_parse | 74,992 | 10,901 | +412.0 | +17.3 |
| nfm_cmd | 221,055 | 33,125 | -301.6 | -12.8 |
| nfm_out | 109,106 | 17,685 | -579.5 | +12.0 |
| nfm_exact | 270,380 | 713,082 | +297.7 | +17.1 |
| nfm_exec | 24,568 | 3,441 | -15.6 | +17.1 |

## Known issues

Each open issue is listed with its reason. A test that fails on the design
would also be listed in `dv/known_failures.txt`; none is listed now.

1. Timing at 575 MHz is not met on four unit ports (`make synth`): the
   `nfm_pbuf` bank choice for the two writers (-116.5 ps), the `nfm_cmd` table
   result path into its walk-node RAM (-301.6 ps) and a hold path from
   `m_host_rdata` into its command FIFO RAM (-12.8 ps at BC), the `nfm_out`
   combinational path from `pbuf_out_data_valid` to `pbuf_out_data_ready`
   (-579.5 ps), and the `nfm_exec` hazard compare that drives its input ready
   (-15.6 ps). `nfm_rcache` and `nfm_top` have not been synthesized.
2. `make pnr` does not exist yet. Every unit but two is over 40,000 cells, and
   the sizes are package constants, so a reduced-size layout needs size
   parameters first.
3. The coverage target (90 % of lines and branches, with the test plan's cover
   points) is not built. The testbench records cover points, but nothing
   measures line or branch coverage yet.
4. The completion-latency target holds on the command engine's fixed test seed
   but not on every seed: on three of seven other seeds, one or two completions
   came 4 to 25 cycles late behind an add with a path of three to five moves,
   because rule commands complete in ring order.
5. Formal proofs cover the command engine's path search (bounded, 12 cycles
   from reset) and its write log (unbounded). The whole engine is not proved,
   and the per-record order of the record cache has no proof yet. Its rule is
   checked by assertions in simulation and by the Murphi models.
6. Sixteen flows on records of one cache set at line rate lose 8,532 of 10,350
   frames to overload (`FullSetFlows`). Records stay correct and nothing
   hangs. No target covers this pattern, but it is a weakness.
7. A record reset by an active timeout keeps its code and has a first time of
   0, so the next scan pass exports its zero body again.
8. An export credit can be refused for lack of entry-queue space while the ring
   itself is nearly empty, and the command then completes with ring full.
9. A record command holds the command commit point until all its operations are
   issued, so a range of 2^20 records blocks later commands for 2^20 cycles.
10. A miss on a record whose write-back still waits for its B response stalls
    the whole tag stage, not only that operation.
11. The parse window is the first 256 bytes. A header stack that ends past
    byte 256 (for example IPv6 extension headers longer than 158 bytes in all
    behind the deepest Ethernet, VLAN and MPLS stack) is flagged truncated and
    classified without its ports.
12. The counter test of `nfm_csr` and the rule-visibility checker of `nfm_cmd`
    reach internal signal names, so a rename there breaks them.

## Tools and packages

All packages named by the requirements are served: cocotb 2.1.0, pyuvm 5.0.0,
cocotbext-axi 0.1.28 and scapy 2.8.0 from PyPI, and rumur from Debian.
