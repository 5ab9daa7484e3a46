# offing-gbdt

offing-gbdt is a cut-through gradient-boosted decision-tree signal engine for
one 25 Gb/s UDP market-data feed. It scores every message with a tree
ensemble while the message arrives and sends (σ, ρ)-regulated buy and sell
triggers on AXI4-Stream. It runs on one 390.625 MHz clock and targets ASAP7.

```
 XGMII 64b+8 ─► ofg_rx ─► ofg_msg ──features──► ofg_fsb ─rows─► ofg_cmp ─exits─► ofg_acc ─► ofg_trg ─► AXIS 128b
                 │ FIFO      │ key, price, size    ▲  64 lane-bank    512 lanes      16 leaf     regulators
                 │           ▼                     │  queues                         banks
 tod_ns ─────────┴─────► ofg_ist ──derived─────────┘
 AXI4-Lite ─► ofg_csr ─commands─► ofg_mdl ─profile writes (idle bank)─► msg, ist, fsb, cmp, acc
                                     └─ AXI4 reads (profile images)
```

## Features

- XGMII receive with start in lane 0 or 4, CRC-32, one 802.1Q tag, IPv4 and
  UDP checks, destination address and port filters, and whole-datagram
  admission into a 4 KB payload FIFO with a bypass.
- Length-prefixed feed messages across word and datagram boundaries, 16
  message types with templates of up to 32 entries, quantizers
  `sat16((x - offset) >>> shift)` and up to four landings per cycle.
- An 8,192-entry two-way key map edited live, 4,096 slots of instrument state
  with read-modify-write forwarding, and six derived features.
- Eight message contexts, 64 lane-bank queues and 512 comparator lanes over
  16 to 128 trees of depth 4 to 7, with trees resolved on the leftmost alive
  leaf.
- Signed 24-bit score with running bounds, buy, sell or none on the full
  score.
- 64 group regulators and a global regulator, trigger, confirm and cancel
  records, and a kill switch.
- Double-banked profiles with a checked loader (CRC-32 and every range
  check), commit at a sequence or at the next message, rollback and epochs.
- AXI4-Lite registers, a 16-credit command queue, status FIFO, feed
  configuration and statistics counters.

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
whose own tests pass, and ends with a line `N passed, N failed`. `.ci/run`
installs the Python packages of `dv/requirements.txt` into `build/venv` and
calls it. `make model` runs the Murphi models of the bank protocol,
`make synth` and `make pnr` run the implementation flow. None of these three
run in CI.

## Measured results

Figures are filled in from the runs named in each row.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency, up to 32 trees | 16 cycles | not yet measured | `make test` (top.test_latency) |
| Latency, 64 or 128 trees | 20 cycles | not yet measured | `make test` (top.test_latency) |
| Throughput, 32-byte messages | line rate, no drops | not yet measured | `make test` (top.test_throughput) |
| Scores against the model | bit-exact | not yet measured | `make test` (top.test_eval_scores) |

## Known issues

- Early decision, the canary, the decision log (`ofg_log`) and the
  interrupt causes beyond the status FIFO are not built.
