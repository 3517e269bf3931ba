# Durant-MAP

Durant-MAP is an 8-port GOOSE subscription match-action block for a 1 Gb/s
substation process-bus switch. It watches the receive taps of eight switch
ports and gives every frame one verdict (forward, drop or copy to host, with a
reason code and the frame's timestamp) exactly 21 cycles after the frame's
last beat. It holds 1,024 subscriptions with their stNum and sqNum state and
supervision deadlines, and reports lapses and recoveries through a
timestamped event queue. The block is written in SystemVerilog for IHP SG13G2
with one core clock of 80 MHz.

The repository also holds a companion block that is used alone, the HSR/PRP
engine `dmp_hsr_top`, described in its own section below.

```
 tap[0..7] ─► dmp_frame_parser x8 ─► dmp_slot_scheduler ─► dmp_match_table ─► dmp_state_rmw ─► dmp_verdict ─► verdict[0..7]
  tod_ns ────────┘                        ▲  host command in slot 8                  │ refresh, reset
                                          │                                          ▼
 APB4 ◄─► dmp_regs ───────────────────────┘ ◄── command results ───────   dmp_supervision (deadlines, sweeper)
  irq ◄─────┘ ◄─────────────────────── dmp_event_queue ◄── ALARM and CLEAR records ──┘
```

## Features

- Eight AXI4-Stream receive taps, 16 bits with tkeep, tlast and tuser, that
  are never stalled.
- Ethernet with an optional 802.1Q tag, the GOOSE header and a BER walker
  over the goosePdu at two octets per cycle. APPID, TAL, stNum, sqNum,
  confRev, simulation and ndsCom are extracted, and each kind of malformed
  frame gets its own reason code.
- Exact match on {destination MAC, VID, APPID} in a two-way hashed table of
  2 x 512 buckets x 2 entries in SRAM, with an 8-entry stash. Entries can be
  written, moved and deleted while traffic runs.
- Per-subscription classification into initial, new event, retransmission,
  duplicate, stale, missed events, simulation, confRev and ndsCom, with
  forwarding between tokens of the same subscription in adjacent slots.
- Supervision of every subscription at arrival plus TAL, with ALARM and CLEAR
  records in a 2,048-record queue.
- APB4 registers for actions, counters, table commands, the event queue and a
  level interrupt, with a C register header in `sw/dmp_regs.h`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `rtl/dmp.f` and `rtl/dmp_sram_macros.f` |
| `rtl/hsr/` | HSR/PRP engine RTL, file list `rtl/hsr/dmp_hsr.f` |
| `dv/` | Reference models, testbenches, checkers, formal and Murphi models, mutants (`dv/hsr/` for the HSR/PRP engine) |
| `doc/` | Interface specification, microarchitecture, verification, design review (`doc/hsr/` for the HSR/PRP engine) |
| `syn/` | Synthesis, timing and layout scripts and constraints |
| `sw/` | C register headers `dmp_regs.h` and `dmp_hsr_regs.h` with their checks |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both tops and both RAM builds, Verible format check |
| `make test` | Unit and top-level regression, ends with `N passed, N failed` |
| `make elab` | Yosys elaboration of both tops, fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | Planted one-line faults of the enabled units against their tests |
| `make formal` | SymbiYosys proofs |
| `make model` | Murphi models (needs the Debian package `rumur`) |
| `make synth` | Yosys synthesis and OpenSTA timing at 80 MHz, slow and fast corners (`SYNTH_TOP=dmp_hsr_top` for the HSR/PRP engine) |
| `make pnr` | OpenROAD flow for one unit (`PNR_TOP`), or `dmp_top` through global placement (`PNR_STAGE=3_3_place_gp`) |
| `make gates` | The synthesized netlist leaves reset from X in Icarus and passes `top_smoke` in Verilator |

`bash .ci/run` installs what it needs and runs lint, elab, test, mutants, coverage and formal.

## Measured results

Each figure names the make target that measured it. Targets are the
customer's figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Verdict latency L after tlast | 24 cycles or less, no variation | 21 cycles, variation 0, with all 8 ports at line rate with 64-octet frames and at the 9-cycle tap rule | `make test` (`top/top_line_rate`) |
| Table command latency at the tap-rule limit | | 10 to 18 cycles | `make test` (`top/top_line_rate`) |
| Alarm lateness after T + TAL, 1,024 subscriptions lapsing together | never early, at most 15 us late | never early (alarm_early=0), at most 13.45 us late over 1,024 alarms, no record dropped | `make test` (`corner/corner_storm`) |
| Record timestamps against the model | equal to the cycle | 0 mismatches in 6,696 records, never decreasing | `make test` (`corner/corner_timestamps`) |
| RTL line and branch coverage, cover points | 90%, every cover point | 99.2% of lines, 100% of branches, 286 of 286 cover points, no exclusion | `make coverage` |
| Mutants | 30, every one killed or at most 2 waived | 28 killed, 2 waived as equivalent | `make mutants` |
| Forwarding and slot determinism | proved | both proved without a bound (k-induction) | `make formal` |
| Murphi message and pipeline models | no error | no error, 2.9 and 0.8 million states | `make model` |
| Whole design at 80 MHz, before layout | no negative setup slack | +2.65 ns worst setup slack (slow corner), 105,765 cells, 22 SRAM macros, 2.04 mm² logic, 3.24 mm² macros | `make synth` |
| Synthesized netlist from X, and one top-level test | control outputs known after reset, test passes | every control output known from two cycles after reset, `ready` at r + 1,026, `top_smoke` passes | `make gates` |
| Frame parser layout at 80 MHz | routed, no DRC, no negative slack | 5,530 cells, +1.06 ns setup, +0.19 ns hold with extracted parasitics, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_frame_parser` |
| State stage layout at 80 MHz | routed, no DRC, no negative slack | 9,345 cells, +1.59 ns setup, +0.08 ns hold with extracted parasitics, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_state_rmw PNR_UTILIZATION=20 PNR_DENSITY=0.45` |
| Supervision layout at 80 MHz | routed, no DRC, no negative slack | 6,815 cells, +3.34 ns setup, +0.02 ns hold with extracted parasitics, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_supervision PNR_UTILIZATION=20 PNR_DENSITY=0.45` |

`make synth` times the netlist without wires. The whole design is past the
size at which the layout flow is run whole, so `make pnr` lays out one unit
at a time. `doc/known_issues.rst` lists what is not met or not run, and
`doc/timing.rst` gives the timing details.

The state stage and the supervision unit are laid out at 20 percent core
utilization and a placement density of 0.45 (`PNR_UTILIZATION=20
PNR_DENSITY=0.45`) to leave routing room around their SRAM macros. At the
default of 40 percent, global routing of the state stage stopped on
congestion.

`make synth` and `make pnr` need OpenROAD-flow-scripts (`FLOW_HOME`) and the
IHP SG13G2 PDK (`PDK_ROOT`). `make synth` runs the flow's own synthesis step
and times its netlist with OpenSTA inside OpenROAD.
