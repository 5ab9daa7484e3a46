# offing-gbdt

offing-gbdt is a cut-through gradient-boosted decision-tree signal engine for
one 25 Gb/s UDP market-data feed. It scores every message with a tree
ensemble while the message arrives, decides as soon as the trees allow, and
sends (σ, ρ)-regulated buy and sell triggers on AXI4-Stream. New models are
swapped into the running engine through two profile banks. The block runs on
one 390.625 MHz clock and targets ASAP7.

```
 XGMII 64b+8 ─► ofg_rx ─► ofg_msg ─8 features─► ofg_fsb ─group pushes─► ofg_cmp ─exits─► ofg_acc
                 │ FIFO      │ key, price, size   ▲ │ ▲ directory      16 x 32 lanes     │ 16 leaf banks
                 │           ▼                    │ │ └──────────── decisions ───────────┘
 tod_ns ─────────┘       ofg_ist ─6 derived───────┘ ├─► ofg_trg ─► AXIS 128b (triggers, confirm, cancel)
                                                    └─► ofg_log ─► AXI4 write (decision ring)
 AXI4-Lite ─► ofg_csr ─commands─► ofg_mdl ─profile writes (idle bank)─► msg, ist, fsb, cmp, acc
                 │                   ├─ canary vectors ─► fsb
                 │                   └─ AXI4 reads (profile images, canary vectors)
                 └─ key map edits, regulators, halt, log ring ─► ist, trg, log
```

## 1. Features

- XGMII receive with start in lane 0 or 4, CRC-32, one 802.1Q tag, IPv4, UDP
  and address checks, and a 4 KB payload FIFO with whole-datagram admission.
- Length-prefixed messages across word and datagram boundaries, 16 message
  types with templates of up to 32 fields, `sat16((x - offset) >>> shift)`
  quantizers and up to eight landings per cycle.
- A live-edited 8,192-entry two-way key map and 4,096 instrument slots with
  read-modify-write forwarding and six derived features.
- Eight message contexts, 16 landing queues and 512 comparator lanes over
  2,048 nodes and 2,048 leaves in 16 to 128 trees of depth 4 to 7.
- A signed 24-bit score with running bounds, decided early when the bounds
  clear a threshold. Decisions can leave out of message order.
- 64 group regulators and a global regulator, trigger, confirm and cancel
  records, and a kill switch.
- Double-banked profiles with a checked loader, canary vectors in receive idle
  time, commit at a sequence or the next message, rollback and epochs.
- AXI4-Lite registers, a 16-credit command queue, 45 statistics counters and
  seven interrupt causes.
- A 128-bit decision record per message, written in message order to a host
  ring, with records dropped and counted when the ring is full.

The comparator node records are held in flops in the lanes instead of the
banked SRAM of the requirements, because a landing compares every record it
covers in the next cycle, so every record is read in every cycle.

The documents in `doc/` are the Interface Specification, Microarchitecture,
Verification Plan, Implementation Notes and Design Review Findings. Software
sees the block through the register header `sw/ofg_regs.h`.

## 2. Running the tests

The one test command is `make ci`, which `.ci/run` calls on a clean clone.
It ends with a line `N passed, N failed`. The other make targets, with what
they run and need, are listed in the Verification Plan, section 15.

## 3. Measured results

Every target of the requirements is given in the table, measured on
Verilator 5.052 with the bound checkers on. Latency is counted as in the
Verification Plan, section 12.1.

| Target | Requirement | Measured | Commit | Make target |
| --- | --- | --- | --- | --- |
| Latency, up to 32 trees | 16 cycles, when no feature drives more than 512 nodes | Missed. At the node limit the worst is 19 cycles on 16 and 32 trees for isolated messages and 20 on 32 trees for 32- to 60-byte messages back to back, and 18 isolated and 19 back to back on 32 trees when four derived features of 504 nodes follow a key in the type byte's data item. Below it, 32 trees of 336 nodes per feature take 17 cycles when a derived beat waits for a price in the last bytes while the next message lands fields behind its key, and a message whose key lookup waits behind a map edit on its slot takes 17 on 16 trees (design::latency_at_map_edit). Messages shorter than 32 bytes back to back take up to 86 cycles on 16 trees with payload stalls | 9a63a6e | `make test` (top.test_latency_limit, top.test_latency, top.test_latency_short, top.test_review_cases, top.test_move_bound) |
| Latency, 64 or 128 trees | 20 cycles, when no feature drives more than 512 nodes | Missed. At the node limit the worst is 21 cycles on 128 trees for isolated messages, and 23 on 128 trees and 21 on 64 trees for 32- to 60-byte messages back to back. Messages shorter than 32 bytes back to back take up to 28 cycles on 128 trees | 9a63a6e | `make test` (top.test_latency_limit, top.test_latency, top.test_latency_short) |
| Throughput | full line rate of 32-byte messages in maximum-size datagrams under the largest profile, no drops | 4.55 to 4.56 cycles per message decided against 4.58 arriving, with no datagram dropped, on all four line-rate profiles | 9a63a6e | `make test` (top.test_throughput) |
| Swap safety | 1,000 commits under full load, no message under mixed epochs, no decision lost or duplicated | 1,000 commits over 38,064 messages in 3 min 51 s, with every trigger's epoch and score equal to the model's under its bank and no datagram dropped | 8822073 | `make swap` (top.test_swap_safety) |
| Exactness | every score bit-exact against the model | Bit-exact for all four shapes. The model's scores equal those of onnxruntime's tree-ensemble regressor | 9a63a6e | `make test` (top.test_eval_scores, top.test_smoke, model.test_onnx) |
| Regulation | at most σ + ρt triggers in any t cycles over the regulator sweep | Every σ from 1 to 16 at both rates within its bound, in the group and the global sweep, with `tready` free and with it held low about a third of the cycles | 9a63a6e | `make test` (top.test_regulators) |
| Coverage | 90% of lines and branches, every exclusion with a reason, the test plan's cover points | Met by every unit over 539 tests, with lines from 99.2% (msg) to 100%, branches from 97.9% (msg) to 100%, and 52 of 52 cover points of the Verification Plan, section 6 | 9a9124f | `make coverage` |
| Formal | one epoch per message, early decisions that agree with the full score and at most σ + ρt triggers at two trees of depth 2, and at small sizes ordering, exclusive ownership, nothing lost or duplicated and progress within a bound | 19 passed, 17 of them unbounded. The carry-save tree is proved complete at 4 operands and level by level at its full 32 operands of 22 bits, with no wrap of its sum. The proofs cover order and no loss or duplication in three FIFOs and the command queue, bank and context ownership, a log record at the FIFO head within two cycles, no trigger or confirm newly presented during a halt on ofg_trg at full size, and the wraps of the statistics counters, the epoch and the 64-bit cycle count read as CYCLE_LO then CYCLE_HI | 9a63a6e | `make formal` |
| Mutants | 30 one-line faults, half in control logic, every survivor caught or proved equivalent, at most two waived | 30 rows, all passed and none waived. 16 are in control and 14 in data, because a row redrawn for a removed data line came out as control. M31 is proved equivalent by eqy, which CI does not run, and M37 by the proof fsb_mapped | 9a63a6e | `make mutants` |
| Lint and elaboration | Verilator -Wall and slang with every waiver given a reason, no unintended latch, loop, undriven or multiply driven net | Passed | 9a63a6e | `make lint`, `make elab` |
| Bank protocol models | each model within five minutes, what it leaves out stated | Four models pass, the largest with 3,470,816 states in 166 s. Their checks and omissions are given in the Interface Specification, section 11.5 | b4472b2 | `make model` |
| CI time | ten minutes for lint, elab and test, half an hour for the whole run (aims) | 654 passed and 0 failed, with 13 failing tests listed as known issues, on a clean clone with an empty HOME. The run took 2,632 s beside a layout and a gate-level run, and test ended at 1,859 s, so both aims were missed. The CI run of commit 2065f71 took 1,489 s in all | 9a9124f | `make ci` |
| Synthesis | the full-size design synthesized and timed at 390.625 MHz | 2,824,711 cells and 280 macros with no negative setup slack. The worst setup slack is +419.7 ps inside a unit and +414.5 ps between units, and hold is +5.9 ps before layout | 034a953 | `make synth` |
| Layout | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners, separate minimum and maximum delays on every port | Missed. Nine units pass against the current per-net port budgets. ofg_fsb misses setup by 165.1 ps at the slow corner and 13.3 ps at the fast corner, and fast-corner hold by 6.9 ps, in its seventh attempt on the current RTL. Section 4 gives the figures of every unit | Per unit | `make pnr` |
| Gate-level | the synthesized netlist passes one top-level test and, started from X in Icarus, leaves reset with every control output known | All ten unit reset checks passed (ofg_cmp at `GROUPS 2 LANES 8`), and top.test_smoke passed with nine unit netlists and ofg_cmp as RTL, in 84 min beside a layout, layout trials and a CI run. The full netlist has not been simulated (gls::cmp_full_size) | 928b91a | `make gls` |

The synthesis figures of every unit, the layout settings and the gate-level
runs are given in the Implementation Notes, sections 1, 2 and 3.

## 4. Layout

Every unit is laid out alone by `make pnr PNR_UNITS=<unit>` from one config
and one SDC, ofg_msg and ofg_cmp at the reduced sizes of the Size column. WC
is the slow corner and BC the fast corner. The Budgets column names the
commit of the port budget table a layout was timed against. The table of
commit b00e8bf differs from that of commit c6d0c8a only in the rows of the
`fsb_cmp_push_*` outputs, so a layout against either counts for every unit
but ofg_fsb and ofg_cmp. The last column names earlier layouts, which no
longer count.

| Unit | Size | Laid out on | Budgets | Cells | Unrouted nets | Router DRC | Setup / hold WC | Setup / hold BC | Result | Earlier layout |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| ofg_rx | full | 86ed2c3 | b00e8bf | 8,342 | 0 | 0 | +81.2 / +27.5 ps | +172.7 / +22.1 ps | pass | 34785f2 stopped in CTS, c6d0c8a missed WC setup by 29.3 ps, RTL changed since |
| ofg_msg | `LANDINGS 1 TYPES 2` | 034a953 | b00e8bf | 48,567 | 0 | 0 | +14.3 / +29.3 ps | +75.3 / +19.7 ps | pass | c6d0c8a missed WC setup by 12.9 ps, e50b64d by 11.5 ps and 2065f71 by 166.1 ps, RTL changed since |
| ofg_ist | full | 8bcf3ef | b00e8bf | 60,787 | 0 | 0 | +35.5 / +44.1 ps | +139.3 / +18.6 ps | pass | 034a953 missed WC setup by 109.0 ps, 3d78b39 by 8.2 ps and 8822073 by 2.0 ps at the same output |
| ofg_fsb | full | 8bcf3ef | b00e8bf | 18,073 | 0 | 0 | −165.1 / +34.6 ps | −13.3 / −6.9 ps | missed setup at both corners and fast-corner hold (pnr::ofg_fsb) | 34785f2 missed WC setup by 131.0 ps, e6c2082 by 83.0 ps, 041a14d stopped at −293.4 ps after clock-tree synthesis, c6d0c8a at −649.7 ps, 03edd11 at −651.4 ps after global routing, 456b5d0 missed |
| ofg_cmp | `GROUPS 1 LANES 4` | 7a13b4f | b00e8bf | 36,717 | 0 | 0 | +11.7 / +20.7 ps | +121.0 / +18.7 ps | pass | c6d0c8a passed against the table of that commit, 9e4ce64 stopped in detailed routing |
| ofg_acc | full | c6d0c8a | c6d0c8a | 22,683 | 0 | 0 | +22.0 / +54.6 ps | +140.1 / +21.8 ps | pass | 9404cdd passed, RTL changed since |
| ofg_trg | full | 34785f2 | b00e8bf | 33,571 | 0 | 0 | +18.7 / +67.8 ps | +116.7 / +26.4 ps | pass | 5257cbf missed WC setup by 3.2 ps against the table of c6d0c8a, RTL changed since |
| ofg_log | full | ee435db | c6d0c8a | 6,451 | 0 | 0 | +76.8 / +18.8 ps | +170.6 / +17.6 ps | pass | 85db333 passed with the same figures |
| ofg_mdl | full | 1e36425 | c6d0c8a | 48,521 | 0 | 0 | +18.7 / +38.0 ps | +113.1 / +25.8 ps | pass | e3d2f7b passed against an earlier table |
| ofg_csr | full | 86ed2c3 | b00e8bf | 39,607 | 0 | 0 | +29.0 / +42.5 ps | +139.0 / +24.8 ps | pass | b4e15b4 passed against the table of b368d2f |

## 5. Release and known issues

This is a pre-release with every feature of the requirements built. It
becomes release 1.0 when every unit has passed `make pnr` against the per-net
port budgets of `syn/pnr/port_budgets.tcl`, or has its miss listed as a known
issue after two attempts.

Failing tests, missed targets and open limits are listed with a reason each
in `dv/known_issues.txt`, and none of them is a data corruption or a hang. A
failing test listed there is reported as known and does not fail the run.
