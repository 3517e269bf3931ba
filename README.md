# Durant-MAP

Durant-MAP is an 8-port GOOSE subscription match-action block for a 1 Gb/s
substation process-bus switch. It watches the receive taps of eight switch
ports and gives every frame one verdict (forward, drop or copy to host, with a
reason code and the frame's timestamp) exactly 23 cycles after the frame's
last beat. It holds 1,024 subscriptions with their stNum and sqNum state and
supervision deadlines, and reports lapses and recoveries through a
timestamped event queue. The block is written in SystemVerilog for IHP SG13G2
with one core clock of 80 MHz.

The repository also holds two companion blocks, each used alone and
described in its own section below: the HSR/PRP engine `dmp_hsr_top` and the
IEEE 1588 transparent-clock engine `dmp_tc_top`.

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
| `rtl/tc/` | Transparent-clock engine RTL, file list `rtl/tc/dmp_tc.f` |
| `dv/` | Reference models, testbenches, checkers, formal and Murphi models, mutants (`dv/hsr/` and `dv/tc/` for the companion blocks) |
| `doc/` | Interface specification, microarchitecture, verification, design review (`doc/hsr/` and `doc/tc/` for the companion blocks) |
| `syn/` | Synthesis, timing and layout scripts and constraints |
| `sw/` | C register headers `dmp_regs.h`, `dmp_hsr_regs.h` and `dmp_tc_regs.h` with their checks |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the three tops and both RAM builds, Verible format check |
| `make test` | Unit and top-level regression, ends with `N passed, N failed` |
| `make elab` | Yosys elaboration of the three tops, fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | Planted one-line faults of the enabled units against their tests |
| `make formal` | SymbiYosys proofs |
| `make model` | Murphi models (needs the Debian package `rumur`) |
| `make synth` | Yosys synthesis and OpenSTA timing at 80 MHz, slow and fast corners (`SYNTH_TOP=dmp_hsr_top` or `dmp_tc_top` for the companion blocks) |
| `make pnr` | OpenROAD flow for one unit (`PNR_TOP`), or `dmp_top` or `dmp_tc_top` through global placement (`PNR_STAGE=3_3_place_gp`) or on through the flow's repair after placement (`PNR_STAGE=place_repair_timing`) |
| `make gates` | The synthesized netlist leaves reset from X in Icarus and passes `top_smoke` in Verilator (`GATES_TOP=dmp_hsr_top` or `dmp_tc_top` for the companion blocks, with `hsr_top_smoke` or `tc_top_smoke`) |

`bash .ci/run` installs what it needs and runs lint, elab, test, mutants, coverage and formal.

## Measured results

Each figure names the make target that measured it. Targets are the
customer's figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Verdict latency L after tlast | 24 cycles or less, no variation | 23 cycles, variation 0, over 960 frames with all 8 ports at line rate with 64-octet frames and 4,800 frames at the 9-cycle tap rule | `make test` (`top/top_line_rate`) |
| Table command latency at the tap-rule limit | | 12 to 20 cycles (polled) | `make test` (`top/top_line_rate`) |
| Alarm lateness after T + TAL, 1,024 subscriptions lapsing together | never early, at most 15 us late | never early (alarm_early=0), at most 13.55 us late, no record dropped, 2,048 records | `make test` (`corner/corner_storm`) |
| Record timestamps against the model | equal to the cycle | 0 mismatches in 6,638 records, never decreasing | `make test` (`corner/corner_timestamps`) |
| RTL line and branch coverage of each block, cover points | 90%, every cover point | Durant-MAP 99.2% of lines (1,418 of 1,429) and 100% of branches (562 of 562), 286 of 286 cover points, no exclusion | `make coverage` |
| Mutants | 30, every one killed or at most 2 waived | 28 killed, 2 waived as equivalent (two rows whose lines the state-stage change removed were replaced by two new draws) | `make mutants` |
| Forwarding and slot determinism | proved | both proved without a bound (k-induction, forwarding at depth 16) | `make formal` |
| Murphi message and pipeline models | no error | no error, 2.9 and 2.3 million states, every broken variant caught | `make model` |
| Whole design at 80 MHz, before layout | no negative setup slack | +2.79 ns worst setup slack (slow corner, `tod_ns` into the QUEUE_AGE head age), 102,084 cells, 22 SRAM macros, 1.97 mm² logic, 3.24 mm² macros | `make synth` |
| Whole design after placement | no negative setup slack | not met: -0.72 ns after global placement alone (synthesis gate sizes) and -0.02 ns after the flow's resizing, detailed placement and setup repair, both on `tod_ns` into the sweeper's deadline compare. Every one of the 73 unit pairs met at both stages (worst +0.57 ns and +1.40 ns). The tap inputs, -1.45 ns before the input register, are no longer among the worst paths | `make pnr PNR_TOP=dmp_top PNR_STAGE=3_3_place_gp`, `make pnr PNR_TOP=dmp_top PNR_STAGE=place_repair_timing` |
| Synthesized netlist from X, and one top-level test | control outputs known after reset, test passes | every control output known from two cycles after reset, `ready` at r + 1,026, `top_smoke` passes with L of 23 cycles and 24 verdicts, on the 195,595-cell netlist of the RTL with the registered taps and records | `make gates` |
| Frame parser layout at 80 MHz | routed, no DRC, no negative slack | 6,796 cells without fill, +1.14 ns setup, +0.19 ns hold, recovery +6.77 ns and removal +0.54 ns with `rst_n` at the flop budget, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_frame_parser` |
| State stage layout at 80 MHz | routed, no DRC, no negative slack | not signed off with `rst_n` at the flop budget. After global routing, with estimated wires, +0.96 ns setup, +0.20 ns hold, recovery +7.09 ns and removal +0.47 ns. Detailed routing reached 0 violations and its run was ended in the routing after antenna repair | `make pnr PNR_TOP=dmp_state_rmw PNR_UTILIZATION=20 PNR_DENSITY=0.45` |
| Supervision layout at 80 MHz | routed, no DRC, no negative slack | not signed off with `rst_n` at the flop budget. After global routing, with estimated wires, +0.25 ns setup (`tod_s8` to `sup_queue_record`), +0.20 ns hold, recovery +5.78 ns and removal +0.35 ns. Detailed routing left 3,606 violations after its third pass and was ended in its fourth | `make pnr PNR_TOP=dmp_supervision PNR_UTILIZATION=20 PNR_DENSITY=0.45` |
| Register block layout at 80 MHz | routed, no DRC, no negative slack | not signed off with `rst_n` at the flop budget. After global routing, with estimated wires, +0.40 ns setup (`psel` to `regs_units_count_clear`), +0.20 ns hold, recovery +6.30 ns and removal +0.45 ns. Detailed routing left 3,682 violations after its third pass and was ended in its fourth | `make pnr PNR_TOP=dmp_regs` |
| Verdict stage layout at 80 MHz | routed, no DRC, no negative slack | 12,269 cells without fill, +0.77 ns setup, +0.17 ns hold, recovery +6.09 ns and removal +0.50 ns with `rst_n` at the flop budget, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_verdict` |
| Slot scheduler layout at 80 MHz | routed, no DRC, no negative slack | 7,560 cells without fill, +0.95 ns setup, +0.20 ns hold, recovery +8.25 ns and removal +0.35 ns with `rst_n` at the flop budget, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_slot_scheduler` |
| Match table layout at 80 MHz | routed, no DRC, no negative slack | not signed off with `rst_n` at the flop budget. After global routing, with estimated wires, +0.14 ns setup (the `table_rmw_token_s3` outputs), +0.20 ns hold, recovery +8.06 ns and removal +0.52 ns. Detailed routing left 20,858 violations after its first pass and was ended in its second | `make pnr PNR_TOP=dmp_match_table` |
| Event queue layout at 80 MHz | routed, no DRC, no negative slack | not signed off with `rst_n` at the flop budget. After global routing, with estimated wires, +0.05 ns setup (the `queue_regs_level` outputs), +0.20 ns hold, recovery +6.13 ns and removal +0.52 ns. Detailed routing left 12,606 violations after its first pass and was ended in its second | `make pnr PNR_TOP=dmp_event_queue` |

Layout figures are with extracted parasitics at both corners. `make synth`
times the netlist without wires. The whole design is past the size at which
the layout flow is run whole, so `make pnr` lays out one unit at a time and
takes the whole design through global placement only. Unit boundaries are
budgeted so that the two ends of every path between units add up to one
period (`doc/timing.rst`, Unit boundaries).

Release 1.0 is not marked. Its sign-off needs every unit routed with no DRC
violation and no negative slack, the release of the reset included, and the
whole design placed without negative setup slack. Since a unit's `rst_n`
has the budget of a flop output, so that every unit layout times the reset
release, the match table, the event queue, supervision, the register
block and the state stage have not been routed to the end. Their runs met every check after
global routing and were ended in detailed routing. The whole design also
misses setup by 0.02 ns after placement and repair, on `tod_ns` into the
sweeper's deadline compare, and the RTL fix for it is not made yet.
`doc/known_issues.rst` lists each.

The state stage and supervision are laid out at 20 percent core utilization
and a placement density of 0.45 (`PNR_UTILIZATION=20 PNR_DENSITY=0.45`) to
leave routing room around their macros. At the default of 40 percent, global
routing of the state stage stopped on congestion. The match table and the
event queue have their own floorplan, two rows of macros with every pin edge
facing one logic band (`doc/timing.rst`, Macro rows of the match table and
the event queue). The slot scheduler and the event queue keep a quarter of
every routing layer for the detailed router (`syn/dmp_fastroute.tcl`).

## HSR/PRP engine

The HSR/PRP engine (`dmp_hsr_top`) is a separate top that decides the
forwarding of one HSR ring or PRP LAN pair, ports A and B, and of the
interlink I behind them. It runs HSR or PRP of IEC 62439-3, one at a time,
and gives every frame its verdicts at a fixed latency: a head verdict for
cut-through forwarding on the ring as soon as the HSR SeqNr is in, and an
end verdict after the last beat with the destinations, the tag or trailer
edit, and the SeqNr and LSDU size of a tag or trailer to add. It uses only
the project's RAM wrapper and reset synchronizer, so it builds alone from
`rtl/hsr/dmp_hsr.f`. `doc/hsr/interface.rst` specifies its ports, verdicts,
table rules, ordering, registers and reset.

```
 tap A ─► dmp_hsr_parser ─┐                                                     ┌─► head verdict A, B
 tap B ─► dmp_hsr_parser ─┼─► dmp_hsr_scheduler ─► dmp_hsr_dup_table ─► dmp_hsr_verdict ─┤
 tap I ─► dmp_hsr_parser ─┘         ▲ maintenance slot                               └─► end verdict A, B, I
 APB4 ◄─► dmp_hsr_regs ─────────────┘ (sweeper, host table reads, flush) ◄── counters
  irq ◄─────┘
```

- Three AXI4-Stream taps (A, B, I), 16 bits with tkeep, tlast and tuser, never
  stalled, with an optional 802.1Q tag, the HSR tag and the PRP trailer with
  or without the FCS on the tap.
- A duplicate table of 1,024 buckets x 5 entries in six 1P_1024x64 SRAM
  macros (1.58 mm²), with an exact compare of {SA, SeqNr}, insertion with
  eviction, same-bucket forwarding in one decision stage, a sweeper that
  keeps at least every second maintenance slot whatever the host reads, and a
  programmable forget time.
- Cut-through forwarding on the ring, taken back when the frame ends with a
  MAC error or a bad tag, and store-and-forward when cut-through is off.
- Own frames from I tagged or trailed with the engine's sequence counter and
  removed when they come back around the ring.
- APB4 registers for the mode, the options, the IEC 62439-3 LRE counters,
  table reads and flush, and a level interrupt, with a C register header in
  `sw/dmp_hsr_regs.h`.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Head and end verdict latency L_H and L_E | 24 cycles or less, no variation | 20 and 20 cycles, variation 0, all three taps at line rate with 64-octet frames | `make test` (`hsr_top/hsr_top_line_rate`) |
| Duplicates passed at line rate, copies up to 100 us apart | fewer than 1 in 10,000 over at least 200,000 frames | 0 of 50,178 second copies over 201,090 frames on three taps, copies up to 98 us apart | `make test` (`hsr_corner/hsr_corner_duplicate_target`) |
| Own frames removed when their ring copies return within 100 us | all | 33,734 of 33,734 | `make test` (`hsr_corner/hsr_corner_duplicate_target`) |
| Verdicts, table contents and counters against the reference model | equal | equal in every top and corner test, and 0 differences against tshark's HSR and PRP dissectors | `make test` (`hsr_top/*`, `hsr_corner/*`) |
| Host table reads back to back for longer than one wrap of the age stamp, frames expiring | no first copy discarded, table and verdicts equal to the model | 44,912 reads and 45,615 sweeps over 1,087,323 cycles, `CntDuplicateB` 0, table words, verdicts and counters equal to the model | `make test` (`hsr_top_wrap/hsr_top_read_wrap`) |
| RTL line and branch coverage, cover points | 90%, every cover point | 900 of 900 lines and 436 of 436 branches of `rtl/hsr/`, 309 of 309 cover points (247 watching the RTL in the bound checkers, 62 from the model), no exclusion | `make coverage` |
| Mutants | 30, every one killed or at most 2 waived | all 30 rows in CI: 26 killed, 2 proved equivalent by eqy (`m040`, `m057`), 2 waived as equivalent without a proof (`m041`, `m055`). Three rows left with their lines (two dead lines removed, one moved to a new unit) and three were drawn in their place. `m065` was killed in a run of its row after its test changed | `make mutants MUTANT_PROOFS=1` (HSR/PRP units) |
| Same-bucket forwarding and slot determinism | proved | forwarding proved by k-induction at depth 12 with 4 buckets, slot determinism by k-induction at depth 24 | `make formal` |
| Murphi message and table pipeline models | no error | no error, 3.7 million states (messages), 5.5 and 3.1 million states (pipeline with and without cut-through, inserting into the expired way of the same key first), every broken variant caught | `make model-hsr` |
| Whole engine at 80 MHz, before layout | no negative setup slack | +3.34 ns worst setup slack (slow corner, APB `pwdata` to `pslverr`), +7.48 ns between flops, 27,980 cells, 6 SRAM macros, 0.51 mm² logic, 1.58 mm² macros | `make synth SYNTH_TOP=dmp_hsr_top` |
| Synthesized netlist from X, and one top-level test | control outputs known after reset, test passes | every control output known from two cycles after reset (15,048 checks, 0 errors over 1,080 cycles), `ready` at r + 1,026, `hsr_top_smoke` passes on the 32,938-cell netlist before its buffer trees are rebuilt | `make gates GATES_TOP=dmp_hsr_top` |
| Whole engine layout at 80 MHz | routed, no DRC, no negative slack | not run on the current RTL | `make pnr PNR_TOP=dmp_hsr_top` |

The engine's layout is not signed off, so its release 1.0 is not marked.
Two attempts with the flow's macro placer (`make pnr PNR_TOP=dmp_hsr_top
PNR_UTILIZATION=25 PNR_DENSITY=0.5`) routed globally and did not finish
detailed routing, the first with 37,209 violations after its first pass.
The engine now has the macro-row floorplan of the match table, with three
table macros below and three above one logic band at a density of 0.4
(Timing, HSR/PRP engine layout), and `make pnr PNR_TOP=dmp_hsr_top` takes
no options. Its first layout on these rows routed globally without overflow
and ended detailed routing with 0 violations, but the steps after it and the
sign-off check with extracted parasitics were not reached. The run was
ended in antenna repair, before it wrote its routed result, as Known issues
lists.

## Transparent-clock engine

The transparent-clock engine (`dmp_tc_top`) is a separate top that makes the
eight ports of the switch a one-step transparent clock of IEEE 1588-2019 for
PTP over Ethernet, as the power utility profile of IEC/IEEE 61850-9-3 uses it.
It stamps every received frame with its ingress time, sits inline in the eight
transmit streams in front of the MACs, adds each event message's residence
time (and in peer-to-peer mode the ingress link delay) to its correctionField
and writes a new FCS. It keeps the wire times of chosen event messages for the
host. It uses only the project's RAM wrapper and reset synchronizer, so it
builds alone from `rtl/tc/dmp_tc.f`. `doc/tc/interface.rst` specifies its
ports, MAC contract, formats, correction rules, registers and reset.

```
 rx tap[0..7] ─► dmp_tc_rx_stamp x8 ─────────────────► ingress stamp[0..7] (kept by the switch)
                        │ rx records
 tx in[0..7] ──► dmp_tc_corrector x8 ────────────────► tx out[0..7] (to the MACs, tready back)
 (sideband: stamp,      │ walker, delay line, correction, FCS check
  port, host flags)     │ tx records
                        ▼
 tod_ns ─► dmp_tc_step_detect (epoch)     dmp_tc_capture_queue (16 sources, 1,024 records in SRAM)
 APB4 ◄─► dmp_tc_regs ◄───────────────────────────┘
  irq ◄─────┘
```

- Eight receive taps, 16 bits with tkeep, tlast and tuser, never stalled,
  with the MAC's sub-cycle delimiter offset. A stamp comes 2 cycles after
  every tlast, with a valid bit, the time epoch and the message class.
- Eight inline transmit paths with a delay line of at most 8 beats, a fixed
  delay of 7 cycles, tready passed upstream from the line's room, and no idle
  cycle put into a busy stream.
- Corrections in E2E and P2P mode and one-step corrections from the host, in
  correctionField units with the MAC offsets. Saturation to
  0x7FFF_FFFF_FFFF_FFFF for an invalid stamp, a time step, a residence over
  `MAX_RESIDENCE` or an overflow, each counted.
- FCS check and regeneration, with damaged frames leaving with a bad FCS and
  tuser error. A null abort beat after reset.
- Time steps of `tod_ns` counted into a 2-bit epoch that every stamp carries.
- Receive and transmit capture records drained round-robin into a 1,024-record
  SRAM queue, read through APB4 with a level interrupt and a drop count.
- APB4 registers with per-port latencies, link delays and counters, with a C
  register header in `sw/dmp_tc_regs.h`.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Corrected correctionField against the model, and correction against the wire's delimiter times | equal to the bit, within 1 ns, all 8 ports at line rate with 64-octet frames, residence 0 to 1 ms, MAC stalls, drifting MAC clocks | 20,800 of 20,800 frames equal to the bit, 9,705 corrections, worst error 0.500 ns | `make test` (`tc_top/tc_top_line_rate`) |
| Corrector delay D, first beat in to first beat out with the MAC ready | 8 cycles or less, exact, no idle cycle in a busy stream, every output FCS good unless the input's was bad or errored | 7 cycles for 95,930 of 95,930 beats at the top and 5,899 of 5,899 at the unit, no idle cycle, 158 good and 2 bad output FCS for 2 damaged frames | `make test` (`tc_top/tc_top_latency`, `tc_corrector/tc_corrector_latency`) |
| Stamp latency L_R after tlast | 8 cycles or less, no variation, all 8 taps at line rate | 2 cycles, variation 0, 16,000 stamps | `make test` (`tc_top/tc_top_stamps`) |
| Capture records against the model | equal in content and order, lost only by a full queue and then counted | 1,020 of 1,020 equal, 0 dropped. With the queue left full, 1,200 offered, 1,024 kept, 176 dropped and counted | `make test` (`tc_top/tc_top_capture`, `tc_top/tc_top_capture_full`) |
| Fields against tshark's PTP dissector | equal | messageType, domainNumber, sequenceId and correctionField equal on every compared frame | `make test` (`tc_top/*`) |
| RTL line and branch coverage, cover points | 90%, every cover point | 774 of 774 lines and 423 of 423 branches of `rtl/tc/`, 117 of 117 cover bins, no exclusion | `make coverage` |
| Mutants | 30, every one killed or at most 2 waived | 28 killed, 1 proved equivalent by eqy (`m081`), 1 waived as equivalent without a proof (`m069`) | `make mutants` (transparent-clock units) |
| Corrector octets, beats, context and bound, capture drain | proved, a bounded proof with its depth | beat count, framing, octets outside the windows and the first-beat context of the correction stage proved without a bound (k-induction at depth 4) with free gaps and stalls, at frames of up to 24 beats (32 for the context). The hold bound to depth 21 with free gaps and stalls and 40 with a busy stream. Capture drain in order and without loss to depth 12 | `make formal` |
| Whole engine at 80 MHz, before layout | no negative setup slack | +3.45 ns worst setup slack (slow corner, `rx_offset` into the receive stamper's `frame_delay_q`), +6.55 ns between flops, 95,464 cells with 17,789 flops, 4 SRAM macros, 1.86 mm² logic, 0.95 mm² macros | `make synth SYNTH_TOP=dmp_tc_top` |
| Synthesized netlist from X, and one top-level test | control outputs known after reset, test passes | 1,383 checks over 97 cycles without error, every control output known from two cycles after reset, `ready` at r + 2, the null abort beats taken by the MACs. `tc_top_smoke` passes with 17 frames equal to the model (5 corrected) and 0 tshark differences, on the netlist of `make synth` above | `make gates GATES_TOP=dmp_tc_top` |
| Receive stamper layout at 80 MHz | routed, no DRC, no negative slack | 2,272 cells without fill, +3.41 ns setup, +0.19 ns hold, recovery +8.20 ns and removal +0.33 ns with `rst_n` at the flop budget, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_tc_rx_stamp` |
| Register block layout at 80 MHz | routed, no DRC, no negative slack | not met. The first layout had +0.06 ns setup after global routing, from `psel` through a hold buffer and the access checks to `regs_queue_pop`, and its detailed routing left 5,324 violations after two passes and had not ended. The second, spread at a density of 0.45 with routing room and a setup margin, had -0.14 ns on the same path from `pstrb` after global routing and 8,323 violations after its first detailed routing pass. Not rerun with `rst_n` at the flop budget; these runs had `rst_n` unconstrained | `make pnr PNR_TOP=dmp_tc_regs` |
| Step detector layout at 80 MHz | routed, no DRC, no negative slack | 1,752 cells without fill, +2.98 ns setup, +0.19 ns hold, recovery +9.72 ns and removal +0.28 ns with `rst_n` at the flop budget, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_tc_step_detect` |
| Whole engine after placement | no negative setup slack, every unit pair met | not met by 0.09 ns after global placement alone: -0.09 ns from `pstrb` into the register block's port latency registers (synthesis gate sizes), every one of the 79 unit pairs met (worst +2.61 ns). After the flow's resizing, detailed placement and setup repair +0.66 ns worst setup (`tod_ns` into the step detector), all 79 unit pairs met (worst +2.57 ns) | `make pnr PNR_TOP=dmp_tc_top PNR_STAGE=3_3_place_gp`, `make pnr PNR_TOP=dmp_tc_top PNR_STAGE=place_repair_timing` |
| Corrector layout at 80 MHz | routed, no DRC, no negative slack | 10,138 cells without fill, +1.69 ns setup, +0.17 ns hold, recovery +6.29 ns and removal +0.48 ns with `rst_n` at the flop budget, 0 DRC, every net routed | `make pnr PNR_TOP=dmp_tc_corrector` |
| Capture queue layout at 80 MHz | routed, no DRC, no negative slack | not met by one DRC violation: 16,205 cells before fill, global routing without overflow, +0.37 ns setup and +0.18 ns hold after global routing (estimated wires), detailed routing stopped with one Metal3 spacing fault between the `clk` pin and its neighbour, so no figures with extracted parasitics. Not rerun with `rst_n` at the flop budget; these runs had `rst_n` unconstrained | `make pnr PNR_TOP=dmp_tc_capture_queue` |

Layout figures are with extracted parasitics at both corners, and placement
figures with wires estimated from the placement. The whole engine is placed
but not routed. Its units are laid out one at a time under the same budgets
as the Durant-MAP units (`doc/timing.rst`, Transparent-clock units).

Release 1.0 of the engine is not marked. The register block and the capture
queue missed their layouts after two attempts each, and the whole engine
misses setup by 0.09 ns after global placement alone, on the register
block's APB write path. Capturing the partial-write check, the write flag and
the command bits in the APB setup phase would take that path off both
misses. A clock pin kept clear of the record pins would remove the capture
queue's one DRC fault. Neither fix has been made, and `doc/known_issues.rst`
lists both.

`make synth` and `make pnr` need OpenROAD-flow-scripts (`FLOW_HOME`) and the
IHP SG13G2 PDK (`PDK_ROOT`). `make synth` runs the flow's own synthesis step
and times its netlist with OpenSTA inside OpenROAD.
