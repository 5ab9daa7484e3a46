# offing-gbdt

offing-gbdt is a cut-through gradient-boosted decision-tree signal engine for
one 25 Gb/s UDP market-data feed. It scores every message with a tree
ensemble while the message arrives, decides as soon as the trees allow, and
sends (σ, ρ)-regulated buy and sell triggers on AXI4-Stream. It runs on one
390.625 MHz clock and targets ASAP7.

```
 XGMII 64b+8 ─► ofg_rx ─► ofg_msg ─8 features─► ofg_fsb ─group pushes─► ofg_cmp ─exits─► ofg_acc
                 │ FIFO      │ key, price, size   ▲ │ ▲ directory      16 x 32 lanes     │ 16 leaf banks
                 │           ▼                    │ │ └──────────── decisions ─────────────┘
 tod_ns ─────────┴─────► ofg_ist ─6 derived───────┘ ├─► ofg_trg ─► AXIS 128b (triggers, confirm, cancel)
                                                    └─► ofg_log ─► AXI4 write (decision ring)
 AXI4-Lite ─► ofg_csr ─commands─► ofg_mdl ─profile writes (idle bank)─► msg, ist, fsb, cmp, acc
                                     ├─ canary vectors ─► fsb
                                     └─ AXI4 reads (profile images, canary vectors)
```

## Release

This is a pre-release of offing-gbdt. It becomes release 1.0 when every unit
has passed `make pnr` or has its miss listed in `dv/known_issues.txt` after two
attempts.

The design RTL is that of commit 9e4ce64. On commit d73975d, with the same
design RTL and the current tests and checkers, `make ci` ended with 500
passed, 0 failed. Every feature of the requirements is built, and the
comparator node records are held in flops instead of banked SRAM because
every record is read in every cycle. The latency, throughput and exactness
targets hold in `make test` up to the line rate of 32-byte messages, and
coverage, cover points, proofs and mutants pass in `make ci`. The
1,000-commit run of `make swap` and the bank protocol models of `make model`
pass on this design RTL, and so does the full-design `make synth`. The gate-level
smoke test of `make gls` runs with ofg_cmp as RTL. No entry of
`dv/known_issues.txt` is a data corruption or a hang. The layout state of
every unit is given in the results below.

## Features

- XGMII receive with start in lane 0 or 4, CRC-32, one 802.1Q tag, IPv4 and
  UDP checks, destination address and port filters, and whole-datagram
  admission into a 4 KB payload FIFO with a bypass.
- Length-prefixed feed messages across word and datagram boundaries, 16
  message types with templates of up to 32 entries, quantizers
  `sat16((x - offset) >>> shift)` and up to eight landings per cycle.
- An 8,192-entry two-way key map edited live, which moves one resident entry
  to its other bucket when both buckets of a new key are full, 4,096 slots of
  instrument state with read-modify-write forwarding, and six derived
  features.
- Eight message contexts, packed per-group node lists, 16 group landing
  queues and 512 comparator lanes over 2,048 nodes and 2,048 leaves in 16 to
  128 trees of depth 4 to 7, with trees resolved on the leftmost alive leaf.
  The requirements ask for 512 comparator lanes on banked SRAM. As built,
  every record a landing covers is compared in the cycle after the landing,
  by 128 comparators per group for each of the two landing ports (msg and
  ist), 4,096 in all, and each of the 512 lanes applies one comparison result
  per cycle to its group's vectors. The node records are flops in the lanes,
  because every record is read in every cycle.
- Signed 24-bit score with running bounds. A message is decided in the cycle
  after its last tree exits, or earlier with early decision on, when its
  bounds clear a threshold. Decisions leave out of message order, and log
  records are written in message order.
- 64 group regulators and a global regulator, trigger, confirm and cancel
  records, and a kill switch.
- Double-banked profiles with a checked loader (CRC-32 and every range
  check), canary vectors run in receive idle time, commit at a sequence or at
  the next message, rollback and epochs. Images and vectors are read by an
  AXI4 manager with up to 16 reads in flight. A rollback or forced commit
  queued behind a running canary stops it, so it never waits on live traffic.
- AXI4-Lite registers, a 16-credit command queue, status FIFO, feed
  configuration, 45 statistics counters and seven interrupt causes.
- A decision log that writes a 128-bit record for every message into a host
  ring over the AXI4 write channels, dropping and counting records when the
  ring or its FIFO is full.

The port and register specification is `doc/interface.rst`, the
microarchitecture is `doc/architecture.rst`, and the review findings with
their tests are in `doc/design_review.rst`. Software sees the block through
`sw/ofg_regs.h`.

## Running the tests

The one test command is

```
make ci
```

It runs `make lint`, `make elab`, `make test` and the mutants of the units
whose own tests pass side by side. `make formal` (the SymbiYosys proofs of
`dv/formal`) and `make coverage` start when lint and elab have finished, and
the run ends with a line `N passed, N failed`. `.ci/run` installs the Debian
packages and calls it, and `make ci` installs the Python packages of
`dv/requirements.txt` into `build/venv` while lint and elab run. The compiler
cache, the downloaded packages and the test times of earlier runs are kept in
`/var/cache`, outside the clone and HOME, so a clean clone starts warm on a
machine that has run CI before. Every test runs in its own simulator, the
longest first, and its time-out counts processor time, so a loaded machine
does not fail it. `make model` runs the Murphi models of the bank protocol,
and `make synth` and `make pnr` run the implementation flow. None of these
three run in CI. `make model` needs the Debian package rumur, which `.ci/run`
does not install.

Two clean-clone runs of `.ci/run` with an empty HOME (`CI=true`) on an
8-core machine running nothing else gave the first two rows of the table. The
first found the compiler cache warm for `make test` only, the second for every
build. Both ended with 321 passed, 0 failed. The third row is a clean-clone run
of commit d3a1620 with every compiler cache cold, while a layout ran on four
of the eight cores. It ended with 366 passed, 0 failed. The fourth row is a
clean-clone run of commit 26fe47d on a new machine, so every
cache was cold, while the full-design `make synth` and a gate-level build ran
beside it. It ended with 374 passed, 0 failed. The fifth row is a clean-clone
run of commit 9e4ce64 on a new machine with every cache cold, while the layout
of ofg_trg, the gate-level build and other test builds shared the machine
(load 10 to 27). It ended with 478 passed, 0 failed. The sixth row is a
clean-clone run of commit d73975d while detailed routing of ofg_ist held 21 GB
of the machine's 23 GB and 6 GB of swap (load 10 to 40). It ended with 500
passed, 0 failed.

| Run | lint | elab | formal | mutants | test | coverage | Total | Processor |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Coverage builds cold | 124 s | 309 s | 347 s | 611 s | 885 s | 1,119 s | 18 min 43 s | 8,737 s |
| Every build warm | 113 s | 205 s | 236 s | 355 s | 473 s | 738 s | 12 min 22 s | 5,738 s |
| Every build cold, layout alongside | 384 s | 634 s | 703 s | 1,165 s | 1,720 s | 2,244 s | 37 min 24 s | 12,698 s |
| Every build cold, synthesis alongside | 453 s | 634 s | 687 s | 1,090 s | 1,567 s | 1,900 s | 31 min 45 s | 9,130 s |
| Every build cold, layout and gate-level build alongside | 1,014 s | 922 s | 1,059 s | 1,395 s | 1,953 s | 3,916 s | 65 min 16 s | 15,511 s |
| Builds cold, layout in detailed routing alongside | 1,017 s | 1,019 s | 1,129 s | 1,398 s | 2,123 s | 2,924 s | 48 min 44 s | 14,577 s |

Each time is the second at which the target ended, counted from the start of
`make ci`. The first two rows ran on an earlier tree of 321 checks. With every
build warm, lint, elab, test and mutants ended within the ten minutes that CI
aims at for them, and the whole run, with the proofs and the coverage run that
CI adds once every unit runs at the top level, within its half hour. With the
coverage builds cold beside them, `make test` ended at 885 s, over the ten
minutes. The runs with cold caches beside other jobs took 37, 32, 65 and 49
minutes, over the half hour. The current tree of 500 checks has not been run
on an idle machine.

The swap-safety target of 1,000 commits under line-rate load runs in
`make swap` (top.test_swap_safety with `OFG_SWAP_COMMITS=1000`), outside CI.
`make test` runs the same test with 40 commits.

`make coverage` builds every suite with Verilator line, branch and
cover-property coverage, runs it, merges the data and checks 90 % of lines and
branches per unit and every cover point of `doc/verification.rst`. Exclusions
and their reasons are in `dv/coverage/exclusions.tsv`. It prints a line per
unit and per cover point and the same tally line. Instrumented simulation
takes 23 % to 73 % more CPU time per test, so `make test` stays uninstrumented.

## Measured results

The figures below were measured by the runs named in each row, on Verilator
5.052 with the bound checkers on. Latency is counted from the XGMII cycle that
carries the last byte of the last feature the decision needed to the cycle in
which the trigger's `tvalid` rises. The design RTL has not changed since
commit 9e4ce64. The latency, throughput and score tests fail when their target
is missed, so their pass in the CI run of commit d73975d shows that the
targets hold there, and the worst figures they printed are those of the
commit named in the row.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency, 16 and 32 trees | 16 cycles when no feature drives more than 512 nodes | worst 15 over 80 random messages per shape; worst 16 with four 512-node features back to back (16 trees), 9 for a decision before a late key; on commit b440c0e | `make test` (top.test_latency) |
| Latency, 64 and 128 trees | 20 cycles when no feature drives more than 512 nodes | worst 18 over 80 random messages per shape; worst 19 with four 512-node features back to back (128 trees); on commit b440c0e | `make test` (top.test_latency) |
| Throughput, 32-byte messages | full line rate in maximum-size datagrams under the largest profile, no drops | 4.55 to 4.56 cycles per message decided against 4.58 arriving, no datagram dropped, for all four line-rate profiles; on commit d28eaa2 | `make test` (top.test_throughput) |
| Scores against the model | every score bit-exact | bit-exact for all four shapes; the model's scores equal those of onnxruntime's tree-ensemble regressor | `make test` (top.test_eval_scores, top.test_smoke, model.test_onnx) |
| Swap safety | 1,000 commits under full load, no mixed epochs, no decision lost or duplicated | 1,000 commits over 38,064 messages in back-to-back frames, every trigger's epoch and score from the model under its bank, no datagram dropped, met on commit b4472b2 (the RTL of 9e4ce64) in 6 min 54 s; `make test` runs the same test with 40 commits | `make swap` (top.test_swap_safety) |
| Regulation | at most σ + ρt triggers in any t cycles over the regulator sweep (1/5 to 16/80 at ρ = 0.2, 1/2 to 16/32 at ρ = 0.5) | every setting of the sweep within its bound, with `tready` free and held low about a third of the cycles; no trigger counts are recorded | `make test` (top.test_regulators::test_regulator_sweep, test_regulator_sweep_throttled) |
| Line and branch coverage per unit | 90 % of lines and branches | every unit met: lines 97.8 % (trg) to 100 %, branches 96.7 % (msg) to 100 %, over the 393 tests of every suite, in the CI run of commit d73975d | `make coverage` |
| Cover points of the verification plan | every point hit | 52 of 52 hit, the requirements' five corner cases included, in the CI run of commit d73975d | `make coverage` |
| Formal proofs at two trees of depth 2 and other small sizes | one epoch per message, early decisions that agree with the full score, at most σ + ρt triggers in any t cycles | 11 passed in 110 s in the CI run of commit d73975d, every one unbounded: trg bucket bound, acc early decision, fsb, mdl, log FIFO, command queue FIFO and rx payload FIFO (depth 4) ownership and order, csr dispatch, credits, command order and urgent count, and the M37 equivalence; carry-save tree complete at 4 operands | `make formal` |
| Mutants | 30 one-line faults drawn across the units, half in control logic, every survivor caught by a new test or proved equivalent, at most two waived | 30 rows, three per unit, 15 in control and 15 in data; every row passed in the CI run of commit d73975d, with M08 waived, M31 proved equivalent by eqy (not re-run in CI) and M37 by the proof fsb_mapped | `make mutants` |
| Lint and elaboration | Verilator -Wall and slang with every waiver given a reason; no unintended latch, combinational loop, undriven or multiply driven net | passed in the CI run of commit d73975d | `make lint`, `make elab` |
| Bank protocol models | each Murphi model within five minutes, what it leaves out stated | four models pass on commit b4472b2 with rumur 2025.02.02: bank_messages 3,470,816 states in 166 s, bank_pipeline 1,295,256 in 95 s, canary_queue 1,081,944 in 46 s, canary_pipeline 9,338 in 5 s; their checks and omissions are in the interface specification (section Protocol check) | `make model` |
| CI time | lint, elab and test within ten minutes, the whole run with coverage, formal and mutants within half an hour (aims) | 473 s for lint to test and 12 min 22 s in all with every build warm on an idle machine, on an earlier tree of 321 checks; 48 min 44 s for the 500 checks of commit d73975d beside a layout in detailed routing; no idle-machine run of the current tree | `make ci` |
| Synthesis of the full design, slow corner, 2.56 ns | 0 ps or more | on commit b4472b2 (the RTL of 9e4ce64): 2,837,871 cells and 280 macros in 433,532 µm², worst setup +220.8 ps, no negative slack, worst hold +5.3 ps before layout; per-unit figures below | `make synth` |
| Layout of every unit, slow and fast corners, 2.56 ns | every net routed, no router DRC, no negative setup or hold slack | ofg_rx, ofg_ist, ofg_acc, ofg_trg and ofg_log pass on their current RTL; ofg_csr passed before its last change; the first ofg_fsb attempt missed; ofg_cmp was stopped in detailed routing; ofg_msg and ofg_mdl not yet laid out; table below | `make pnr` |
| Gate-level simulation | netlist leaves reset from X with every control output known, passes one top-level test | every control output known in the 5,000 cycles after reset for all ten unit netlists of commit 9e4ce64 (ofg_cmp at two groups of eight lanes); top.test_smoke::test_smoke passes on ofg_top with the nine other unit netlists (351,549 cells) and ofg_cmp as RTL | `make gls` |

`make pnr` runs the flow unit by unit from `syn/pnr/config.mk` and
`syn/pnr/constraints.sdc` (`PNR_UNITS`, `OFG_PARAMS` and `NUM_CORES` select
units, reduced sizes and cores). Port delays are counted from the clock at a
flop of the unit, so that after clock-tree synthesis they carry the same
insertion delay as the flops of the neighbouring units. Before clock-tree
synthesis this is the ideal edge, so the `make synth` figures do not depend on
it. Hold is repaired with a 20 ps margin. The layouts of ofg_log and ofg_acc
in the table below used a 5 ps margin.

Units up to 40,000 cells are laid out at full size. ofg_msg and ofg_cmp are
laid out at reduced sizes, which `syn/pnr.sh` sets unless `OFG_PARAMS` is
given: ofg_msg with one landing per cycle and two message types
(`LANDINGS 1 TYPES 2`, 47,333 cells in the flow's synthesis) and ofg_cmp with
one group of four lanes (`GROUPS 1 LANES 4`, 36,611 cells). ofg_ist
(60,270 cells in `make synth`) and ofg_mdl (47,194, and 48,184 in the flow's
synthesis) have no reduced size and are laid out at full size, which needs up
to 18 GB in detailed routing.

Every unit is laid out from the settings of `syn/pnr/config.mk` except
ofg_fsb, ofg_ist, ofg_cmp and ofg_msg, for which `syn/pnr.sh` passes the
settings in the tables below. ofg_fsb has 5,431 pins and 56 register files with about 210
connected pins each, and its decision stream runs from input ports to output
ports through logic and no register.

| Setting | ofg_fsb | Default | Reason |
| --- | --- | --- | --- |
| `CORE_UTILIZATION` | 22 | 40 | room for the macros with their halos, and the pins fill 45% of the edge slots instead of 60% |
| `MACRO_PLACE_HALO` | 6 4 | 2 2 | cell rows beside the macro pins and wider gaps between macro rows |
| `CTS_ARGS` | clusters of one macro (2 clock pins within 10 µm) | clusters of 4 clock pins within 67 µm | short clock leaf wires to the 25 fF macro clock pins |
| `IO_CONSTRAINTS` | `syn/pnr/ofg_fsb_io.tcl` | none | the 209 pins of `acc_fsb_dec_*`, `ist_fsb_done_*` and `fsb_trg_*` share 48 µm of the bottom edge |
| `POST_CTS_TCL` | `syn/pnr/hold_passes.tcl` | none | hold repair is called again while it still adds buffers |

The repair is called again because ofg_fsb passes `ist_fsb_land_value` straight
to 96 bits of `fsb_cmp_push_value`. Such a path keeps a hold slack of +10 ps
against the 20 ps margin, the repair backs out every buffer it puts on it, and
each backed-out buffer ends one call of the repair early.

ofg_ist has 156 register files (43,820 µm²) and 7,731 µm² of cells after the
flow's synthesis. The macro placer took 36 minutes on it and left 4 µm gaps
between macros, where detailed placement could not place tie cells and
buffers. Its register files are therefore placed by a script, with the
settings in the table below.

| Setting | ofg_ist | Default | Reason |
| --- | --- | --- | --- |
| `CORE_UTILIZATION` | 30 | 40 | channels of 23.3 µm between the macro stacks, 11.7 µm for each pin edge |
| `MACRO_PLACEMENT_TCL` | `syn/pnr/ofg_ist_macros.tcl` | none | every register file placed by memory and tile, so the macro placer is skipped |

The script stands the register files in 20 stacks of up to eight, four below
and four above a street through the middle of the core. Stacks alternate
between MY and R0, so that the pin edges of two stacks face each of the ten
channels and the other stacks stand back to back. A channel holds one tile
column of both map ways, the six quantizer tables or sixteen rows of one
slot-state tile column. On commit 9e4ce64 with these settings, ofg_ist was
taken through detailed placement only, and the placed design was globally
routed without a clock tree. The macros were placed in 7 s, detailed placement
left no cell unplaced, global routing had no overflow, and the worst setup
slack with ideal clocks was +213.0 ps after placement and +158.6 ps on
global-route parasitics. The full run on commit b4472b2, with the same RTL,
passes (table below).

ofg_cmp at `GROUPS 1 LANES 4` has no macros, but it needs 1.8 times the
global-route wire of ofg_trg for about the same cell area (339 mm against
186 mm). At the default settings its cells filled 83% of the core at a
density of 0.60, and the first pass of detailed routing left 19,834
violations, 9,498 of them M2 end-of-line keepouts at cell pins. It is
therefore laid out with the settings in the table below.

| Setting | ofg_cmp | Default | Reason |
| --- | --- | --- | --- |
| `CORE_UTILIZATION` | 30 | 40 | a third more core area for the same cells |
| `PLACE_DENSITY` | 0.40 | 0.60 | cells spread over the whole core, 8.7 instead of 11.6 pins per µm² |
| `FASTROUTE_TCL` | `syn/pnr/ofg_cmp_fastroute.tcl` | 25% derating on M2 to M7 | M2 derated to 50% and M3 to 40%, so that global routing moves their wire to M4 and M5 |

With these settings ofg_cmp was taken from the synthesized netlist of the
9e4ce64 run, whose RTL is unchanged, through clock-tree synthesis and global
routing only.
Global routing had no overflow with 398 mm of wire. M2 demand per µm² of
core fell by 27% and M3 demand by 15% against the 40% run, and M4 and M5
carried 27% and 15% of their capacity. On global-route parasitics the worst
setup slack was +196.0 ps (slow) and +1,042.2 ps (fast), and the worst hold
slack +30.3 ps and +21.9 ps. Detailed routing has not been run, so router
DRC, its memory and the final slack are not known.

ofg_msg at its reduced size has ten register files (2,809 µm²), 5,946 µm² of
cells and 750 pins after the flow's synthesis. Its outputs `msg_fsb_alloc_bank`
and `msg_fsb_alloc_epoch` are wired straight from `mdl_msg_bank` and
`mdl_msg_epoch`, as 96 bits of ofg_fsb are. It keeps the default floorplan and
macro placement and takes the two ofg_fsb settings in the table below.

| Setting | ofg_msg | Default | Reason |
| --- | --- | --- | --- |
| `CTS_ARGS` | clusters of one macro (2 clock pins within 10 µm) | clusters of 4 clock pins within 67 µm | short clock leaf wires to the 25 fF macro clock pins |
| `POST_CTS_TCL` | `syn/pnr/hold_passes.tcl` | none | hold repair is called again while it still adds buffers |

On commit b4472b2 with the default floorplan, ofg_msg was taken through
detailed placement only, and the placed design was globally routed without a
clock tree. The macro placer took 310 s. It stood the eight macros of the two
list banks in three groups at the left edge, five of them with their pin edge
4 µm from the back of the next macro, and the two quantizer macros at the
right edge. Detailed placement left no cell unplaced, with a largest move of
35.1 µm, the densest 6 µm by 12 µm bin was 58% full, and the pins took 12% of
the 6,252 edge slots (546 on the right edge). Global routing cleared its overflow in the
first extra iteration and ended with none, at 29.6% use of M2 and 27.2% of M3.
With ideal clocks the worst setup slack was +128.2 ps after placement and
+13.6 ps on global-route parasitics, on the paths from `u_tables.pw_data_q` to
`u_tables.extent_q`, where the four template entries of a beat are compared one
after another. At the fast corner the wired outputs held +10.2 ps of hold and
the register-file write data +8.1 ps, both under the 20 ps margin.

A second run with the ofg_fsb halo of 6 µm by 4 µm placed the macros in 105 s,
along the top and side edges with 12 µm pin channels, and moved no cell more
than 6.2 µm. Global routing again ended without overflow, but the extent paths
fell to −49.0 ps on global-route parasitics before repair, so the default halo
is kept. Clock-tree synthesis and detailed routing have not been run for
either floorplan.

ofg_mdl has no macro and needs no setting of its own. On commit b4472b2 it was
taken through detailed placement and global routing in the same way. Its 1,407
pins took 25% of the 5,544 edge slots, the densest bin was 69% full, and global
routing had no overflow without extra iterations, at 36.5% use of M2 and 32.6%
of M3. With ideal clocks the worst setup slack was +331.9 ps after placement
and +306.2 ps on global-route parasitics, on the path from `msg_mdl_seq`
through logic to `mdl_msg_epoch`. After placement every path from an input to
an output held at least +95.0 ps of hold at the fast corner.

The global-route wirelength was 332,972 µm for ofg_msg and 366,614 µm for
ofg_mdl, against 186,005 µm for ofg_trg, which took 51 minutes and 11.6 GB,
and 339,381 µm for ofg_cmp, which reached 13.8 GB in detailed routing. A full
run of either unit is therefore expected to take about two hours on six cores
and 14 to 17 GB in detailed routing, so both fit the machine when no other
large job runs beside them.

The table gives every unit with the size it is laid out at, the commit it was
laid out from and the figures of `syn/pnr/summary.py`. A unit with no figures
has not been laid out to the end from its current RTL. The RTL of ofg_rx,
ofg_acc, ofg_trg and ofg_log is unchanged between the commit named and the
head of the repository. ofg_csr changed after its layout.

| Unit | Size | Commit | Cells | Unrouted nets | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| ofg_rx | full | 4e2b4e9 | 7,497 | 0 | 0 | +311.0 ps | +27.8 ps | +695.8 ps | +22.5 ps | pass | `make pnr PNR_UNITS=ofg_rx` |
| ofg_msg | `LANDINGS 1 TYPES 2` | | | | | | | | | not laid out | `make pnr PNR_UNITS=ofg_msg` |
| ofg_ist | full | b4472b2 | 60,476 | 0 | 0 | +196.0 ps | +46.3 ps | +816.5 ps | +29.5 ps | pass | `make pnr PNR_UNITS=ofg_ist` |
| ofg_fsb | full | 456b5d0 | | | | | | | | first attempt stopped in global routing | `make pnr PNR_UNITS=ofg_fsb` |
| ofg_cmp | `GROUPS 1 LANES 4` | 9e4ce64 | | | | | | | | stopped in detailed routing (19,834 violations after the first pass) | `make pnr PNR_UNITS=ofg_cmp` |
| ofg_acc | full | 97868bf | 22,547 | 0 | 0 | +68.0 ps | +53.0 ps | +622.5 ps | +15.8 ps | pass | `make pnr PNR_UNITS=ofg_acc` |
| ofg_trg | full | 9e4ce64 | 33,924 | 0 | 0 | +301.3 ps | +52.1 ps | +1,052.0 ps | +9.0 ps | pass | `make pnr PNR_UNITS=ofg_trg` |
| ofg_log | full | 42f2b00 | 6,517 | 0 | 0 | +538.3 ps | +13.9 ps | +807.9 ps | +10.4 ps | pass | `make pnr PNR_UNITS=ofg_log` |
| ofg_mdl | full | | | | | | | | | not laid out | `make pnr PNR_UNITS=ofg_mdl` |
| ofg_csr | full | 94ad3db | 38,651 | 0 | 0 | +573.1 ps | +22.1 ps | +869.8 ps | +19.5 ps | passed on 94ad3db, RTL changed since | `make pnr PNR_UNITS=ofg_csr` |

ofg_rx, ofg_ist, ofg_acc, ofg_trg and ofg_log pass `make pnr` on their
current RTL.
ofg_trg took 51 minutes on six cores with a peak of 11.6 GB, beside a CI run
and a gate-level build, with its data registers without reset. ofg_rx
took 19 minutes on six cores with a peak of 5.2 GB, after its frame-end and
check-order change. ofg_csr passed on commit 94ad3db (93 minutes on five
cores, 14.3 GB in detailed routing), and its RTL has changed since, because a
LOG_RD_INDEX write outside the ring is now refused and its data registers have
no reset, so it must be laid out again. ofg_log was laid out on two cores with
the earlier hold margin of 5 ps, and needed 124 hold buffers, all at inputs of
its two register-file macros, which need 50 ps of hold.

ofg_acc passes on its second attempt (six cores, 76 minutes, 13.9 GB). The
first attempt, with the earlier 5 ps hold margin, missed hold at the fast
corner by 7.0 ps from the input `cmp_acc_exit_leaf` to an address pin of a
fakeram7_128x64 macro, which needs 50 ps of hold, because the routed clock
wire to the macro added 98 ps and detailed routing took about 12 ps of the
margin. With the 20 ps margin the worst fast-corner hold after routing is
+15.8 ps. An earlier attempt on ofg_trg was
killed by signal 9 in detailed routing at about 11 GB beside other jobs.

The first attempt on ofg_ist (six cores) failed in detailed placement. The
flow's macro placer took 36 minutes for the 156 register files, could not
reach its target utilization and raised it to 0.80, and left gaps of 4 µm
between macro columns. Twelve cells in such a gap at the bottom edge, tie
cells of the macro pins and buffers, found no legal site. The second attempt,
with its own floorplan, passes. Clock-tree synthesis left setup at +185.8 ps
after 1,129 hold buffers, and global routing had no overflow with 1,324 mm of
wire. Detailed routing of the 416 µm square die peaked at 23.2 GB, above the
machine's 23 GB, and finished only with a 16 GB swap file on the machine. It
took 57 minutes on seven cores, with 22,167 violations after the first pass
and none at the end. The flow stages took 156 minutes in all, 53 of them
in global placement, whose routability loop ran 22 times without reaching its
target. A run at six cores without swap was stopped at 21.8 GB in the first
pass of detailed routing and the flow resumed from global routing.

The first attempt on ofg_fsb (seven cores) was stopped in global routing,
after 30 minutes of extra iterations to remove overflow, to end the run. After
clock-tree synthesis and repair it missed setup by 3.1 ps at the output
`fsb_trg_seq` and hold by 35.4 ps at read-address pins of the directory
register files, whose hold requirement the repair could not meet within its
20 ps margin.
The settings above answer the three misses of that attempt, and the second
attempt has not been run. 97% of the routing overflow lay over the register
files or within their 2 µm halos, where cell rows are cut, so the 3,808 tie
cells of the macro pins sat 28 µm from their pins on average. The setup miss
lies on the path from `ist_fsb_done_ctx` to `fsb_trg_seq`, whose 1,027 ps held
515 ps of logic and 334 ps at the ports, in port drive, port buffers and the
wires to pins on the far side of the logic. The hold miss came from
macro clocks that arrived up to 181 ps after the flops driving the read
addresses at the fast corner, and from a repair that ended after two passes.

`make synth` synthesizes ofg_top at full size (`SYNTH_TOP` selects a unit).
Instances that elaborate to the same netlist are mapped once, and shared
modules above 10,000 lines of elaborated netlist (the comparator lanes, group,
push and update logic) keep their hierarchy, as do the units under ofg_top.
The hierarchical netlist is timed whole by OpenSTA at the slow corner against
`syn/pnr/constraints.sdc`. The reset is buffered only in layout, so paths from
it are left to `make pnr` and its nets are given an ideal transition.

For every unit the report gives the worst setup slack of paths that start and
end inside it, the worst setup slack of paths that enter it through its data
inputs (such a path can end in another unit when the signal passes through
without a register), and the worst hold slack into it. Hold is reported only,
because layout repairs it. The run fails when a setup path misses, when an
array over 4,096 bits is not mapped to macros or a smaller one is not in
flops, when a port lacks a separate minimum or maximum delay in the SDC, or
when a section of the tool output is missing or cannot be read. A break that
`syn/synth_report.py` knows by a `synth::` id and that is listed in
`dv/known_issues.txt` is reported without failing the run. The 16 comparator
node-record arrays of 64 × 92 bits are the only such case, because every word
is read in the same cycle.

The table gives the figures of `make synth` on commit b4472b2, whose RTL is
that of commit 9e4ce64. The run took 49 minutes with a peak of 12.7 GB while a
layout and test builds shared the machine. OpenSTA needs 12.7 GB of free
memory, and the kernel stopped it once in an earlier run when less was left
beside other jobs.

| Unit | Cells | Macros | Area µm² | Setup inside | Setup entering | Hold | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| ofg_acc | 22,058 | 32 fakeram7_128x64 | 13,694 | +220.8 ps | +349.9 ps | +78.0 ps | `make synth` |
| ofg_cmp | 2,484,694 | none | 309,536 | +768.9 ps | +1,360.8 ps | +68.4 ps | `make synth` |
| ofg_csr | 39,508 | none | 5,794 | +1,633.7 ps | +1,168.4 ps | +18.9 ps | `make synth` |
| ofg_fsb | 19,348 | 56 fakeregfile_128x64 | 17,817 | +789.4 ps | +349.9 ps | +67.2 ps | `make synth` |
| ofg_ist | 60,532 | 156 fakeregfile_128x64 | 50,174 | +863.9 ps | +1,137.3 ps | +67.2 ps | `make synth` |
| ofg_log | 6,495 | 2 fakeregfile_128x64 | 1,484 | +1,547.4 ps | +1,306.8 ps | +47.3 ps | `make synth` |
| ofg_mdl | 49,035 | none | 6,881 | +1,354.2 ps | +338.6 ps | +42.6 ps | `make synth` |
| ofg_msg | 114,825 | 24 fakeregfile_128x64 | 19,892 | +434.0 ps | +338.6 ps | +67.2 ps | `make synth` |
| ofg_rx | 7,584 | 8 fakeregfile_128x64 | 3,244 | +1,607.3 ps | +527.2 ps | +5.3 ps | `make synth` |
| ofg_trg | 33,787 | 2 fakeregfile_128x64 | 5,014 | +1,546.7 ps | +827.0 ps | +83.6 ps | `make synth` |
| ofg_top | 2,837,871 | 280 | 433,532 | | +338.6 ps | +5.3 ps | `make synth` |

The macros (32 fakeram7_128x64 and 248 fakeregfile_128x64) take 79,254 µm²
of the area. Every path meets, with no negative slack in total. The worst
path, at +220.8 ps, runs from a leaf memory of acc to its decision register,
and the worst path between units, at +338.6 ps, from the message type register
of msg through mdl and back to the landing-row registers of msg. The run on
commit fac425e, before the changes listed next, gave 2,822,921 cells, 433,530
µm² and +215.5 ps. Two runs before commit 26fe47d
missed. The first missed by 3,046 ps on the profile write bus, which the
loader decoded from its beat counter and fanned out unregistered to 90 inputs
in five units. The bus now runs from an output register in the loader to one
input register in each unit, with readies from flops. The second missed by
8.9 ps from the header decision in rx into msg, and the item word in rx is now
chosen without that decision.

Five units changed between commits fac425e and 9e4ce64: msg (a loop index of
its field walk, no rx item taken before ist has finished its reset walk, data
registers without reset and fewer memory reads), mdl (a loop index), trg and
csr (data registers without reset) and cmp (the oldest-context select and heap
layout written once, and a parallel exit select). The table
below gives `make synth SYNTH_TOP=<unit>` of trg and csr before and after
their change, and of cmp at its layout size (`OFG_PARAMS="GROUPS 1 LANES 4"`).
It synthesizes the unit alone and times it at the slow corner against the
unit port budgets of `syn/pnr/constraints.sdc`, so its entering figures are
not comparable with those of the full-design table. Hold is reported only, as
above. The 101 write-data pins of the ofg_trg register files are wired
straight from its inputs, whose minimum delay of 20 ps falls short of the 50
ps macro hold, so layout must repair them. Flops without reset are mapped to
DFFHQx4, which is only 4% smaller than DFFASRHQNx1, so trg and csr do not
shrink in synthesis. The gain is 1,488 fewer loads on the reset net.

| Unit | Commit | Cells | Area µm² | Setup inside | Setup entering | Hold | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| ofg_trg | fac425e | 32,946 | 4,955 | +1,503.6 ps | +859.4 ps | −12.9 ps | `make synth SYNTH_TOP=ofg_trg` |
| ofg_trg | 1a27008 | 33,717 | 5,005 | +1,545.1 ps | +901.3 ps | −13.1 ps | `make synth SYNTH_TOP=ofg_trg` |
| ofg_csr | fac425e | 39,110 | 5,657 | +1,621.3 ps | +833.8 ps | +5.3 ps | `make synth SYNTH_TOP=ofg_csr` |
| ofg_csr | 1a27008 | 39,046 | 5,707 | +1,579.4 ps | +814.2 ps | +5.3 ps | `make synth SYNTH_TOP=ofg_csr` |
| ofg_cmp, `GROUPS 1 LANES 4` | fac425e | 37,540 | | | +741.4 ps at the exit outputs | | `make synth SYNTH_TOP=ofg_cmp` |
| ofg_cmp, `GROUPS 1 LANES 4` | 1a27008 | 37,665 | | | +782.3 ps at the exit outputs | | `make synth SYNTH_TOP=ofg_cmp` |

`make gls` runs outside CI, beside `make pnr`. Each unit is synthesized by the
flow of `make synth` and simulated in Icarus 13 with the ASAP7 cell models of
the platform and the fakeram models in `rtl/common/macros`, so every flop and
memory starts at X. Reset is held from time zero for 16 cycles with the other
inputs idle, and the control outputs listed per unit in `dv/gls/run_gls.py`
(valids, readies, interrupts, AXI handshakes, event strobes and enables) must
be known in each of the 5,000 cycles after release. ofg_cmp is checked at two
groups of eight lanes (`OFG_PARAMS="GROUPS 2 LANES 8"`). No reduced ofg_top
runs test_smoke, because groups, lanes and slots are fixed by the image format
and the reference model, and the landing queue depth must be a power of two
above eight. test_smoke therefore runs on ofg_top with the other nine units as
netlists and ofg_cmp as RTL. It runs in Verilator, which compiles the ASAP7
sequential primitives, because Icarus cannot elaborate the comparator RTL (a
constant function call in a generate scope index). Verilator inlines the
350,000 cell instances in a time that grows with about the square of the cell
count, and a build with the ASAP7 cell models had not finished verilation
after 59 minutes at 9.2 GB. The smoke model is therefore built from each unit
netlist with its cells replaced by their Liberty functions and flattened by
Yosys, which keeps every flop with its clock edge and asynchronous clear or
preset (`--cell-models` builds it from the cell models instead). Before any
synthesis, `make gls` runs `dv/gls/check_cells.py`, which converts every cell
that synthesis may use (the five libraries less the dont_use cells, 121
cells) in the same way and compares it in Icarus with its ASAP7 Verilog
model. A combinational cell gets every input vector. A flop or latch gets a
walk of single-input changes that must apply every change from every state
it reaches, and while clear and preset are both asserted its output must
also match the clear_preset_var values of the Liberty. Yosys takes the
priority of clear and preset from those values. Both are L in DFFASRHQNx1,
the only such flop, so SETN wins and QN is low. A mismatch fails the target
before the first synthesis. Verilator is
two-state either way, so unknown values are checked only by the Icarus reset
runs. The last run used the RTL of commit 9e4ce64. The netlists of ofg_rx,
ofg_ist and ofg_fsb were taken from a run on commit 179d4d2, whose RTL of
those three units is the same, through `run_gls.py --reuse`, and the other
seven units were synthesized again. `check_cells.py` passed its 121 cells in
the run on 179d4d2. All ten reset checks passed, the smoke
build took 27 minutes with a peak of 5.4 GB beside a layout and a CI run, and
test_smoke passed in 24 seconds. The full-size ofg_cmp and ofg_top
netlists (2.5 and 2.8 million cells) have not been simulated.

## Known issues

Failing tests stay in the suite and are listed with their reasons in
`dv/known_issues.txt`. The main open points are these.

- ofg_cmp compares every record a landing covers in the cycle after the push,
  two ports of 128 comparators in each group, so that a lane only picks result
  bits. The unit is 2,466,808 cells (309,326 µm² in `make synth` on commit
  fac425e), most of the design's area. Its 16 node-record arrays stay in
  flops above the 4,096-bit macro threshold, because every word is read in the
  same cycle.
- Each comparator group updates the vectors of two contexts per cycle, the
  two oldest with records waiting in it. A lane with records of a third
  context waits until one of the two has none left in its group.
- The largest depth-6 throughput profile uses runs of three and four nodes per
  feature and group, because runs of one or two cannot fill 126 nodes with at
  most 32 driving features.
- Keys chosen to share one pair of buckets still fail after eight, because a
  move can only take a resident to the other bucket of the same pair. No set
  of 4,096 random keys refused a key in 10,000 sets of the reference model
  (`dv/unit/ist/map_capacity.py`, which no make target runs).
- A map edit, a move included, waits for cycles that message lookups leave
  free. Messages short enough to bring a key in every cycle hold an edit until
  the traffic leaves a free cycle (187 and 386 cycles in the move tests of
  ist.test_ist). Back-to-back 32-byte messages leave a move 8 to 17 cycles
  long, and ist.test_ist checks the specification's bound of 40 cycles at that
  pace. Both run in `make test`.
- The latency targets hold up to the line rate of 32-byte messages. Shorter
  messages back to back arrive faster than one in four cycles, queue, and
  exceed them. Ten 23-byte messages on 128 trees reached 27 cycles against 20,
  and 21-byte messages on 16 trees of depth 7 reached 126 cycles against 16
  with payload stalls. No test of `make test` measures these cases.
- A canary runs only while the receive side is idle, so under sustained
  traffic it makes no progress (interface specification, section Canary).
  Model commands queued behind it wait until traffic stops or an urgent
  rollback or forced commit stops the canary, which the canary-stop tests of
  `make test` check under traffic.
- Besides the unit testbenches of cmp, acc and ist, a small trigger unit suite
  covers the output stage rule on its own.
- `make test` runs every top-level test with Verilator seed 61220. The
  simulator starts the reset synchronizer at random values, and a start with
  the synchronized reset released and no edge to apply it leaves the units
  with random state until the first clock edge, which silicon cannot reach.
  The checkers therefore check only after the first reset
  (`sim::reset_without_edge`). test_smoke and test_reset pass with seeds
  4242, 20261220 and 61220, and test_smoke with seeds 1, 2, 5, 77, 123 and
  999.
