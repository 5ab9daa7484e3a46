=================================
offing-gbdt Verification Plan
=================================

1. Testbench
============

offing-gbdt is tested in simulation with cocotb on Verilator. The
top-level testbench drives ``ofg_top`` through its own ports only: XGMII
frames from cocotbext-eth, the AXI4-Lite command port, an AXI4 memory model
that holds profile images, canary vectors and the decision log ring, and an
AXI4-Stream sink for the trigger records. Frames and profile images are built
by the transaction-level reference model (``dv/model``), which also gives
every expected value: features, exit leaves, scores, decisions, regulator
admission and epochs. A scoreboard compares every trigger, confirm and cancel
record with the model.

The receive, comparator, leaf and bound, instrument-state and trigger units
also have testbenches of their own for cases that the ports of ``ofg_top``
cannot reach in a short test. Every unit carries a bound checker with
concurrent assertions on its handshakes, queues and invariants, and assertions
are on in every simulation.

Every simulation builds the RAM wrappers with ``OFG_SYN_MACROS``, so the
memories are tiled from macros exactly as synthesis tiles them, and the macro
models of ``rtl/common/macros`` stand in for the platform's macros. After a
cycle without a read, and after a write cycle of a one-port macro, a model
drives X in four-state simulators and the inverse of its last read word on
Verilator, so a design that uses a stale word fails its tests. The ist
checker also asserts that every map and quantizer word used was read in the
cycle before at the pass's own address, which holds with any memory model.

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
   * - ``rx``, ``cmp``, ``acc``, ``ist``, ``trg``
     - One unit each
     - Item timing of the payload FIFO under framer stalls, frame ends,
       frame lengths and the order of the datagram checks, queue limits,
       bound arithmetic, key map capacity, the cycle of the map result,
       back-to-back trigger admission and triggers waiting behind a held
       confirm
   * - ``model``, ``sw``
     - Python
     - Reference model against onnxruntime, register header
   * - ``top.test_soak``
     - ``ofg_top``
     - Four seeded random tests that run every feature at once for 9 or 10
       rounds. Message types of 16 to 64 bytes arrive in line-rate bursts and
       sparse frames for several instruments and groups, under tready
       back-pressure, regulators from the sweep, halts (also while a confirm
       or cancel is held), map adds, moves, deletes and slot changes, loads,
       canaries, commits and rollbacks. Every trigger, confirm, cancel and log
       record, admission per round and the counters at the end are checked
       against the model. A command that decides which messages see it is
       rung where the model can place it: map edits on keys that no message
       in flight carries (a moving resident stays in the traffic), commits at
       a sequence ahead of every frame built, and rollbacks once every message
       sent has retired. Regulators are set only between rounds.

The ``test_spec_*`` modules of the top suite take their expected behaviour
from the Interface Specification. Each checks the rules of one part of it
(receive path, instrument state, evaluation, triggers, registers, counters,
interrupts and the log, commands and model banks) that the other tests do not
check, with the values the specification gives at their limits.

An audit module takes the rules of a range of sections of the Interface
Specification one by one and checks those that the other modules reach only
in part. The audit modules are listed in the table, with
``top.test_lane_order``, which checks the lane order of the Interface
Specification, section 6.2, at the ports. A rule of those sections that no
test reaches is listed as a known issue under ``audit::``, and none is listed
now.

.. list-table::
   :header-rows: 1

   * - Module
     - Sections
     - Rules checked
   * - ``top.test_spec_audit_input``
     - 2 to 6
     - An ``/E/`` taken as a frame byte of value 0xFE on key, type and length
       prefix bytes, a ``/S/`` in lane 0 or 4 that ends one frame and starts
       the next in the same word, and the decision of a message refused at
       its start before its last byte arrives
   * - ``top.test_lane_order``
     - 6.2
     - Fields that land in the cycle of their own message's derived beat, or
       of the derived beat of the message before, are compared ahead of the
       derived record in the lane they share, and a derived record in a lane
       without their records is not delayed. The first landing beat of the
       later message has no fixed cycle, so the cycle in which its fields land
       is read from its own buy on a tree that shares no lane with them.
   * - ``top.test_spec_audit_output``
     - 7 to 12
     - Byte strobes on RW registers and descriptor words, the DOORBELL push
       and the LOG_SIZE ring restart with ``wstrb`` 0, address bits 1:0 on
       reads, writes and the doorbell, the clear of the refused-doorbell flag
       through IRQ_STATUS and CREDIT only by a strobed byte, CANARY_CHECKED
       after a mismatch in the middle of a run, and load check 0x13 at the
       ends of the 24-bit range and with S equal to B
   * - ``top.test_spec_readings``
     - 2 to 10
     - Range checks of FEED and LOG_RD_INDEX on the merged value of a
       partial ``wstrb``, load codes 0x19 for leaf bits 63:48 and 0x15 for a
       feature id landed twice, no UNSUPPORTED status for any opcode, the
       decision cycle of refused messages, a buy taken ahead of its key
       lookup and of the abort of its cut frame, which is admitted and
       cancelled, and ``m_axi_rready`` during loads and canaries
   * - ``top.test_spec_audit_gaps``
     - 7, 9 and 11
     - A trigger of the next frame that leaves ahead of the last trigger of
       the current frame, with the current frame's confirm and cancel
       records held behind it until the next frame's status is known, and a
       BAD_OPCODE doorbell swept across the edge of a canary word, which
       enters at c + 4 behind the BAD_OPCODE word when both would enter
       together

Two modules check the requirements that the other modules reach only in
part. They are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Requirements checked
   * - ``top.test_requirements``
     - All 16 message types in one profile, a template of 32 entries with
       8-byte fields, a change of shape, thresholds, early flag and templates
       at a commit under traffic, all eight GROUP registers and a new
       UDP_PORT, all 64 group regulators with the global one and a change of
       group, and ``tod_ns`` with its upper bits set
   * - ``top.test_requirements_trace``
     - The host commands with the argument values of the requirements (a
       load of 98,304 bytes refused with 0x11, a canary of 256 vectors, a
       commit at sequence 88412730, σ = 8 and ρ = 8/40 under a burst), the
       32 settings of the regulator sweep (every σ from 1 to 16 at both
       rates) on the global regulator, a key map with all 8,192 entries in
       use and a ninth key of one bucket pair refused, and trigger cycles and stall counters unchanged while log
       records are dropped for a full ring or a full record FIFO

``top.test_release_edges`` probes the frame, truncation, log error and
admission rules of the Interface Specification, sections 4.1, 7.2 and 8.3,
at more points than the other modules reach. Frames that end inside
the preamble and SFD or carry 0 to 24 bytes are sent from both start lanes,
each followed by a good datagram that must be received as if it came alone.
Complete frames with UDP payloads of 1,986 to 2,009 bytes and IP total
lengths up to 65,535 must never count under counter 44, and cut frames that
end in every lane across 2,048 and 4,096 bytes must count there once. A log
record is swept cycle by cycle around the re-enable after a write error and
around the last write response, for response latencies of 5 to 15 cycles,
and its outcome must change at one offset for every latency. Buys whose key
lies 0 to 103 bytes ahead of a price in the last four bytes, with the
derived features behind that price, must raise ``tvalid`` one cycle after
the later of the decision and the lookup return. Expected counters come from
the receive check of the reference model and expected cycles from the
specification. ``test_late_derived_offer_on_score`` misses the latency
target by one cycle and is listed in ``dv/known_issues.txt``.

The top-level build makes only the ports of ``ofg_top`` visible to the tests.

The cycle figures of the specification for field, constant and derived
feature landing, tree exits, trigger offer and admission, the outstanding
table, the STATUS read and a canary abandoned after a read error were written
from the RTL, and ``top.test_port_timing`` checks them at the ports. The
status word edges of an idle block, the cycle at which ``reg_set`` takes
effect and the decision cycle of a refused message were measured on the
design, and ``top.test_spec_gaps`` and ``top.test_spec_readings`` check them.
The admission decision cycle of a datagram was taken from the
Microarchitecture, section 2.1, and confirmed on the design, and the
``rx.test_rx::test_admission_room_*`` tests of section 13 check it. These
tests therefore check the design against its own figures.
Trigger latency and the admission cycle are measured as section 12 describes,
and the receive checks at the ends of their ranges as section 13 describes.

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

3. Key map
==========

The key map is checked against the reference model, which places, updates,
moves and removes keys exactly as the Interface Specification, section 5.1,
describes. Every status of ``inst_map`` and ``inst_unmap`` is compared with
the model's code and whole detail byte, and every message's map result and
derived values are compared with the model's lookup and slot state. Crowded
buckets are built by a sequence of ordinary map edits from the model, which
fills the other bucket of every resident and leaves free entries only where a
test asks for them.

The ports show where a key sits only through later edits. A bucket's free
entries are counted by probe keys that are inserted beside a full bucket
until one insert is not plain, and the entry a key takes decides which
resident a later move scans first. The tests use both to show which resident
moved and where it went.

A message that races a map edit is judged by replay. The model applies the
edit between two messages of the stream, and the test passes when one such
point explains every map result, derived value and record. With several
queued edits each takes effect at a point no earlier than the one before it.

The key map tests are listed in the table.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``ist.test_ist::test_map_4096_keys_seed0``, ``seed1``, ``seed8776``,
       ``seed6370``
     - 4,096 random keys into an empty map, seeds that need no move, one move
       and two moves
     - Every status and detail byte, then messages on 60 random keys, the
       moved keys and any refused key
   * - ``ist.test_ist::test_move_each_place``
     - A crowd that leaves room behind one of the eight residents, for every
       place in the resident order, and behind a later resident as well
     - The first resident with room moves, the new key takes its old entry,
       messages find every resident and the new key, probes count the room
       left behind every resident that had some, and the status latency with
       and without a move
   * - ``ist.test_ist::test_move_lowest_free_entry``
     - A move into a bucket with entries 0 and 2 free, a key that can move
       placed in the other free entry, then a move that scans that bucket
     - The later move takes the entry behind the moved resident, which a
       probe of the spare bucket shows
   * - ``ist.test_ist::test_move_no_room``
     - Nine keys of one bucket pair, and eight residents whose other buckets
       are full
     - MAP_FULL, and messages find the map and the slot state unchanged
   * - ``ist.test_ist::test_move_lookups_line_rate``
     - A key in every cycle, a free cycle after every three keys, or the pace
       of 32-byte messages, on the moving key, the new key and a neighbour
       while the move runs
     - The moving key is found with its own slot in every message, the new
       key from one point of the stream on, and the move within its bound at
       the pace of 32-byte messages
   * - ``ist.test_ist::test_move_slot_updates``
     - Price and size updates of the moving key's slot through a move, then a
       new key mapped onto that slot with ``reset_state``
     - Derived values from the updated state, the clear at one point of the
       stream
   * - ``ist.test_ist::test_edits_queued_behind_move``
     - A map into the bucket the move fills, an unmap of the moving key, a
       second map of the same buckets and a map of the moving key again,
       queued behind the move, with lookups of the moving key throughout
     - Every status against the model in queue order, every message, and the
       map afterwards
   * - ``ist.test_ist::test_edit_between_key_and_price``
     - A remap with ``reset_state`` between a message's key and its price ten
       cycles later, all six derived selects
     - That message from the state before the edit, the next one on the key
       from the cleared slot
   * - ``ist.test_ist::test_edit_around_key_with_late_price``
     - A reset edit of the key, and of a second key onto its slot, taken
       from one cycle before to three after the key of a message whose price
       comes ten cycles later
     - Every derived value and map result of that message and of the next
       one on the key, in map-lookup order
   * - ``top.test_ist_edits::test_reset_between_key_and_late_price``
     - ``inst_map`` with ``reset_state`` rung halfway between the key and the
       price of a 1,216-byte message
     - The records of that message and of the next one on the key, whose
       trees pin every derived value, fit the model only with the edit
       between the two
   * - ``top.test_ist_move::test_full_set_under_traffic``
     - 4,096 random keys with two moves mapped through the host port while
       datagrams run on keys already mapped, the moving residents among them
     - Every status and detail byte, every trigger, confirm and cancel, the
       counters, and messages on the moved keys afterwards
   * - ``top.test_ist_move::test_moving_key_at_line_rate``
     - Back-to-back datagrams on the moving key during a move, then on the
       moving key and the new key during a second move
     - Every decision, trigger and log record against the model, the second
       move by replay
   * - ``top.test_ist_move::test_edits_queued_behind_move``
     - The queued edits of the unit test rung back to back, with datagrams on
       every key the edits leave in place
     - Every status in queue order, every record, and a datagram on every key
       afterwards
   * - ``model``, ``test_instruments``
     - The move in the model alone
     - Resident order, lowest free entry, detail byte, slot state kept, and
       the crowd sequences

The capacity figure of the Interface Specification, section 5.1, is measured
in the model by ``make capacity``, which runs ``dv/unit/ist/map_capacity.py``.
The script inserts 10,000 sets of 4,096 random keys into an empty map and
counts refusals and moves per set. It checks no limit and is run outside
``make test`` and CI.

A map edit takes only cycles that message lookups leave free, and an
``inst_map`` also waits for every message that found its slot and still owes
a derived beat or an update (Interface Specification, section 5.1). In
``ist.test_ist::test_move_lookups_line_rate``, run by ``make test`` on commit
05b893b, messages short enough to bring a key in every cycle held the status
of a move for 187 and 386 cycles after the command, and at the pace of
32-byte messages the status came 13 cycles after the command in both rounds.

The bound of 40 cycles for a move at the pace of 32-byte messages is derived
in the Interface Specification, section 5.1, from the per-message map reads
and issue slots, for the steady state, and is not proved.
``ist.test_ist::test_move_lookups_line_rate`` requires the status of such a
move within 48 cycles of the command, which allows the edit's own read and up
to one message time before the move's first read.
``top.test_ist_move::test_moving_key_at_line_rate`` runs a move under
back-to-back datagrams and checks the map results and records, but not the
bound. ``top.test_move_bound`` rings moves into maximum-size datagrams of
32-byte messages and requires each status word, from the doorbell's
``s_axil_bvalid`` to the rise of ``irq``, within 48 cycles more than a plain
``inst_map`` takes on an idle map.

4. Canary stop
==============

The canary stop is checked against the command queue of the reference model.
The model takes the model commands in queue order, counts the urgent ones from
their doorbell, refused later or not, and stops a running canary when one is
rung. The number of vectors compared by the stop cycle is not a
transaction-level fact, so every test arranges it: traffic that never leaves
the receive side idle, or vector reads held by the memory model, give none,
and a stop timed against the last comparison gives all or all but one. Every
status word is compared with the model's code and detail byte, and the canary
registers and the bank's canary flag are compared after every canary. Every
test ends by reading the status FIFO empty, and checks that each credited
doorbell returned exactly one status word and that all 16 credits are free.

The cycle of a canary's last comparison is not seen at the ports. An unstopped
run gives the irq rise of its status word, and with the offset of the Interface
Specification, section 11.4, and the delay of a cause (up to four cycles) the
last comparison lies in a window of five cycles. A sweep of the stop over the
window and one cycle either side must show a single flip from STOPPED to the
kept result, and the flip is taken as the last comparison.

The canary stop tests are listed in the table.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top.test_canary_stop::test_rollback_stops_canary_under_traffic``
     - A load, a canary and a commit without force for the idle bank queued
       under back-to-back datagrams, then a rollback once the canary runs
     - STOPPED with no vector compared, NO_CANARY, NO_PREVIOUS within the stop
       bound, and every message on the active bank and epoch
   * - ``top.test_canary_stop::test_forced_commit_with_reads_in_flight``
     - Vector reads held for 400 cycles, a forced commit of the canary's bank
       while they are out, then the switch, a load into the drained bank and
       a canary on it
     - STOPPED with none compared, no vector read after the stop cycle, every
       beat taken before the status word, the load's first read after the
       last old beat and its CRC, the canary, and traffic on the reloaded bank
   * - ``top.test_canary_stop::test_commit_waits_behind_passing_canary``
     - A commit without force rung right behind a canary, with bursts of
       traffic during the run
     - The commit armed only after the pass and accepted at the switch
   * - ``top.test_canary_stop::test_stop_at_last_comparison``
     - Stops swept over the last comparison of a six-vector canary, then at
       c - 1, c and c + 1
     - One flip within the window, STOPPED with five compared at c - 1, OK at
       c and c + 1, CANARY_CHECKED and the flag
   * - ``top.test_canary_stop::test_refused_rollback_stops_canary``
     - A rollback with no previous bank during a canary held by traffic, then
       a rollback whose previous bank a load queued ahead of it overwrites
     - Both canaries STOPPED, both rollbacks NO_PREVIOUS, the load run to its
       end
   * - ``top.test_canary_stop::test_canary_behind_and_ahead_of_urgent``
     - A canary behind a load and a rollback the load makes refused, then
       under traffic a canary queued behind a running one and ahead of a
       forced commit of the active bank
     - The canary behind passes, the running and the waiting canary both end
       STOPPED with none compared, and a later canary passes
   * - ``top.test_canary_stop::test_stopped_reads_then_canary``
     - Held vector reads, a refused rollback, and a canary with other vectors
       rung right behind it
     - The new canary passes on its own data, and its first read comes after
       the last old beat
   * - ``top.test_canary_stop::test_stop_mid_vector_then_load``
     - A stop six cycles ahead of the last comparison, with a load of the
       canary's bank behind the refused rollback
     - STOPPED with five compared, then the load, a canary on the new image
       and traffic on it
   * - ``model``, ``test_canary_stop``
     - The command queue in the model alone
     - Urgent count, stop outcomes, detail byte, and one status per command
       over random queues

Each failed draft of the canary stop in the Interface Specification, section
11.5, has a test that runs its case. The queue that held an urgent command
behind a running canary is run by ``test_rollback_stops_canary_under_traffic``,
the rollback that did not stop the canary when refused by
``test_refused_rollback_stops_canary``, and the canary that ran with an urgent
command queued by ``test_canary_behind_and_ahead_of_urgent``. The status
written at the stop is run by ``test_stop_mid_vector_then_load``, the
comparisons counted after the stop by the stop at c - 1 of
``test_stop_at_last_comparison``, and the status written before the read
ended by ``test_stopped_reads_then_canary``. The canary stop has no cover
point of its own.

5. Coverage
===========

5.1 Metrics
-----------

Coverage is measured by Verilator with line and branch points
(``--coverage-line``) and with cover properties (``--coverage-user``). The
points that span several units are kept in ``dv/coverage/ofg_cover.sv``, which
is bound into ``ofg_top`` by coverage builds only, so no unit file changes and
no shipped build sees it. The points of one unit's own behaviour are kept in
its bound checker, so the unit testbench reaches them as well as the top
level. A build without ``--coverage-user`` ignores cover properties. Every
test writes its own data file, and the files of all suites are merged with
``verilator_coverage``. The hits of a point are summed over its instances and
suites. Line and branch figures are taken from the merged lcov tracefile over
``rtl/``, per unit folder. The bound checkers are left out.

Every unit must reach 90 % of its lines and 90 % of its branches, and every
cover point must be hit at least once. A unit or cover point that misses and
is listed in ``dv/known_issues.txt`` (as ``coverage::<unit>`` or
``coverage::<point>``) is reported as known and does not fail the run.

5.2 Exclusions
--------------

Exclusions are kept in ``dv/coverage/exclusions.tsv``, one per line with the
file, the text of the source line, the kind of point (the whole file, the line,
a function, or one named branch) and the reason. Code is excluded only when it
cannot be reached by construction. Code that the tests do not reach stays in
the figures. An exclusion that matches no coverage point fails the run, so one
that has gone stale after an edit is noticed.

5.3 Running
-----------

``make coverage`` builds every suite with coverage, runs it, and then merges
and checks the data. The instrumented simulator takes longer than the plain
one, so the coverage run is kept apart from ``make test``. It prints a PASS,
KNOWN or FAIL line for every unit and every cover point and ends with
``N passed, N failed``. A failing test is counted by ``make test`` and not
again here. The uncovered lines of every file are written to
``build/coverage/report/gaps.txt``.

On seven top-level tests run side by side on plain and coverage builds,
outside the make targets, the instrumentation raised simulator CPU time by
23 % to 73 % per test and by 35 % in all. The figure was added in commit
492def8, and the seven tests, the commit they ran on and the command were not
recorded.

6. Cover points
===============

6.1 Corner cases of the requirements
------------------------------------

The corner cases named by the requirements are covered by the points in the
table. The last column names the tests that hit each point in the run of
section 7.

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
     - A frame starts in the cycle of a canary vector's first landing
     - ``top.test_canary::test_canary_frame_start_sweep``
   * - ``c_canary_frame_announce``, ``c_canary_frame_alloc``
     - A frame starts in the cycle in which a canary announce or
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

A frame start in the canary points is a ``/S/`` in lane 0 or lane 4 as the
framer decodes it. A ``/S/`` inside a frame ends that frame and starts the
next one while ``rx_busy`` stays high, and it counts as a start as well.

6.2 Invariants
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

6.3 Queues and host ports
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

The four points hit only by the ``test_cover_*`` modules need stimulus of
their own: more buys in one frame than the table holds
(short messages, 80 to a frame), a halt doorbell staged one register write
ahead and swept over the frame end, a memory model that takes 16 read
addresses while it holds its read data, and a held log write channel.

6.4 Unit behaviours
-------------------

The points of one unit's own behaviour (section 5.1) cover the frame
ends and the datagram check order of the receive path, the wait of an
``inst_map`` behind messages on its slot, the trigger that waits behind a held
confirm or cancel and the log ring indices (Interface Specification, sections
4.1, 5.1, 7.2, 7.3, 7.5 and 8.3). The points are listed in the table, with the
hits of each test in parentheses.

.. list-table::
   :header-rows: 1

   * - Point
     - Condition
     - Hit by
   * - ``c_trg_trigger_behind_close``
     - A confirm or cancel completes its handshake while a trigger admitted
       behind it waits in ``wait_valid_q``
     - ``trg.test_trg::test_confirm_held`` (1),
       ``test_waiting_ahead_of_confirms`` (1),
       ``test_offers_behind_waiting_trigger`` (1),
       ``test_halt_at_held_handshake`` (1),
       ``top.test_regulators::test_trigger_behind_held_confirm`` (1)
   * - ``c_trg_halt_trigger_waiting``
     - Halt rises while a trigger waits behind a held confirm or cancel, which
       withdraws it (Interface Specification, section 7.5)
     - ``trg.test_trg::test_halt_with_waiting_trigger`` (3),
       ``test_halt_at_held_handshake`` (1),
       ``test_halt_waiting_trigger_resolved`` (1),
       ``test_resume_after_withdrawal`` (1),
       ``test_withdrawal_counted_once`` (3). At the top level the setup
       checks of ``top.test_halt::test_halt_withdraws_waiting_trigger``,
       ``test_halt_in_cycle_of_held_handshake``,
       ``test_resume_after_withdrawn_trigger`` and of four tests of
       ``top.test_spec_halt`` require a waiting trigger at the halt, and
       their hit counts were not taken
   * - ``c_rx_end_other_control``
     - A frame ends at a control character that is not ``/T/``, not ``/E/``
       and not a ``/S/`` in lane 0 or 4 (for example ``/I/``)
     - ``rx.test_rx::test_control_character_ends_frame`` (2),
       ``test_error_without_terminate`` (1)
   * - ``c_rx_start_inside_frame``
     - A ``/S/`` in lane 0 or 4 ends a frame and starts the next one
     - ``rx.test_rx::test_control_character_ends_frame`` (3)
   * - ``c_rx_vlan_and_ipv4_bad``
     - A datagram is decided while it fails the VLAN check and an IPv4
       header check (fixed fields, total length or checksum)
     - ``rx.test_rx::test_vlan_before_header`` (2),
       ``top.test_spec_receive::test_datagram_with_two_faults`` (3)
   * - ``c_ist_map_held_slot_busy``
     - An ``inst_map`` that could enter the map lookup waits for a message
       that found its slot and still owes a beat or an update
       (``slot_busy``)
     - ``ist.test_ist::test_edit_around_key_with_late_price`` (54),
       ``test_edit_between_key_and_price`` (8)
   * - ``c_ist_map_held_key_pass``
     - The same wait for one cycle behind a key pass in the compare stage
       that leaves later work (``s1_more_q``), with no message owing on the
       slot
     - ``ist.test_ist::test_edit_around_key_with_late_price`` (4)
   * - ``c_csr_log_rd_index_refused``
     - A LOG_RD_INDEX write at or above LOG_SIZE is refused with SLVERR
     - ``top.test_spec_registers::test_log_read_index_range`` (5)
   * - ``c_csr_log_size_empties_ring``
     - A LOG_SIZE write is taken while LOG_RD_INDEX and LOG_WR_INDEX differ
     - ``top.test_spec_registers::test_log_read_index_range`` (1),
       ``test_log_size_over_unread_records`` (1)

These counts were taken with the checkers and tests of commit 2249627, which
added the points, and not by a whole ``make coverage`` run. The rx, ist and
trg suites were run whole on coverage builds, and on a coverage build of the
top level six tests were run: the four named in the table,
``top.test_canary::test_canary_frame_start_sweep`` and
``top.test_spec_registers::test_log_gap_after_disable_and_resize``. csr has no
unit testbench, so its points are reached only at the top level. In
``test_log_read_index_range`` the ring that LOG_SIZE empties holds no written
record, because only the host has moved LOG_RD_INDEX, so
``test_log_size_over_unread_records`` writes LOG_SIZE over four records that
were written and not yet freed.

7. Results
==========

The figures in the table were measured by ``make coverage`` in the
clean-clone CI run of commit 9a63a6e, over every suite (533 tests, of which
the twelve tests listed as known issues failed) on Verilator 5.052. Every
unit meets 90 % of lines and branches, and all 52 cover points were hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - acc
     - 100.0 % (145 of 145)
     - 100.0 % (177 of 177)
   * - cmp
     - 99.4 % (307 of 309)
     - 99.1 % (342 of 345)
   * - common
     - 100.0 % (20 of 20)
     - 100.0 % (19 of 19)
   * - csr
     - 100.0 % (301 of 301)
     - 100.0 % (135 of 135)
   * - fsb
     - 98.8 % (397 of 402)
     - 98.8 % (161 of 163)
   * - include
     - 100.0 % (6 of 6)
     - 100.0 % (6 of 6)
   * - ist
     - 99.7 % (614 of 616)
     - 99.6 % (762 of 765)
   * - log
     - 100.0 % (138 of 138)
     - 100.0 % (78 of 78)
   * - mdl
     - 99.9 % (744 of 745)
     - 99.7 % (304 of 305)
   * - msg
     - 99.2 % (827 of 834)
     - 97.9 % (371 of 379)
   * - rx
     - 100.0 % (378 of 378)
     - 99.8 % (470 of 471)
   * - trg
     - 100.0 % (129 of 129)
     - 100.0 % (163 of 163)

Verilator places line points on procedural blocks and branch points on
``if``, ``case`` and ``?:`` arms. Continuous assignments carry no point, and
neither toggle nor expression coverage was collected, so logic written as
``assign`` statements is measured only through the branch points of its
``?:`` operators and through the cover points. The largest remaining gaps are
these:

* msg: a message record made at the last word of a frame while the record
  slot is busy, and a record that fires while an end is still pending to ist,
  whose control and data registers each count as lines.
* cmp: a constant function of the resolve stage that runs only at
  elaboration, and a profile write offered twice in a row.

The coverage run took 58 minutes of the CI run, whose wall time of 64 minutes
included the layout of ofg_cmp on the same 8-core machine. Its compiler objects came from the cache of earlier runs on
that machine, which ``.ci/run`` keeps outside HOME.

8. Formal proofs
================

``make formal`` runs the SymbiYosys proofs in the table, two at a time with a
time-out of 300 s each, and prints a PASS or FAIL line for every proof and the
tally. The proofs start in the order of the table, longest first. Each
harness holds its block at a small size and leaves its inputs free within the
rules of its ports. The k-induction proofs run yosys-smtbmc with bitwuzla,
which closes the command proofs of ofg_csr where yices and boolector ran past
900 s, and ``trg_bucket`` runs it with yices.

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Proof
     - Harness
     - Method
   * - ``acc_early``
     - ofg_acc at two trees of depth 2, early decisions that agree with the
       full score
     - Unbounded, 1-induction
   * - ``fsb_mapped``
     - Mapped flag written at allocation in ofg_fsb, against mutant M37
     - Unbounded, equivalence by scorr and PDR
   * - ``csr_order``
     - Command order of ofg_csr, marks in the queued descriptors and the
       descriptor on offer
     - Unbounded, 1-induction
   * - ``acc_csa_full``
     - Carry-save tree of ofg_acc at its full 32 operands of 22 bits, each
       compressor, passed word and link between levels, and the operand
       bound and extensions of ofg_acc_bound
     - Combinational, level by level
   * - ``csr_owner``
     - Owner of the descriptor slot of each queued command of ofg_csr, and
       the busy slots
     - Unbounded, 1-induction
   * - ``csr_slot``
     - No two queued commands of ofg_csr share a descriptor slot
     - Unbounded, 1-induction
   * - ``csr_urgent``
     - Urgent count of ofg_csr
     - Unbounded, 1-induction
   * - ``csr_cmd``
     - Credits, dispatch and busy slot count of ofg_csr
     - Unbounded, 1-induction
   * - ``rx_fifo``
     - Payload FIFO of ofg_rx at depth 4 with its two-entry output stage,
       order of two marked items
     - Unbounded, PDR
   * - ``csr_stats``
     - Every statistics counter of ofg_csr against a reference that steps it
       by its event modulo 2\ :sup:`32`, and STATS reads
     - Unbounded, 2-induction
   * - ``trg_halt``
     - ofg_trg at full size with every input free, no trigger or confirm
       newly presented while halted, and a withdrawn trigger counted once as
       halted and owed no record
     - Unbounded, 1-induction
   * - ``fsb_ctx``
     - Context ring of ofg_fsb, allocation into free contexts in order,
       release of the oldest, and the bank and epoch each context holds until
       its release
     - Unbounded, PDR
   * - ``trg_bucket``
     - One regulator bucket with the output stage, at most σ + ρt triggers in
       any t cycles
     - Unbounded, 3-induction
   * - ``log_fifo``
     - Log record FIFO at depth 4, order of two marked records
     - Unbounded, PDR
   * - ``csr_fifo``
     - Command queue FIFO at depth 4, order of two marked records
     - Unbounded, PDR
   * - ``mdl_epoch``
     - ofg_mdl with stub loader, canary and reader, bank ownership and one
       epoch per message
     - Unbounded, PDR
   * - ``csr_cycle``
     - Cycle count of ofg_csr, CYCLE_LO then CYCLE_HI read as one 64-bit
       value
     - Unbounded, 1-induction
   * - ``mdl_wrap``
     - The ``mdl_epoch`` harness, epoch step of one modulo 2\ :sup:`16` at
       every switch and none otherwise
     - Unbounded, 1-induction
   * - ``acc_csa``
     - Carry-save tree of ofg_acc against a plain sum, 4 operands of 19 bits
     - Combinational, complete

The five command proofs of ofg_csr share one harness, and each of its
assertions is proved by exactly one of them. The table below gives the properties that each proof
takes as assumptions, every one of them proved by another job.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Proof
     - Properties taken as assumptions
   * - ``csr_cmd``
     - Those of ``csr_owner``, one cycle late
   * - ``csr_owner``
     - Those of ``csr_cmd``, one cycle late
   * - ``csr_slot``
     - Those of ``csr_cmd`` and ``csr_owner``
   * - ``csr_order``
     - Those of ``csr_cmd``, ``csr_owner`` and ``csr_slot``
   * - ``csr_urgent``
     - Those of ``csr_cmd``, ``csr_owner`` and ``csr_slot``, and the offer
       property of ``csr_order``

The properties of ``csr_cmd`` and ``csr_owner`` hold at reset, and the step
of each job rests only on states in which both sets held a cycle earlier, so
together they hold in every reachable state. Their job scripts move the
other side's assertions into delayed assumptions with ``chformal`` and check
the number on each side with ``select -assert-count``. The delay needs
``chformal -skip 1`` as well, because the early pass of sby otherwise moves a delayed assumption back into
its own cycle, and the two proofs would then pass for a property that does not
hold. ``csr_owner`` proves that each queued command's slot records that
command as its owner, and ``csr_slot`` derives the pairwise slot check from it
within the cycle. The marked commands of ``csr_order`` and ``csr_urgent`` only
narrow the inputs, so the properties proved for any doorbell tag hold for
them as well.

On an 8-core machine beside a layout run, ``make formal`` ran the nineteen
proofs of commit 4b97523 in 46 s two at a time. ``csr_order`` took 11 s,
``acc_early`` 10 s, ``fsb_mapped`` 9 s, the other command proofs of ofg_csr
6 s to 8 s, ``acc_csa_full`` 7 s, ``rx_fifo`` 5 s, ``csr_stats`` and
``trg_halt`` 4 s and each remaining proof 3 s or less. The command and slot
properties are split because as one job they took 154 s at a load of 8 to 10
on commit 378998e, in a run outside the make targets.

The wrap proofs ``csr_stats``, ``csr_cycle`` and ``mdl_wrap`` compare ofg_csr
and ofg_mdl with a reference that the harness keeps, and their properties are
given in the Microarchitecture, section 6. ``csr_stats`` reads the status
word and refusal events from the command block inside ofg_csr, because no
port carries them, and steps the log written counter by the records of the
write response (``log_csr_written``). ``mdl_wrap`` takes a switch to be a
message start at which ENGINE bit 3 falls, because no model command runs in a
cycle with a message start. The induction step starts from any state, so it
covers the wrap from 0xFFFFFFFF and 0xFFFF to 0 and the carry into CYCLE_HI,
which no simulation reaches.

The carry-save tree is proved at the full size of ofg_acc by
``acc_csa_full``, one 3:2 compressor at a time, because a direct comparison of
sum + carry with a plain sum of 32 operands did not finish (bitwuzla ran past
240 s, ABC ``&cec``, ``iprove`` and ``dprove`` past 150 s each). The harness
asserts that every compressor keeps the sum of its three words modulo
2\ :sup:`22`, and keeps it with no wrap at 24 bits whenever the three words
add to less than 2\ :sup:`22`. It also asserts that the words left over pass
unchanged, that each level reads the words of the level before it and the
first level reads the operands, and that sum and carry are the two words of
the last level. Elaboration fails unless every level is as wide as its
compressors and passed words. The compressors and passed words take each word
into and out of a level once, so every level keeps the sum of its words, and
by induction over the levels sum + carry equals the sum of the operands modulo
2\ :sup:`22`.

The same job instantiates ofg_acc_bound at 32 exits and asserts that every
operand of its two trees is below 2\ :sup:`16` and that sum and carry reach
its adders zero-extended to 26 bits. Elaboration fails unless those trees
have the 32 operands of 22 bits of the proved tree and 32 operands below
2\ :sup:`16` add to less than 2\ :sup:`22` (at most 2\ :sup:`21` − 32).
The words of every level are unsigned and add to the operand total, so no
compressor receives three words that reach 2\ :sup:`22` and each one is
exact. By the same induction, sum + carry equals the operand total with no
wrap, and so does their sum in ofg_acc_bound. ``acc_csa`` compares the tree
with a plain sum directly at 4 operands of 19 bits, modulo 2\ :sup:`19` and,
when the operands add to less than 2\ :sup:`19`, with no wrap at 21 bits.
That second check is what allows ``acc_early`` to replace the tree by a plain
adder, because its operands are also 16-bit distances padded with zeros.

Mutant M31 is proved equivalent by the one eqy file of the project
(``dv/unit/acc/csa_levels.eqy``), which compares the carry-save tree with the
mutant and holds no flop. It is not run by ``make ci``. The sat strategy of
the installed eqy passes every partition that holds a flop without finding a
model at all, because its ``-set-init-undef`` together with
``-set-def-formal`` leaves the problem unsatisfiable. On such a partition it
proves nothing. The equivalence proofs of the ist, loader and msg file splits
used Yosys ``equiv_make`` and ``equiv_induct``, and a separate eqy run of the
ist and loader splits used the sby strategy with ``abc pdr``.

9. Early decision bit
=====================

The scoreboard and the log check take from the reference model's
``early_bounds`` helper whether a decision must carry the early bit, may carry
it, or must not. The helper places every landing and tree exit of a message
in cycles with the rules of the Interface Specification (sections 4.3, 4.5,
5.3, 6.2 and 6.3). The bit must be set exactly when the trees that exit before
the cycle of the last exit already fix the decision, because the bounds are
tested once per cycle and a decision in the cycle of the last exit is a
decision on the score.

Cycles are counted from the start character of each frame, as the testbench
saw it. Data items are taken in their unstalled cycles, the constants land in
the first beat four cycles after the type byte's item, and fields land two
cycles after their item, never ahead of the constants or an earlier field
and at most eight entries per cycle. Derived features land three cycles after
the key, or after the price when a select needs it. Each lane compares one
record per cycle, the earliest landing first. Of the landings of one cycle,
the fields and constants take the first cycles of the lane and the derived
features follow, whichever message is older. A tree exits four cycles after
the last record of its path, and each leaf memory of a group exits one tree
per cycle, of the oldest message first and then the lowest tree. Lanes and
leaf memories carry the records and exits of earlier messages. A frame that
starts 256 cycles or more after the end of the frame before meets an idle
evaluator.

Where the specification leaves a cycle open, the helper keeps a window of
cycles, and the bit may take either value when the windows let the last exit
fall on either side of the deciding one. The table lists the open cycles and
what the helper assumes for them.

.. list-table::
   :header-rows: 1

   * - Open cycle
     - Rule in the helper
     - Interface Specification
   * - Records of one kind (fields and constants, or derived features) that
       land in one cycle and share a lane
     - The order is not given, so each record may take any cycle of the run
       that these records take in the lane
     - Section 6.2
   * - Derived beat behind passes of earlier messages
     - From three cycles after the key or price up to three cycles after the
       end of the last earlier pass still running when the key lands. A pass
       ends three cycles after the message's derived beat or its last key,
       price or size field, whichever is later. Such a beat can go ahead of
       the fields and constants of a cycle only when that cycle is later than
       its earliest landing
     - Section 5.3
   * - Framer stalls, back-pressure on a template entry, and a first landing
       beat later than four cycles after the type byte's item
     - Not given when they occur, so the helper assumes none
     - Sections 4.3 and 4.5

``model.test_resolution`` checks the helper on decisive fields in one
data item and in two, on a decision held in a leaf memory until the last exit
of a later item, on a derived feature that exits after a field of the next
item, and on a field and a derived feature that land in one cycle, with and
without a shared lane. It also checks that two fields of one landing on
shared lanes leave the bit open.
``top.test_spec_eval::test_decisive_features_by_item`` checks decisive fields
in one item and in two, in frames started in lane 0 and in lane 4,
``top.test_port_timing`` checks the landing and exit cycles at the ports, and
``top.test_lane_order`` checks the order of landings of one cycle in a shared
lane (section 1).

10. Simulator start
===================

``make test`` runs every top-level test with one Verilator seed, 61220, and
every register, the ``rst_n`` input and both reset synchronizer stages start
at random values. At its first evaluation Verilator can see an edge of the
clock or of the synchronized reset that no signal made. The testbench writes
1 and then 0 to ``rst_n`` at time zero, so only the 0 takes effect and
``rst_n`` has no falling edge when it starts at 0. Verilator applies an
asynchronous reset only at an edge, so a seed can start in one of three
states that silicon cannot reach, because the synchronizer is held clear
while ``rst_n`` is low:

* The synchronized reset starts asserted with no edge (seed 20261220), and
  the unit outputs keep their random values until the first clock edge.
* The synchronized reset starts released with no edge to clear it before the
  first clock edge (seed 4242, which stopped at 2.56 ns on ``a_status_room``
  of ``ofg_mdl_chk`` because of the random status count).
* A clock edge comes at time zero before any reset (seeds 2 and 77, which
  stopped on the rx and ist checkers).

Every checker therefore waits for its first reset, a falling ``rst_n`` or a
clock edge with ``rst_n`` low, before it checks anything. The checkers of
csr, log, mdl, msg and rx and the handshake monitor of
``top.test_mdl_reset`` check outputs in reset from the second clock edge in
reset, because a reset that starts asserted reaches the flops only at the
first edge. The asynchronous reset itself is therefore checked only at the
nine closed ports of ``top.test_reset::test_reset_mid_traffic``, a quarter
cycle after ``rst_n`` falls in mid-traffic, and not on the internal
handshakes (``sim::reset_without_edge``).

The seeds other than that of ``make test`` are given by the
``--verilator-seed`` option of ``dv/run_tests.py``. The table gives the
modules and suites run with them on commits 1051e7f to 0077c5a, whose RTL and
checkers are those of commit 4bb2b9f, and every test passed.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Modules and suites
     - Seeds
   * - ``top.test_smoke``, ``top.test_reset``, ``top.test_mdl_reset``,
       ``top.test_rx_reset``
     - 2, 77, 4242, 20261220, 61220
   * - ``top.test_smoke``
     - 1, 5, 123, 999
   * - The four ``test_mdl`` modules, the cmp, ist, rx and trg suites
     - 20261220

11. Requests that meet
======================

Every row of the Interface Specification, section 12, is driven by at least
one top-level test that makes the two requests meet and checks the stated
outcome at the ports, registers, counters or status words. The rows that the
earlier modules reached only in part, and the two decision rows, have a test
of their own in ``top.test_spec_meet``, which sweeps an offset where the exact
cycle relation needs it and fails when the relation is never hit. The table
also holds the key lookup of a buy or sell against its message's abort, a
rule of the Interface Specification, section 7.2. It gives the tests per row,
with module names of the top suite.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requests
     - Tests
   * - Map edit and message on one key or slot
     - ``test_spec_keys::test_edit_meets_message_key``,
       ``test_spec_state::test_map_of_shared_slot_waits_for_late_price``,
       ``test_spec_state::test_unmap_between_key_and_late_price``,
       ``test_ist_edits::test_reset_between_key_and_late_price``
   * - Commit doorbell against the type byte of a message
     - ``test_spec_gaps::test_commit_next_meets_frame``
   * - Commit against messages in flight
     - ``test_mdl_commit::test_commit_targets``,
       ``test_mdl_load::test_load_refused_active_armed_draining``,
       ``test_swap_safety::test_swap_under_line_rate``
   * - Load against live traffic
     - ``test_spec_meet::test_load_meets_live_traffic``,
       ``test_mdl_load::test_load_under_line_rate``
   * - Halt against a frame end in one cycle
     - ``test_cover_triggers::test_halt_sweep_over_frame_end``, which shows
       the same-cycle meeting through the cover point
       ``c_halt_with_frame_end``
   * - Halt against a presented trigger
     - ``test_halt::test_halt_with_tready_low``, ``test_halt_random``
   * - Halt against a waiting trigger, and against the handshake of the
       record it waits behind
     - ``test_halt``, ``test_spec_halt``, ``test_halt_random``
   * - ``reg_set`` against a presented trigger
     - ``test_spec_meet::test_reg_set_meets_presented_trigger``,
       ``test_spec_trigger::test_token_floor_after_close_while_presented``,
       ``test_regulators::test_sigma_closed_while_presented``
   * - Doorbell against a full queue
     - ``test_spec_meet::test_doorbell_meets_full_queue``,
       ``test_commit::test_credit_exhaustion_then_halt``,
       ``test_spec_model::test_refused_urgent_doorbell``
   * - Doorbell against a STATUS read on a full queue
     - ``test_spec_gaps::test_doorbell_meets_status_read``
   * - Status word entering the FIFO against a read of STATUS or
       STATUS_CNT at the edge of the entry
     - ``test_spec_gaps::test_status_read_meets_word_entry``
   * - Status words of two units in one cycle
     - ``test_spec_gaps::test_status_words_of_two_units``
   * - Frame start against the end of the previous frame
     - ``test_spec_gaps::test_short_interframe_gap``
   * - ``/S/`` outside lanes 0 and 4 between frames
     - ``test_spec_gaps::test_start_in_other_lane``
   * - Write of DESC0 to DESC7 against a command already rung
     - ``test_spec_gaps::test_descriptor_after_doorbell``
   * - Commit against a later commit, rollback against an armed commit
     - ``test_mdl_commit::test_armed_commit_superseded``,
       ``test_spec_model::test_rollback_superseded``,
       ``test_rollback::test_rollback_while_commit_armed``
   * - Canary vector against a frame start
     - ``test_canary::test_canary_frame_start_sweep``,
       ``test_canary::test_canary_under_sustained_traffic``
   * - Canary against a commit
     - ``test_canary::test_canary_refused_while_armed``,
       ``test_canary_stop::test_commit_waits_behind_passing_canary``
   * - Urgent command against a running canary, a vector's last landing, an
       armed switch, or behind a load and a canary
     - ``test_canary_stop``, ``test_spec_keys::test_stop_in_each_canary_state``,
       ``test_rollback::test_rollback_while_commit_armed``
   * - Urgent command against a frame start
     - ``test_spec_meet::test_urgent_command_meets_frame_start``
   * - Refused rollback against a running canary
     - ``test_canary_stop::test_refused_rollback_stops_canary``
   * - Stopped canary's read responses against the next read command
     - ``test_canary_stop::test_stopped_reads_then_canary``,
       ``test_canary_stop::test_forced_commit_with_reads_in_flight``
   * - Map edit against a map edit, lookup against a move
     - ``test_ist_move::test_edits_queued_behind_move``,
       ``test_ist_move::test_moving_key_at_line_rate``,
       ``test_spec_keys::test_move_under_line_rate``,
       ``test_spec_state::test_move_onto_slot_in_traffic``
   * - Canary against a load
     - ``test_spec_meet::test_canary_meets_load``,
       ``test_canary::test_canary_status_before_load``
   * - Canary vectors against live messages
     - ``test_spec_meet::test_canary_vectors_meet_live_messages``
   * - Decision of a message against its abort
     - ``test_spec_meet::test_decision_meets_abort``
   * - Key lookup of a buy against its message's abort, the lookup returning
       one cycle after the abort
     - ``test_abort_lookup::test_buy_lookup_after_abort``, which holds the
       lookup with an ``inst_map`` on the message's slot, swept over 24
       cycles, and fails when no lookup returns after the abort
   * - Two decisions fixed in one cycle
     - ``test_spec_meet::test_two_decisions_in_one_cycle``
   * - Log writes against image or canary reads
     - ``test_spec_meet::test_log_writes_meet_image_reads``,
       ``test_log::test_log_during_image_load``
   * - ``LOG_RD_INDEX`` write against a record's ring check, log write error
       against a ``LOG_CTRL`` write
     - ``test_spec_ops::test_log_read_index_meets_claim``,
       ``test_spec_ops::test_log_enable_and_cause_meet_error_response``,
       ``test_log_error_window::test_record_after_error_response``
   * - ``LOG_SIZE`` write against the end of ``LOG_STATUS.busy``
     - ``test_spec_gaps::test_log_size_meets_busy_end``
   * - Interrupt cause event against its clear
     - ``test_spec_status::test_cause_event_beats_clear``

``top.test_halt_random`` runs five seeded random schedules of frames, tready,
regulator settings and ``eng_halt`` and ``eng_resume`` doorbells, and replays
admission cycle by cycle against the port, so every trigger's presentation,
withdrawal and confirm or cancel and counters 16 to 23 and 33 are checked per
round. Each test prints its seed, and ``OFG_HALT_SEED`` runs another one.

``top.test_log_error_window::test_record_after_error_response`` answers a log
burst with SLVERR after a write-response latency of 5 to 15 cycles, and for
every latency lengthens a second message so that its record reaches the log
in each cycle from two cycles before the error response to ten cycles after
it. Every trial must leave counters 34, 35 and 36 unchanged, count every
failed burst under counter 37, clear ``LOG_CTRL.enable`` and keep
``LOG_WR_INDEX`` on the failed slot. After ``LOG_CTRL.enable`` is written
again, the next record must land on that slot with its gap bit set and be
counted once under counter 34. The log checker asserts the same rule on every
test (``a_error_stops_records``): in the cycle after an error response no
record is taken or counted as dropped, unless logging was re-enabled during a
recovery in the cycle of the response.

12. Latency
===========

12.1 Measurement
----------------

The testbench measures the latency of every trigger record whose message the
reference model can place. The model gives the body byte of the last feature
the decision needed, never earlier than the type byte. For a decision on the
score this is the latest byte among the features on the paths of all trees,
and for an early decision the latest among the features on the paths of the
trees that had exited when the bounds fixed it. A derived feature counts with
the last byte of the key, or of the price when a derived select of the
message needs the price. The key counts as needed in every case, because a
buy or sell is admitted only once its lookup has returned. The testbench
places that byte in the XGMII word that carries it, from the start cycle and
start lane of the frame, and the latency is the number of cycles from that
word to the cycle in which the trigger's ``tvalid`` rises. A latency test
fails when a trigger takes longer than 16 cycles on a shape of up to 32 trees
or longer than 20 cycles on 64 or 128 trees.

``top.test_latency`` measures random messages on every shape and the worst
legal case of each term of the latency budget (Microarchitecture, section
4.1): eight one-byte fields that complete in the message's last receive word,
six derived features behind a key that ends the message, four needed records
of one lane that land in one beat, every tree of a depth-4 group exiting in
one cycle, four features of about 512 nodes each in back-to-back words of two
messages, and a decision taken long before a late key, mapped and unmapped.

12.2 Features at the node limit
-------------------------------

``top.test_latency_limit`` loads profiles whose heavy features drive up to
512 nodes each and land in one beat, so that the terms of the budget add up.
Every profile places the key so that it ends in the data item of the type
byte in the first message of a datagram, which every isolated message is. A
test loads its profiles one after another with a reset between them, prints
the worst latency of every profile with the layout that gave it, and fails
when any trigger misses the target of its shape. The tests are listed in the
table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Profiles and messages
   * - ``test_latency_derived_on_key_depth6``
     - 32 trees of depth 6, tree i testing only derived feature i mod 4
       (selects 0, 1, 2 and 5, 504 nodes each) on a key at body bytes 1 to 4,
       which is the worked case of the Microarchitecture, section 4.1. 24
       messages of 10 to 60 bytes, each alone in its frame
   * - ``test_latency_derived_on_key_line_rate_depth6``
     - The same profile, six datagrams of 32- to 60-byte messages back to
       back
   * - ``test_latency_limit_isolated_depth4``, ``_depth5``, ``_depth6`` and
       ``_depth7``
     - Six random profiles per shape, each with 12 messages alone in their
       frames, every third from lane 4
   * - ``test_latency_limit_line_rate_depth4``, ``_depth5``, ``_depth6`` and
       ``_depth7``
     - Four random profiles per shape, each with six datagrams of 32- to
       60-byte messages back to back

A random profile puts a derived beat on the key and a beat of fields that end
in one data item. Its heavy features are three or four derived features,
three or four fields of that item, or two derived features and up to two
fields, with up to 512 nodes each. The remaining nodes are spread over the
other features, a constant among them, and the trees take the heavy features
in runs of whole groups or shuffled.

Only ``test_latency_limit_isolated_depth5`` passes. The other nine tests fail
because they miss the latency target of their shape, and each is listed in
``dv/known_issues.txt`` under its test name with the worst latency it
measured. The miss follows from terms of the budget that add to the base
pipeline (Microarchitecture, section 4.1), and the design has not been
changed for it.

12.3 Admission
--------------

A buy or sell taken after its key lookup has returned is offered in the cycle
in which it is taken, whatever its derived features still wait for, so its
``tvalid`` rises in the next cycle (Interface Specification, section 7.2).
``top.test_spec_admission`` checks this at the ports. The decision cycle of
every message comes from its log record and is placed on the port cycles by a
read of CYCLE_LO whose address handshake the test sees at the port. Every trigger of a decision taken 12 cycles or more
after the word with the key's last byte must raise ``tvalid`` in the next
cycle. The margin covers the key's landing about five cycles after that word
and the map stages behind it. The tests are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Stimulus
     - Checks
   * - ``test_late_price_decision_on_score``,
       ``test_late_price_decision_early``
     - 16 trees of depth 7 on four 2-byte fields behind the key, a select-3
       derived feature that no node tests, and the price in the last four
       bytes of a 150-byte message. 12 messages, each alone in its frame,
       decided on the score or early
     - ``tvalid`` of every trigger in the cycle after its decision, and
       every latency within 16 cycles
   * - ``test_ordinary_templates_early``
     - Two templates with derived selects 0 to 5, one with the price behind
       the key and one with the price last, 32 trees of depth 6 and early
       decisions. 16 datagrams of eight 120-byte messages at line rate
     - ``tvalid`` of every checked trigger in the cycle after its decision,
       with at least one decision taken before its derived beat could land
   * - ``test_standard_templates_line_rate``
     - The standard profile with early decisions, six datagrams of thirty
       32-byte messages at line rate, where the passes of earlier messages
       hold derived beats
     - ``tvalid`` of every checked trigger in the cycle after its decision

``ist.test_ist::test_map_result_at_lookup`` checks the cycle of the map
result at the ports of ofg_ist. The result must leave four clock edges after
ist takes the key for messages whose price comes up to 30 cycles later, on a
mapped key, a disabled slot and an unmapped key. A message without a key
field must get an unmapped, disabled result on slot 0 two clock edges after
its start, and a message cut before its key an unmapped result after its
end. Every ist
unit test also checks that the map result never comes after the derived beat
and that done never comes before the map result. The ist checker asserts one
map result per message, done no earlier than the map result, and the map
result in the cycle after the derive stage of the key pass, and the fsb
checker asserts one map result per context.

12.4 Messages shorter than 32 bytes
-----------------------------------

The evaluator takes one message in four cycles (Microarchitecture, section
4.2). Messages shorter than 32 bytes sent back to back arrive faster than
that and queue, so they exceed the latency target. ``top.test_latency``
measures only up to the line rate of 32-byte messages, and
``top.test_latency_short`` measures two short-message cases by the definition
of section 12.1. Both tests fail and are listed in ``dv/known_issues.txt``
under their test names. The table gives the worst latencies printed by
``make test`` (top.test_latency_short) on commit 3d78b39.
``dv/run_tests.py --only top --module test_latency_short``, the runner of
``make test``, printed the same on commit 034a953, whose RTL is that of
commit 9a63a6e.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Test
     - Profile and messages
     - Worst latency
   * - ``test_latency_short_burst_depth4``
     - 128 trees of depth 4. Six datagrams of ten 23-byte messages back to
       back, each sent from an idle line
     - 28 cycles against 20
   * - ``test_latency_short_stalls_depth7``
     - 16 trees of depth 7. Three maximum-size datagrams of 63 21-byte
       messages, which stalled the payload stream for 168 cycles (counter 15)
     - 86 cycles against 16

Each datagram of the second test is sent after the one before has drained.
Two such datagrams sent back to back filled the 64-entry trigger table, and
the scoreboard expects a trigger for every candidate message, so a
suppression for a full table fails the test.

12.5 Cases from the design review
---------------------------------

``top.test_review_cases`` measures three latency cases that the Design Review
Findings raised. ``test_derived_beat_behind_next_fields`` counts latency as
section 12.1 defines it, on messages whose derived beat waits for a price in
the last four template bytes while the next message lands four fields right
behind its key. The two stall tests send six maximum-size datagrams of 32-byte
messages twice, and the second time a burst of 7-byte messages of an unknown
type stalls the payload stream inside the third datagram. Every trigger behind
the stall in its datagram must move by the stall cycles of counter 15, and
each frame boundary after it must take at least five cycles off the delay
(Interface Specification, section 4.5). ``test_derived_beat_behind_next_fields``
fails and is listed in ``dv/known_issues.txt``. The two stall tests pass since
ofg_msg takes no item while its framer is two words behind, so counter 15
counts the framer's lag. The table gives the figures printed by ``make test``
(top.test_review_cases), on commit 3d78b39 for the first test and on commit
1601219 for the stall tests. ``dv/run_tests.py --only top --module
test_review_cases`` printed the same for all three on commit 034a953, whose
RTL is that of commit 9a63a6e.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Profile and messages
     - Measured
   * - ``test_derived_beat_behind_next_fields``
     - 32 trees of depth 6, six features of 336 nodes each. Eight datagrams
       of 24 messages of 32 to 39 bytes back to back, each sent after the one
       before has drained
     - Worst latency 17 cycles against 16
   * - ``test_stall_delay_short_stall``
     - 128 trees of depth 4 on landed fields and a constant. Twelve short
       messages, which hold the framer back
     - Counter 15 counts 8 stall cycles, and triggers moved 8 cycles in the
       stalled datagram and 2 in the next
   * - ``test_stall_delay_long_stall``
     - The same profile. Forty short messages, which hold the framer back
     - Counter 15 counts 15 stall cycles, and triggers moved 15 cycles in
       the stalled datagram and 9 and 2 in the next two

12.6 Framer lag by cause
------------------------

``top.test_stall_lag`` holds the message framer back by each cause that the
Interface Specification names and measures how far the later decisions and
triggers move. Six maximum-size datagrams of 32-byte messages at line rate
are sent twice. The second time the cause acts inside one datagram, after its
first 12 messages, and the first time the same bytes arrive without it. A
burst cause is replaced in the first run by one unknown-type message of the
same length. Each cause is run with the datagram started in lane 0 (the
second datagram) and in lane 4 (the third). Every cause except the held
trigger is run again with ``m_axis_tready`` low for 240 cycles from the start
of that datagram.

The causes are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Cause
   * - ``test_lag_record_rate``
     - 24 messages of one unknown-type byte, three bytes each on the wire,
       so a word holds more message starts than the framer makes records
   * - ``test_lag_contexts``
     - 16 messages of 13 bytes with a key, eight one-byte fields and eight
       constants, which hold the message contexts while they are evaluated
       and also raise counter 14
   * - ``test_lag_landing_beats``
     - 10 messages of 16 bytes with 24 constants, a key and seven one-byte
       fields, which need four landing beats each
   * - ``test_lag_map_edit``
     - Map edits during the datagram: a key of the traffic mapped again
       unchanged, and a fresh key mapped and removed
   * - ``test_lag_held_trigger``
     - ``m_axis_tready`` low for 240 cycles, so one trigger is held and later
       offers find the output busy

The expected shifts follow section 4.5 of the Interface Specification, with
counter 15 of the run as the only figure taken from the design. Counters 14
and 15 are sampled during the run to place their rises. Decision cycles are
read from the decision log and trigger cycles at the stream port. These rules
are checked:

* Messages ahead of the burst keep their cycles, except one whose last item
  is also the first item of the burst, which may move by up to the stall.
* Every stall cycle is counted inside the datagram with the cause.
* Messages behind the burst move by at least the stall cycles of counter 15
  once the sampled counter has stopped rising before their first item is
  taken. The messages in between may move by up to that figure.
* A message behind a burst that lands features may move further, by up to
  four cycles for each burst message, because the profile places at most
  four records of the driving features on one comparator lane and records
  wait in their lane (Interface Specification, section 6.2). A message whose
  landings meet a rise of counter 14 may move further by the rise of that
  counter in the run.
* In each later datagram every message moves by exactly the items still held
  at its start item. The testbench computes them from the unstalled cycles of
  section 4.5, with one item leaving in every cycle between the last data
  item and the next start item that carries no item.
* A map edit and a held trigger count no stall cycle and move no decision.
  A trigger may come later behind a map edit, because its lookup can wait.
* With ``m_axis_tready`` low, counter 15 and every decision cycle equal those
  of the run with ``tready`` high, and the triggers sent plus the suppressed
  offers equal the offers the model gives.

Every run must admit all six datagrams, and every log record must carry the
fields and full score of the reference model. The table gives the figures
printed by ``dv/run_tests.py --only top --module test_stall_lag``, the runner
of ``make test``, on commit 3eb96cd. Counter 15 and the shifts behind the
burst were the same at both start lanes and with ``tready`` low, and every
later datagram moved by exactly the computed lag.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 45

   * - Test
     - Counter 15
     - Counter 14
     - Decisions behind the burst
   * - ``test_lag_record_rate``
     - 23
     - 0
     - 23 cycles, then 17, 11 and 4 (lane 0) or 17, 10 and 4 (lane 4)
   * - ``test_lag_contexts``
     - 24
     - 20
     - 34 cycles falling to 28, then 18, 12 and 5 (lane 0) or 18, 11 and 5
       (lane 4)
   * - ``test_lag_landing_beats``
     - 15
     - 0
     - 19 cycles falling to 15, then 9 and 3 (lane 0) or 9 and 2 (lane 4)
   * - ``test_lag_map_edit``
     - 0
     - 0
     - None moved, six edits during the runs
   * - ``test_lag_held_trigger``
     - 0
     - 0
     - None moved, 49 and 50 offers suppressed as output busy

Behind the context and landing-beat bursts the decisions moved up to 10 and 4
cycles more than counter 15, and the excess fell by one cycle every four
messages. No counter shows these cycles, so the delay cannot be derived from
counters 14 and 15 alone. The gap is listed in ``dv/known_issues.txt`` as
``spec::stall_shift_lane_wait``.

13. Receive checks at their limits
==================================

The length and truncation checks of the receive path are tested at the ends
of their ranges (Interface Specification, section 4.1). The expected counter
steps and frame events of every frame come from the receive check of the
reference model.

The admission rule of the payload FIFO is tested at its exact room
(Interface Specification, section 4.5). ``msg_rx_ready`` is held low from
reset while two datagrams fill the FIFO, and a third datagram is then
offered. A reference in the testbench applies the rule to the unstalled cycles
of the items and to the cycles in which ``msg_rx_ready`` was driven high, and
the admission or drop is read from bits 7 and 6 of ``rx_csr_event``. One item taken in the
cycle before, in or after the decision cycle shows at the ports which cycle
the rule counts. Every item must also be presented and taken in the cycles
the reference gives.

The tests are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Stimulus
     - Checks
   * - ``top.test_rx_edges::test_short_frames_lane0``, ``_lane4``
     - Frames of a good preamble and SFD followed by 0 to 24 bytes, each
       alone, from lane 0 or lane 4
     - Counters 0, 1, 3 and 4 step once per frame and no other frame counter
       moves
   * - ``top.test_rx_edges::test_long_complete_frames``
     - Complete frames with a good FCS from 2,032 bytes to an IP total length
       of 65,535, among them the largest datagram the payload FIFO admits and
       one a byte longer, every eighth 32-byte message on a mapped key
     - The frame counters of every frame, counter 44 never moving, and every
       message of an admitted datagram retired (counter 24)
   * - ``top.test_rx_edges::test_cut_frames_large_total``
     - Frames with a good FCS over what was sent that end before IP total
       lengths of 1,200 to 65,535
     - Counter 44 once per frame, counter 3 where the length is out of range,
       and admission or drop on the UDP length
   * - ``rx.test_rx::test_long_frame_truncation``
     - Complete, cut and padded frames, untagged and tagged, up to the
       longest IP total length, among them frames that end 0 to 3 bytes after
       the IP total length
     - Every frame event, six cut frames, and the datagrams admitted or
       dropped
   * - ``rx.test_rx::test_frame_without_bytes``
     - Frames that end 0 to 9 bytes after the SFD from both start lanes, and
       a lane-4 frame ended in its SFD word by the ``/S/`` of the next frame
     - Every frame event, and an FCS result for every frame
       (``a_fcs_aligned`` of the rx checker)
   * - ``rx.test_rx::test_admission_room_exact``
     - 326 items held, then a datagram of 1,472 payload bytes (186 items)
     - Admitted, with 512 items in the FIFO
   * - ``rx.test_rx::test_admission_room_one_over``
     - 327 items held, then a datagram of 186 items
     - Dropped
   * - ``rx.test_rx::test_admission_room_one_over_short_item``
     - 326 items held, then a datagram of 1,473 payload bytes whose last data
       item holds one byte (187 items)
     - Dropped
   * - ``rx.test_rx::test_admission_room_take_before_decision``
     - 327 items, one of them taken in the cycle before the decision, then a
       datagram of 186 items
     - Admitted
   * - ``rx.test_rx::test_admission_room_take_in_decision_cycle``
     - 327 items, one of them taken in the decision cycle, then a datagram of
       186 items
     - Dropped, because the item taken in the decision cycle still counts
   * - ``rx.test_rx::test_admission_room_take_at_start_cycle``
     - 327 items, one of them taken in the cycle after the decision, which is
       the unstalled cycle of the start item, then a datagram of 186 items
     - Dropped

13.1 Late-input logic and register writes
-----------------------------------------

``top.test_rx_review`` drives the receive-side logic that forms sums and
compares ahead of the late inputs of ofg_msg and ofg_rx (Implementation
Notes, section 2.3), and the registers that act one edge after their write
(Interface Specification, section 8). Each register test queues its frame in
the cycle after ``s_axil_bvalid`` rises and requires the start character
within four cycles of that edge. Expected decisions, counters and filter
outcomes come from the reference model. The tests are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Stimulus
     - Checks
   * - ``test_held_message_at_datagram_end``
     - Type byte at body byte 15, so every message waits for it. The last
       message runs 0 to 16 bytes past the UDP payload or stops short of its
       type byte, with the payload ending in every lane
     - Counter 10 and every trigger against the model
   * - ``test_held_message_cut_by_frame_end``
     - The same layout, with the frame cut 0 to 23 body bytes into the last
       message, from both start lanes
     - Counters 10 and 44 and every trigger and cancel against the model
   * - ``test_udp_port_write_ahead_of_frame``
     - UDP_PORT changed eight times, each just ahead of a frame to the new or
       the old port
     - Counters 5 and 7 per frame
   * - ``test_filter_writes_ahead_of_frame``
     - GROUP_EN and the untagged bit of VLAN toggled just ahead of a frame
     - Counters 5 and 7 per frame
   * - ``test_feed_write_ahead_of_frame``
     - FEED changed to four header layouts, each just ahead of a frame
     - Sequences, decisions and counters against the model
   * - ``test_bank_switch_between_held_messages``
     - Six commits armed at a sequence inside a datagram, between banks whose
       templates place their list rows differently
     - The epoch of every message and the switch status words
   * - ``test_random_layouts_back_to_back``
     - 96 datagrams back to back for type offsets 0, 6, 11 and 15, with
       random header lengths, body lengths, overruns, short bodies and cuts
     - Counter 10 and every trigger and cancel against the model

14. Pipelined unit boundaries
=============================

``top.test_retime_edges`` holds the port behaviour at three places where
the logic of a unit is pipelined for timing: receive admission and the payload
FIFO bypass of ofg_rx toward ofg_msg, the regulator group select and the
trigger output register of ofg_trg, and the framing walk and byte counts of
ofg_msg. Every expected decision, record, log record and counter comes from
the reference model.

The trigger tests use a template of a type byte and a key under a profile
that buys at every score. Every node of the profile tests a delivered
feature, so each message holds the 512 comparator lanes for about four
cycles, and offers come three to five cycles apart. No test here offers
decisions in consecutive cycles. Where
the outcome depends on cycles, the trigger unit model of the reference model
is stepped through every cycle of the run. Each buy is offered in the decision
cycle of its log record (Interface Specification, section 7.2), because its
key lands ahead of the derived features that its decision waits for, and
``m_axis_tready`` is taken as sampled at the port. The triggers and their
handshake cycles must equal those of the model. Each datagram is drained
before the next, so no confirm shares the output stage with a trigger.

The receive tests compare the trigger latency of every message with that of
the same frame sent alone from the same start lane, which section 4.5 of the
Interface Specification fixes once no item is held. Behind a stall of N
cycles (counter 15), which bounds the items held, every frame boundary drains
at least five items, so every datagram from the ceil(N / 5)-th behind the
stalled one must match.

The tests are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Stimulus
     - Checks
   * - ``test_every_group_in_turn``
     - Seven-byte messages, one per group: groups 0 to 63 in one datagram,
       which fills the 64-entry outstanding-trigger table, groups 63 and 0
       alternating in a frame with a bad FCS, then groups 63 to 0
     - A trigger and a confirm or cancel for every message, counters 16 to
       23
   * - ``test_groups_with_tready_toggling``
     - The same datagrams with ``m_axis_tready`` low in runs of one to six
       cycles
     - Triggers and handshake cycles against the trigger unit model,
       counters 16 and 21
   * - ``test_one_token_next_to_none``
     - Groups filled to 0, 1 and 2 tokens in turn at ρ = 0, group 63 at one,
       then one buy per group in three rounds
     - A trigger exactly where the group holds a token, counters 16 and 19
   * - ``test_reg_set_between_triggers``
     - Twelve rounds of twelve buys on a group of six tokens at ρ = 0, with a
       staged ``reg_set`` to σ of 1, 2, 3 or 8 rung after one to three
       triggers and a delay of zero to three cycles
     - Handshakes up to the effect cycle of the Interface Specification,
       section 7.1, draw on the old bucket, and exactly min(σ, tokens left)
       leave after it
   * - ``test_global_meets_group``
     - Isolated buys with the global bucket at 5 tokens and groups at 3 and
       4, then bursts whose group rates add up to more than the global rate,
       with ``m_axis_tready`` toggling
     - Counters 16, 19 and 20 and every trigger against the buckets, the
       bursts against the trigger unit model, and the window bound of the
       Interface Specification, section 7.1
   * - ``test_bypass_idle_every_end_lane``
     - Frames sent alone from lanes 0 and 4, with ``/T/`` in every lane
     - Every trigger and log record, counters 6 and 15 unchanged
   * - ``test_framer_stalled_from_empty``
     - 16 seven-byte messages from an empty FIFO, then 24 short datagrams
       back to back
     - The latency rule above, no trigger earlier than alone, no datagram
       dropped
   * - ``test_back_to_back_minimum_frames``
     - 48 frames of 64 bytes back to back, then 48 frames of 64 to 71 bytes
     - Every trigger at the latency of the frame sent alone, counters 0, 7
       and 13 once per frame, counters 6 and 15 unchanged
   * - ``test_lengths_at_every_start_byte``
     - Messages of 1 to 40 bytes with the length prefix at every byte of a
       data item, behind fillers of 16 to 23 bytes, on templates of 14 bytes,
       from lanes 0 and 4 in turn
     - Every trigger and log record, ABORT below the template length
   * - ``test_datagram_boundaries``
     - Datagrams back to back for header lengths 8 to 15, the messages ending
       at every byte of a data item and followed by nothing, one prefix
       byte, a prefix whose body runs past the payload or a zero prefix, one
       key on both sides of every boundary
     - Every trigger and log record, counters 6 and 7

The table gives the seconds per test and the figures printed by
``dv/run_tests.py --only top --module test_retime_edges --jobs 2``, the runner
of ``make test``, on the RTL of commit 1e36425. Every test passed.

.. list-table::
   :header-rows: 1
   :widths: 35 12 53

   * - Test
     - Seconds
     - Figures
   * - ``test_every_group_in_turn``
     - 13.2
     - 176 triggers, 48 cancels
   * - ``test_groups_with_tready_toggling``
     - 16.1
     - 176 offers, 155 triggers, 21 output busy
   * - ``test_one_token_next_to_none``
     - 14.5
     - 128 offers, 64 triggers, 64 without a group token
   * - ``test_reg_set_between_triggers``
     - 19.4
     - 65 triggers, a handshake in the effect cycle in three rounds
   * - ``test_global_meets_group``
     - 14.3
     - 144 burst offers, 103 triggers, 28 without a group token, 1 without
       the global token, 12 output busy
   * - ``test_bypass_idle_every_end_lane``
     - 10.7
     - 16 frames, worst trigger latency 15 cycles
   * - ``test_framer_stalled_from_empty``
     - 9.8
     - Counter 15 at 32, so riders from the seventh on are checked. The six
       ahead of them had trigger latencies of 59, 50, 42, 33, 24 and 18
       cycles
   * - ``test_back_to_back_minimum_frames``
     - 7.8
     - 96 frames, the shortest start-to-start period 10 cycles
   * - ``test_lengths_at_every_start_byte``
     - 9.1
     - 600 messages in 10 datagrams, 104 refused, 285 triggers
   * - ``test_datagram_boundaries``
     - 8.0
     - 64 datagrams, 192 messages

15. Make targets
================

``make ci`` is the one test command of the project. ``.ci/run`` installs make,
gcc, g++ and ccache and then calls it. It runs lint, elab, test and mutants
side by side, installs the Python packages of ``dv/requirements.txt`` into
``build/venv`` meanwhile, and starts formal and coverage once lint and elab
have finished. The run ends with a line ``N passed, N failed``.

Every make target is given in the table with what it runs and what it needs.
The targets outside CI are release checks and long runs.

.. list-table::
   :header-rows: 1
   :widths: 14 8 44 34

   * - Target
     - CI
     - Runs
     - Needs
   * - ``make lint``
     - Yes
     - Verilator -Wall and slang on the macro and plain-array builds
     - Verilator, slang
   * - ``make elab``
     - Yes
     - Yosys elaboration of the whole design with its latch, loop and driver
       checks
     - Yosys with the slang front end
   * - ``make test``
     - Yes
     - Every unit and top-level cocotb suite on fixed seeds with the checkers
       bound
     - Verilator, the Python packages
   * - ``make formal``
     - Yes
     - The 19 SymbiYosys proof jobs of ``dv/formal`` (section 8)
     - SymbiYosys, Yosys with the slang front end, bitwuzla, Yices
   * - ``make coverage``
     - Yes
     - Every suite with line, branch and cover-property coverage, checked per
       unit and cover point (section 5)
     - As ``make test``
   * - ``make mutants``
     - Yes
     - The 30 rows of ``dv/mutants/mutants.tsv``, each against its test
     - As ``make test``
   * - ``make swap``
     - No
     - ``top.test_swap_safety`` with 1,000 commits, where ``make test`` runs 40
     - As ``make test``
   * - ``make capacity``
     - No
     - Key map refusals and moves of the reference model over 10,000 sets of
       4,096 random keys (section 3)
     - Python 3
   * - ``make model``
     - No
     - The four Murphi models of the bank protocol
     - rumur, which ``.ci/run`` does not install, and a C compiler
   * - ``make synth``
     - No
     - Full-size synthesis and slow-corner timing, with ``SYNTH_TOP`` for one
       unit and ``OFG_PARAMS`` for a reduced size
     - Yosys with the slang front end, OpenSTA, the ASAP7 platform of
       OpenROAD-flow-scripts under ``FLOW_HOME``, and for the full design
       12.2 GB and 31 minutes beside a layout (commit 034a953)
   * - ``make pnr``
     - No
     - The OpenROAD flow unit by unit, selected by ``PNR_UNITS``,
       ``OFG_PARAMS`` and ``NUM_CORES``
     - OpenROAD-flow-scripts, and per unit from 4.8 GB and 9 minutes
       (ofg_log, commit ee435db) to 23.1 GB with swap (ofg_fsb, commit
       34785f2) and 129 minutes (ofg_ist, commit 3d78b39), as the
       Implementation Notes, section 2.3, give them
   * - ``make gls``
     - No
     - Unit netlist reset checks and ``top.test_smoke`` at gate level
     - The ``make synth`` tools, Icarus 13 and Verilator, and 5.4 GB for the
       smoke build, 84 minutes in all beside a layout and a CI run (commit
       928b91a)
