=================================
offing-gbdt Verification Plan
=================================

1. Testbench
============

offing-gbdt is verified in simulation with cocotb on Verilator. The
top-level testbench drives ``ofg_top`` through its own ports only: XGMII
frames from cocotbext-eth, the AXI4-Lite command port, an AXI4 memory model
that holds profile images, canary vectors and the decision log ring, and an
AXI4-Stream sink for the trigger records. Frames and profile images are built
by the transaction-level reference model (``dv/model``), which also gives
every expected value: features, exit leaves, scores, decisions, regulator
admission and epochs. A scoreboard compares every trigger, confirm and cancel
record with the model.

The comparator, leaf and bound, instrument-state and trigger units also have
testbenches of their own for cases that the ports of ``ofg_top`` cannot reach
in a short test. Every unit carries a bound checker with concurrent
assertions on its handshakes, queues and invariants, and assertions are on in
every simulation.

The suites are given in the table. ``make test`` runs all of them.

.. list-table::
   :header-rows: 1

   * - Suite
     - Design under test
     - Content
   * - ``top``
     - ``ofg_top``
     - Directed and random tests of every requirement, with back-pressure,
       errors and reset under traffic, and the latency, throughput, exactness
       and swap-safety measurements
   * - ``cmp``, ``acc``, ``ist``, ``trg``
     - One unit each
     - Queue limits, bound arithmetic, key map capacity and back-to-back
       trigger admission
   * - ``model``, ``sw``
     - Python
     - Reference model against onnxruntime, register header

2. Invariants
=============

The invariants of the requirements are checked on every test that produces
the records involved. The table gives where each is checked.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checked by
   * - One decision per message
     - acc checker (one decision per allocation), fsb checker (one decision
       beat and one retire record per live context), scoreboard
   * - One confirm or cancel per trigger
     - trg checker (trigger order), scoreboard
   * - One epoch per message
     - mdl checker, scoreboard (epoch of every trigger from the model under
       its bank)
   * - Early decisions agree with the full score
     - acc checker, scoreboard (the deciding bound holds against the model's
       full score)
   * - At most σ + ρt triggers in any t cycles
     - Scoreboard window check on every regulator, trg checker

3. Coverage
===========

3.1 Metrics
-----------

Coverage is measured by Verilator with line and branch points
(``--coverage-line``) and with the cover properties of
``dv/coverage/ofg_cover.sv`` (``--coverage-user``). The cover file is bound
into ``ofg_top`` by coverage builds only, so no unit file changes and no
shipped build sees it. Every test writes its own data file, and the files of
all suites are merged with ``verilator_coverage``. Line and branch figures are
taken from the merged lcov tracefile over ``rtl/``, per unit folder. The bound
checkers are left out.

Every unit must reach 90 % of its lines and 90 % of its branches, and every
cover point must be hit at least once. A unit or cover point that misses and
is listed in ``dv/known_issues.txt`` (as ``coverage::<unit>`` or
``coverage::<point>``) is reported as known and does not fail the run.

3.2 Exclusions
--------------

Exclusions are kept in ``dv/coverage/exclusions.tsv``, one per line with the
file, the text of the source line, the kind of point (the whole file, the
line, or one named branch) and the reason. Code is excluded only when it
cannot be reached by construction. Code that the tests do not reach stays in
the figures. An exclusion that matches no coverage point fails the run, so
one that has gone stale after an edit is noticed.

3.3 Running
-----------

``make coverage`` builds every suite with coverage, runs it, and then merges
and checks the data. The instrumented simulator takes longer than the plain
one, so the coverage run is kept apart from ``make test``. It prints a PASS,
KNOWN or FAIL line for every unit and every cover point and ends with
``N passed, N failed``. A failing test is counted by ``make test`` and not
again here. The uncovered lines of every file are written to
``build/coverage/report/gaps.txt``.

The cost of the instrumentation was measured on seven top-level tests run
side by side on plain and coverage builds. Simulator CPU time rose by 23 % to
73 % per test and by 35 % in all.

4. Cover points
===============

4.1 Corner cases of the requirements
------------------------------------

The corner cases named by the requirements are covered by the points in the
table. The last column names the tests that hit each point in the run of
section 5.

.. list-table::
   :header-rows: 1

   * - Point
     - Condition
     - Hit by
   * - ``c_commit_gap``
     - A commit switches at a sequence past its target, so the target itself
       never arrived
     - ``top.test_commit::test_commit_at_sequence``,
       ``top.test_mdl_commit::test_commit_targets``
   * - ``c_commit_wrap``
     - A commit switches at a sequence numerically below its target, across
       the 32-bit wrap
     - ``top.test_mdl_commit::test_commit_targets``,
       ``top.test_swap_safety::test_swap_under_line_rate``
   * - ``c_canary_frame_first_landing``
     - A start character raises ``rx_busy`` in the cycle of a canary
       vector's first landing
     - ``top.test_canary::test_canary_frame_start_sweep``
   * - ``c_canary_frame_announce``, ``c_canary_frame_alloc``
     - ``rx_busy`` rises in the cycle in which a canary announce or
       allocation is accepted
     - ``top.test_canary::test_canary_frame_start_sweep``
   * - ``c_canary_abandoned``
     - A canary vector ends with ABORT
     - ``top.test_canary::test_canary_frame_start_sweep``
   * - ``c_bad_fcs_after_trigger``
     - A frame end with bad status resolves an open trigger of its frame,
       without halt
     - ``top.test_errors::test_bad_fcs_after_trigger`` and three more
   * - ``c_same_slot_across_datagrams``
     - Two consecutive messages map to the same slot and belong to
       different frames
     - ``top.test_ist_state`` and 54 more tests
   * - ``c_sigma_below_tokens``
     - ``reg_set`` gives a regulator a σ below its token count
     - ``top.test_regulators::test_sigma_lowered_below_tokens`` and three
       more
   * - ``c_sigma_lowered_while_presented``
     - The same, while a trigger waits for ``tready``
     - ``top.test_regulators::test_sigma_closed_while_presented``

4.2 Invariants
--------------

The cases that stress the invariants of section 2 are covered by the points
in the table.

.. list-table::
   :header-rows: 1

   * - Point
     - Condition
     - Hit by
   * - ``c_decision_in_abort_cycle``
     - acc decides a context in the cycle of its abort
     - ``top.test_canary::test_canary_frame_start_sweep``
   * - ``c_early_decision_then_abort``
     - A context decided early ends with ABORT
     - ``top.test_abort::test_early_buy_then_frame_cut``
   * - ``c_abort_before_decision``
     - An abort reaches acc before the context is decided
     - ``top.test_errors::test_cut_at_every_byte`` and 13 more
   * - ``c_decision_before_map_result``
     - A buy or sell is taken before the map result of its message
     - ``top.test_errors::test_cut_before_late_key`` and eight more
   * - ``c_decision_out_of_order``
     - A decision beat carries a sequence below that of the beat before it
     - ``top.test_errors::test_cut_at_every_byte`` and 17 more
   * - ``c_decision_beats_adjacent``
     - Buy or sell beats reach trg in two consecutive cycles
     - ``top.test_abort::test_back_to_back_triggers``
   * - ``c_contexts_full``
     - msg offers an allocation while all eight contexts are in use
     - ``top.test_rx_admission::test_admission_drops_whole_datagrams`` and
       five more
   * - ``c_landing_held``
     - msg offers an announce that fsb does not accept
     - ``top.test_msg_framing::test_short_messages_share_words`` and four
       more
   * - ``c_message_without_model``, ``c_message_unknown_type``
     - A message is allocated with NO_MODEL or UNKNOWN
     - ``top.test_log::test_log_messages_without_lookup``,
       ``top.test_errors::test_message_framing``
   * - ``c_ist_slot_hazard``
     - An ist pass waits a cycle for the slot that the pass ahead writes
     - ``top.test_ist_state::test_short_message_burst_forwarding``,
       ``top.test_ist_edits::test_edits_racing_messages``
   * - ``c_early_buy``, ``c_early_sell``, ``c_early_none``
     - An early decision of each kind
     - ``top.test_early_decision::test_early_every_shape``
   * - ``c_halt_trigger_held``
     - Halt rises while a trigger is presented with ``tready`` low
     - ``top.test_halt::test_halt_with_tready_low``
   * - ``c_halt_with_frame_end``
     - Halt rises in the cycle of a frame-end beat
     - ``top.test_cover_triggers::test_halt_sweep_over_frame_end``
   * - ``c_halt_open_triggers``
     - Halt rises with triggers waiting for their frame status
     - ``top.test_commit::test_credit_exhaustion_then_halt``,
       ``top.test_cover_triggers::test_halt_sweep_over_frame_end``
   * - ``c_frames_interleaved``
     - A frame end resolves triggers of its frame while triggers of another
       frame stay open
     - ``top.test_msg_framing::test_short_messages_share_words``,
       ``top.test_rx_admission::test_admission_drops_whole_datagrams``
   * - ``c_trigger_table_full``
     - A decision is refused because the 64-entry table is full
     - ``top.test_cover_triggers::test_table_full``
   * - ``c_switch_while_draining``
     - A switch takes place while the old bank still holds messages
     - ``top.test_mdl_commit::test_commit_targets`` and seven more
   * - ``c_switch_at_next``, ``c_rollback_switch``, ``c_commit_superseded``
     - A commit at the next message, a rollback switch, a superseded commit
     - ``top.test_rollback::test_rollback_while_commit_armed``,
       ``top.test_mdl_commit::test_armed_commit_superseded``
   * - ``c_no_group_token``, ``c_no_global_token``, ``c_output_busy``
     - A decision is refused for each of these reasons
     - ``top.test_regulators::test_global_and_group_tokens``,
       ``top.test_regulators::test_regulator_sweep_throttled``
   * - ``c_take_from_empty_bucket``
     - A trigger completes its handshake on a regulator holding no token
     - ``top.test_regulators::test_sigma_closed_while_presented``

4.3 Queues and host ports
-------------------------

The full and error conditions of the queues and host ports are covered by the
points in the table.

.. list-table::
   :header-rows: 1

   * - Point
     - Condition
     - Hit by
   * - ``c_datagram_not_admitted``
     - A datagram is dropped because the payload FIFO cannot hold it
     - ``top.test_rx_admission::test_admission_drops_whole_datagrams``
   * - ``c_command_refused``
     - A doorbell is refused for lack of credit
     - ``top.test_commit::test_credit_exhaustion_then_halt``
   * - ``c_reads_in_flight_16``
     - Sixteen AXI4 read bursts are in flight
     - ``top.test_cover_host::test_image_reads_held``
   * - ``c_log_ring_full``, ``c_log_write_error``
     - A log record is dropped for a full ring, a log write fails
     - ``top.test_log::test_log_ring_full``,
       ``top.test_log::test_log_write_error``
   * - ``c_log_fifo_full``
     - A log record is dropped for a full record FIFO
     - ``top.test_cover_host::test_log_fifo_full``

The four points hit only by the ``test_cover_*`` modules needed stimulus that
the earlier tests never gave: more buys in one frame than the table holds
(short messages, 80 to a frame), a halt doorbell staged one register write
ahead and swept over the frame end, a memory model that takes 16 read
addresses while it holds its read data, and a held log write channel.

5. Results
==========

The figures in the table were measured by the two steps of ``make coverage``,
run by hand with three tests at a time, over every suite (222 tests, all
passed) on Verilator 5.052. The ``test_cover_host`` and
``test_cover_triggers`` tests were written during that run and were run on
the same coverage build after it.
Every unit meets 90 % of lines and branches, and all 43 cover points were hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - acc
     - 100.0 % (140 of 140)
     - 100.0 % (171 of 171)
   * - cmp
     - 100.0 % (330 of 330)
     - 99.7 % (367 of 368)
   * - common
     - 100.0 % (20 of 20)
     - 100.0 % (22 of 22)
   * - csr
     - 95.8 % (277 of 289)
     - 98.3 % (117 of 119)
   * - fsb
     - 97.1 % (372 of 383)
     - 97.9 % (140 of 143)
   * - ist
     - 100.0 % (511 of 511)
     - 99.8 % (627 of 628)
   * - log
     - 100.0 % (132 of 132)
     - 98.7 % (77 of 78)
   * - mdl
     - 98.6 % (710 of 720)
     - 96.2 % (278 of 289)
   * - msg
     - 99.5 % (761 of 765)
     - 97.9 % (282 of 288)
   * - rx
     - 100.0 % (328 of 328)
     - 99.3 % (147 of 148)
   * - trg
     - 97.7 % (126 of 129)
     - 96.8 % (150 of 155)

Verilator places line points on procedural blocks and branch points on
``if``, ``case`` and ``?:`` arms. Continuous assignments carry no point, and
neither toggle nor expression coverage was collected. The largest remaining
gaps are these:

* csr: read-back of the descriptor window, the group addresses, IRQ_MASK and
  several feed and log registers, and responses held by ``bready`` or
  ``rready``.
* fsb: a decision of acc in the cycle in which its map result arrives.
* mdl: a canary vector read that ends with an error response, and a load
  source that is not 16-byte aligned.
* msg: a message record made at the last word of a frame while the record
  slot is busy.
* trg: the confirm prefetch with one entry queued.

The coverage run took 75 min on an 8-core machine shared with other work
(load 15 to 43), three tests at a time, including cold coverage builds of
the comparator suite (33 min) and of the top level (39 min).
