====================================
offing-gbdt Design Review Findings
====================================

1. Method
=========

The architecture was reviewed before design work from the requirements and
the plan alone, apart from the writing of the plan. Concrete cases were worked
through the plan, its budgets were recomputed, and only faults shown by a
failing case were reported. A second reading of the plan added the cases of
section 3.
Cases that tests and synthesis runs showed in the built block are kept in the
same form (sections 7 and 8). Each row names the test or run that covers it,
or says plainly that it is not yet covered.

2. Architecture review
======================

The findings of the architecture review are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A frame-end marker that travels with the features reaches the trigger
       unit before the decision of the frame's last message, so that trigger
       gets no confirm or cancel, or the next frame's status.
     - High
     - The frame status is its own event in the context order, and fsb sends
       it to trg after the decision beat of every message of the frame (see
       also 3.1).
     - ``top.test_errors::test_bad_fcs_after_trigger`` and
       ``top.test_review_findings::test_bad_fcs_after_last_message_trigger``,
       whose last-message triggers all leave before the frame end (pass)
   * - 2
     - Triggers and confirm records shared one FIFO. After a frame with 40
       triggers the next trigger waited behind 40 confirms, and queued
       triggers left back to back, breaking σ + ρt at the port.
     - High
     - One trigger in the output stage with strict priority, tokens taken at
       the stream handshake, a 64-entry outstanding-trigger table.
     - ``top.test_regulators::test_regulator_sweep`` and
       ``test_regulator_sweep_throttled``, and
       ``top.test_review_findings::test_latency_behind_many_confirms``, in
       which triggers decided behind 40 queued confirms leave within the
       16-cycle target (pass)
   * - 3
     - ``eng_halt`` while a trigger was presented with ``tready`` low could
       not withdraw it, and a confirm could follow a trigger that halt had
       discarded.
     - High
     - A trigger has left once ``tvalid`` is asserted. Halt lets the handshake
       complete and cancels it. Halt wins over a frame end in one cycle.
     - ``top.test_halt::test_halt_with_tready_low`` and
       ``top.test_review_findings::test_halt_meets_frame_end``, which moves
       the halt from eight cycles before to two cycles after the confirm
       (pass)
   * - 4
     - With 15 unread status words an accepted commit had no status slot at
       its switch, and ``eng_halt`` was refused because the queue was full.
     - High
     - A doorbell needs a credit counting queued, running and unread
       commands. ``eng_halt`` and ``eng_resume`` are never refused.
     - ``top.test_commit::test_credit_exhaustion_then_halt`` and
       ``top.test_review_findings::test_commit_switch_with_status_fifo_full``,
       in which the commit switches with 15 words unread (pass)
   * - 5
     - One feature landed per cycle. Eight one-byte fields in the last word,
       or six derived features behind a late key, missed the latency targets,
       and nine features per message halved the message rate.
     - High
     - Eight msg landings and one beat of every derived feature per cycle.
       The 64 lane banks of the first fix were replaced by packed node lists
       and group landing queues (row 3.4).
     - ``top.test_latency`` last-word, derived and back-to-back cases and
       ``top.test_throughput`` (pass)
   * - 6
     - A tree resolved only when all its nodes were evaluated, so a late
       feature off the decided path delayed every decision.
     - High
     - Resolution when every node whose left subtree holds the leftmost alive
       leaf has been evaluated, with an evaluated vector per group.
     - ``top.test_eval_resolution`` and ``acc.test_acc`` (pass)
   * - 7
     - Single-entry buckets without relocation failed about 245 of 4,096
       inserts.
     - High
     - Two ways of 1,024 buckets of four entries, insert into the emptier
       bucket, eight compares per lookup.
     - ``ist.test_ist::test_map_4096_keys_seed0``, ``_seed1``, ``_seed8776``
       and ``_seed6370`` (every key mapped, with none, one and two moves,
       each checked against the model), ``test_move_no_room`` and
       ``test_map_full_and_unmap`` (pass). At the ports,
       ``top.test_ist_move::test_full_set_under_traffic`` maps 4,096 random
       keys under traffic and ``top.test_spec_keys::test_full_buckets_and_move_order``
       expects MAP_FULL when both buckets and every resident's other bucket
       are full (pass). Row 19 adds the move.
   * - 8
     - Up to 32 exits per cycle made the bound update a 33-operand sum in one
       cycle, and exits of several contexts could meet.
     - Medium
     - Group deltas added in the leaf read cycle, then a two-cycle carry-save
       pipeline serving two contexts per cycle.
     - ``make synth SYNTH_TOP=ofg_acc`` at 2.56 ns (+418 ps on commit
       8f32c5b),
       ``top.test_eval_scores`` and ``top.test_latency::test_latency_depth4``
       to ``_depth7`` for all shapes (pass)
   * - 9
     - The message interval was given as 4.24 cycles. A 34-byte message takes
       4.25 cycles back to back and 4.58 on average over a 1,500-byte
       datagram.
     - Medium
     - Figures corrected. The evaluator still finishes a message every 4
       cycles.
     - ``top.test_throughput::test_line_rate_no_drops`` (passes, reports
       cycles per message)
   * - 10
     - After one stall at line rate the payload FIFO stayed non-empty for the
       rest of the datagram and added its full latency to every later
       feature.
     - Medium
     - The FIFO adds at most one cycle when it is not empty. As built it adds
       none, and the bound after a stall is given in the Interface
       Specification, section 4.5.
     - ``rx.test_rx::test_stall_one_cycle``, ``test_stall_five_cycles``,
       ``test_stall_twenty_cycles``, ``test_stall_326_cycles`` and
       ``test_unstalled_latency``, ``top.test_rx_stall::test_burst_short_stall``
       and ``test_burst_long_stall`` (pass), which check the latency from the
       drain bound on. ``top.test_review_cases::test_stall_delay_short_stall``
       and ``test_stall_delay_long_stall`` (pass) compare every trigger with
       the same datagrams sent without the stall. msg takes no item while its
       framer is two words behind (Microarchitecture, section 2.2), so a lag
       of the framer is counted by counter 15 like any other stall.

3. Second reading
=================

The cases of the second reading are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 3.1
     - A frame's last message completes before its FCS arrives (a long tail
       after the last field, or a zero prefix with a tail). Its trigger never
       gets a confirm or cancel and its table entry is never freed.
     - High
     - The frame status is an in-order event of its own, delivered after
       every message allocated before it has retired.
     - ``top.test_msg_long_tail::test_fcs_after_last_decision`` (passes)
   * - 3.2
     - An image that lacks one node record passes the checks. A message whose
       path needs that node never resolves, all contexts fill, and only reset
       recovers.
     - High
     - The loader refuses an image unless every node position of the shape is
       present exactly once in rows that the directory covers.
     - ``top.test_mdl_load::test_load_missing_node`` (passes)
   * - 3.3
     - With early decision, a message could trigger and then be aborted,
       giving it two decisions.
     - High
     - acc takes no decision for a context after the cycle of its abort, and
       the abort gives decision none only when acc has not decided. A
       decision taken before the abort stands, and the frame's bad status
       cancels its trigger.
     - ``acc.test_acc::test_abort`` and ``test_abort_edges``,
       ``top.test_abort::test_early_buy_then_frame_cut``,
       ``top.test_spec_meet::test_decision_meets_abort`` (pass), the
       one-decision assertion of the acc checker
   * - 3.4
     - Legal profiles exist that need more than four rows per lane bank or
       more than 16 landings per message, so line rate cannot be held for
       every legal profile.
     - Medium
     - The lane-bank rows were replaced, because a row holds one feature and
       a group whose nodes use more than about 16 features needs more rows
       than a message allows. Each group's nodes now form one packed list,
       record k in lane k mod 32 and slot k div 32, so every legal profile
       puts at most four records of a message in each lane. Landings enter
       one queue per group, compared at landing, and each lane takes its own
       records one per cycle.
     - ``cmp.test_cmp`` (passes), including a lane given four records in one
       beat and full queues. At the ports,
       ``top.test_throughput::test_line_rate_depth4_32_features``,
       ``test_line_rate_depth7_nine_node_runs``,
       ``test_line_rate_depth6_short_runs`` and ``test_line_rate_32_byte_fields``
       hold line rate with 32 driving features and templates of 32 entries
       (pass)
   * - 3.5
     - Lowering σ while a trigger waits for ``tready`` underflowed the token
       count and reopened the group.
     - High
     - The token count is floored at zero when a token is taken.
     - ``top.test_regulators::test_sigma_lowered_below_tokens`` and ``test_sigma_closed_while_presented`` (pass)
   * - 3.6
     - An armed commit whose target is never reached blocked every later
       model command.
     - High
     - A later ``mdl_commit`` replaces the armed one, which answers
       SUPERSEDED. ``mdl_load`` is refused while a commit is armed.
     - ``top.test_mdl_commit::test_armed_commit_superseded`` (passes)

4. Review of the evaluator change
=================================

The change to packed node lists, group landing queues, eight landings per
cycle and decisions taken when the trees resolve was reviewed apart from its
writing, from the requirements and the changed plan only. The
findings are listed in the table, numbered after those of section 2.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 11
     - A frame ends inside message m after m was decided buy early. The abort
       gave m a second decision, and m's remaining entries never landed, so
       its context never completed and the other contexts filled until every
       later datagram was dropped. An abandoned canary vector hung the same
       way.
     - High
     - The abort is an event in the context order. It counts the remaining
       entries and the derived beat as landed, lets the queue entries drain
       and gives decision none only when none was taken. A decision taken
       stands, its log record carries ABORT, and the bad frame cancels its
       trigger. An abandoned canary vector ends through the same event.
     - ``top.test_spec_meet::test_decision_meets_abort``, which cuts a
       message decided early before its late field lands,
       ``top.test_abort::test_early_buy_then_frame_cut`` and
       ``test_early_buy_cut_before_key``,
       ``top.test_canary::test_canary_frame_start_sweep``, the canary rules
       of ``make model``. In ``test_early_buy_then_frame_cut`` every entry of
       the decided message has landed before the cut.
   * - 12
     - The latency base was one cycle short, and its terms stack: four
       features of 512 nodes each in the last word of m and the first word of
       m+1 keep every lane busy for eight cycles, and a late derived beat of
       m adds the same kind of backlog.
     - High
     - The pipeline table ends at ``tvalid``, the bounds and the decision
       share the leaf read cycle, which brings the base to ten cycles, and
       every term's worst legal case is measured.
     - ``top.test_latency``: ``test_latency_back_to_back_depth4`` and
       ``_depth7``, ``test_latency_derived_*``,
       ``test_latency_lane_conflict_*``, ``test_latency_leaf_conflict_depth4``
       (pass). The derived tests send one message at a time.
       ``top.test_review_cases::test_derived_beat_behind_next_fields`` sends
       back to back messages whose derived beat waits for a price in the last
       bytes while the next message lands four fields right behind its key.
       On 32 trees of 336 nodes per feature it fails with 17 cycles against
       16, and is listed as a known issue.
   * - 13
     - A long message resolves from its first bytes and carries its key near
       its end. A decision taken before the map result has no slot, group
       regulator or enable, and an unmapped key would need a second
       decision.
     - Medium
     - A buy or sell waits in fsb for the map result and is offered from the
       cycle after the result arrives (row 30). Unmapped or disabled is a
       refusal reason. The key counts as needed for the latency figure.
     - ``top.test_latency::test_latency_late_key``,
       ``top.test_errors::test_cut_after_decision``
   * - 14
     - Two buy decisions in consecutive cycles with ``tready`` high: the
       second was suppressed as output busy because the stage was not yet
       empty.
     - Medium
     - The output stage counts as empty when its trigger completes its
       handshake in the same cycle.
     - ``trg.test_trg::test_back_to_back`` and
       ``top.test_abort::test_back_to_back_triggers``
   * - 15
     - The rule that every driving feature is delivered by every template,
       with templates of 32 entries, made a profile over all 64 features
       impossible to load, so the planned largest throughput profile could
       not run.
     - Medium
     - At most 32 features drive nodes, checked by the loader (code 0x1E).
       The largest throughput profiles use 32 driving features.
     - ``top.test_mdl_node_lists::test_load_node_list_errors``,
       ``top.test_throughput::test_line_rate_depth4_32_features``
   * - 16
     - The loader decoded the profile-write table and address from its beat
       counter in the cycle of the write, and the bus fanned out unregistered
       to about 90 inputs in msg, ist, fsb, cmp and acc. ``make synth`` of
       the whole design on commit 6431087 missed 2.56 ns by 3,046 ps on it.
     - High
     - The bus leaves an output register in the loader and enters one input
       register in each unit. Every ready comes from flops, a unit writes a
       beat only if it was ready when the beat was offered, and the load
       status waits until every write has landed.
     - ``make synth`` (worst +122.3 ps on commit 26fe47d),
       ``top.test_mdl_load``,
       ``top.test_mdl_node_lists``, the pw drivers of the cmp and ist unit
       suites that hold beats for up to three cycles
   * - 17
     - The ready of the model commands to csr combined ``rst_n`` and the
       message start from msg, so a path ran from msg through mdl into the
       command offer register of csr.
     - Medium
     - mdl takes a command into a one-entry register with a ready from flops
       and runs it in the first cycle without a message start.
     - ``make synth``, ``top.test_commit::test_commands_behind_busy_unit``,
       ``top.test_mdl_commit``

5. Review of the canary stop, the key-map move and comparison at landing
=========================================================================

Three behaviours were changed before release. An urgent ``mdl_rollback`` or
forced ``mdl_commit`` stops a running canary, ``inst_map`` moves one resident
entry when both buckets of a new key are full, and the documents state the
comparator organisation as built. The change was reviewed apart from its
writing, from the requirements and the changed plan only. The findings
are listed in the table, numbered after those of section 4. A further case
was raised and does not apply: a landing beat that would carry the last field
of one message and the first of the next, under two banks. A beat carries the
features of one context and bank, so a message boundary splits the beat, and
the measured line rate includes the split.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 18
     - The host queues a load, a canary and a commit without force for one
       bank under sustained traffic, then a rollback. The commit waits for
       the canary, which makes no progress while frames arrive, and the
       rollback waits behind the commit, so it never runs.
     - High
     - csr counts the urgent commands (rollback, forced commit) in its
       queue. While any is queued a running canary stops and no canary
       starts. The commands ahead run in order, so the commit is refused
       NO_CANARY, and the urgent command then runs.
     - ``top.test_canary_stop::test_rollback_stops_canary_under_traffic``,
       ``test_canary_behind_and_ahead_of_urgent``,
       ``test_commit_waits_behind_passing_canary``, Murphi models
       ``canary_queue`` and ``bank_messages`` (``make model``), proof
       ``csr_urgent`` of the urgent count
   * - 19
     - A queued ``inst_map K`` needs a move of resident R into bucket X while
       ``inst_map J`` enters the read-modify-write pipeline and takes X's
       last free entry. The move's write from its older read then overwrites
       J, or J's write removes R, and R is in no bucket. An ``inst_unmap R``
       racing the move brings R back.
     - High
     - A map edit runs to its end, both writes of a move included, before
       the next map edit reads the map. Lookups keep flowing and find R in
       its old entry, in both or in its new entry.
     - ``ist.test_ist::test_edits_queued_behind_move``,
       ``test_move_lookups_line_rate``, ``test_move_slot_updates``,
       ``top.test_ist_move::test_edits_queued_behind_move`` and
       ``test_moving_key_at_line_rate``, assertions of the ist checker
   * - 20
     - A rollback that will be refused, because a load overwrote its bank,
       stops the canary all the same, and a stop in the cycle the last
       vector passes could write OK and STOPPED for one command and overflow
       the status FIFO.
     - Medium
     - The stop applies to every queued urgent command, refused or not. A
       canary whose result was known by the stop cycle keeps it, and every
       canary writes exactly one status word.
     - ``top.test_canary_stop::test_refused_rollback_stops_canary``,
       ``test_stop_at_last_comparison`` (stops one cycle before, in and one
       cycle after the last comparison), status words counted against
       credits in every canary-stop test
   * - 21
     - A canary stopped with vector reads in flight leaves their responses
       on the read channel. The next load takes them as image words and
       fails its CRC, or the next canary takes them as its first vectors.
     - Medium
     - A stopped canary issues no further reads and discards its
       outstanding responses, and the next read command starts only after
       the last of them has returned.
     - ``top.test_canary_stop::test_forced_commit_with_reads_in_flight``,
       ``test_stopped_reads_then_canary``, ``test_stop_mid_vector_then_load``
       and ``top.test_review_cases::test_stopped_reads_then_load``, in which
       a load of the canary's bank is rung right behind the stop with a
       vector read still owed (pass)
   * - 22
     - The documents gave the evaluator as 512 comparator lanes on banked
       SRAM, while the unit compares every record a landing covers in the
       cycle after the landing, and holds the records in flops.
     - Low
     - The documents state the organisation as built: 128 comparators per
       group for each of the two landing ports (4,096), and 512 lanes that
       each apply one result per cycle. A value select in every lane over
       every queued value needs 1,040,384 two-input select cells of 16 bits
       against 458,752 for the built selects (Microarchitecture, section
       2.5). The node records stay in flops because every record is read in
       every cycle.
     - ``make synth`` on commit 26fe47d: ofg_cmp 2,463,218 cells and
       307,930 µm², setup met;
       the record arrays are listed as ``synth::cmp_record_arrays``

6. Review of the halt withdrawal
================================

A trigger admitted while a confirm or cancel is held by ``m_axis_tready``
waits in the waiting register. The change lets ``eng_halt`` withdraw it. The
waiting register clears in the halt's first cycle and never loads the output
stage, the allocation pointer steps back by one, and the withdrawal is counted
once under halted. The change was reviewed against the requirements and the
changed plan only, without the RTL. The findings are listed in the table,
numbered after those of section 5.

Several cases were worked through and hold as planned. When the held record
completes in the halt's first cycle, the table count drops by two in that
cycle, one entry for the record and one for the withdrawal. A full table with
the waiting trigger as its 64th entry, a ``reg_set`` in the halt's first cycle
and a frame status that has already resolved the waiting entry give no
record, take no token and leave counters 16 and 23 unchanged for the withdrawn
trigger. The architecture does not say how the set of entries cancelled at a
halt is bounded. A trigger admitted after ``eng_resume`` into the entry freed
by a withdrawal, while older cancels are still queued, must wait for the
status of its own frame, and the resume test must check that it does.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 23
     - A trigger waiting behind a held confirm is presented and cancelled
       after ``eng_halt``, so a trigger leaves after halt.
     - High
     - Halt withdraws the waiting trigger (Interface Specification, section
       7.5).
     - ``top.test_halt`` new cases for ``tready`` released 1, 2 and 40
       cycles after the halt and for a halt in the handshake cycle, the unit
       test of ofg_trg, and checker assertions on the waiting register and on
       trigger presentation while halted. ``top.test_halt`` (5 cases) and
       ``trg.test_trg`` (12 cases) pass in ``make test`` on commits 8822073 and
       2e2533b.
   * - 24
     - A confirm is held by ``tready`` with a trigger waiting, and ``tready``
       rises in the cycle of the ``eng_halt`` doorbell write. The confirm
       completes there, the waiting register loads the output stage, and the
       trigger is presented in the halt's first cycle and later cancelled.
       The Interface Specification withdraws every trigger that waits when
       the halt acts, which is the doorbell write. A decision admitted into
       the waiting register in the doorbell-write cycle is the reverse case.
       The architecture withdraws it, but it did not wait when the halt acted
       and no rule covers it. The rule that replaces a queued confirm by a
       cancel uses the same instant, so the model and the design disagree on
       counters 16, 17 and 23 in both cases.
     - Medium
     - The halt rules of the Interface Specification, section 7.5, now take
       every trigger by where it stands in the halt's first cycle, the first
       with ``s_axil_bvalid`` high. A trigger presented then has left and
       gets a cancel, and one waiting then is withdrawn, also when it was
       admitted in the cycle of the write. The Interface Specification,
       section 12, gives both handshake cycles.
     - ``top.test_spec_halt``, with ``tready`` rising in the doorbell-write
       cycle and an admission into the waiting register in that cycle.
   * - 25
     - A trigger is presented with ``tready`` low before the halt, and
       ``tready`` stays low until ten cycles after it. The trigger must stay
       presented, because a presented record is never withdrawn, yet the
       Interface Specification says that from the halt's second cycle no
       trigger record is presented. A decision admitted in the doorbell-write
       cycle and presented in the halt's first cycle does the same. A checker
       assertion written from that sentence fires in every such case, and a
       design built to it drops ``tvalid`` without a handshake.
     - Medium
     - The Interface Specification, section 7.5, now says that no trigger
       record is newly presented from the cycle after the halt's first cycle
       until ``eng_resume``.
     - ``top.test_halt::test_halt_with_tready_low`` (passes), which must keep
       passing with the assertion on trigger presentation while halted
   * - 26
     - The withdrawn trigger was admitted, so it is a trigger in the terms of
       the Interface Specification, section 7.2, while section 7.4 gives
       every trigger exactly one confirm or cancel. A scoreboard or checker
       that pairs records with admissions reports one trigger without its
       confirm or cancel after every withdrawal.
     - Low
     - The Interface Specification, section 7.4, now gives exactly one
       confirm or cancel to every trigger that has left, and none to a
       withdrawn trigger.
     - ``top.test_halt::test_halt_withdraws_waiting_trigger`` with the
       record-pairing check of the scoreboard
   * - 27
     - The halt's first cycle refuses a decision as halted, and decisions
       offered in each of the next five cycles are refused the same way. The
       withdrawal reaches counter 17 only in the cycle after the last of
       them, later than the four-cycle rule of the Interface Specification,
       section 8.1, allows when it is measured from the halt's first cycle.
       The specification gives no bound. It also does not say whether a cycle that refuses a decision
       for another reason, such as no group token right after
       ``eng_resume``, counts as a cycle that refuses none.
     - Low
     - The Interface Specification, section 7.5, counts the withdrawal in
       the first later cycle in which no decision is refused as halted, and
       the four-cycle bound of section 8.1 runs from that cycle. Refusals for
       other reasons do not hold it. Decisions are offered at most one per
       cycle, so the delay ends with the first gap in the halted refusals.
     - The formal job ``trg_halt``, which proves on ofg_trg with every input
       free that the halted event follows the rule, other refusals included,
       and ``top.test_spec_halt``, with decisions offered in consecutive
       cycles from the halt's first cycle on. A refusal for another reason
       can come only after ``eng_resume``, so at the ports it meets a pending
       withdrawal only when decisions are refused as halted in every cycle up
       to the resume, and no top-level test offers decisions that densely.

7. Specification cases from the interface tests
===============================================

Tests of the rows of section 12 of the Interface Specification found two
rules that the RTL does not follow cycle for cycle. In both the RTL does
what the block needs, and the specification was corrected. The findings are
listed in the table, numbered after those of section 6.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 28
     - The specification let an abort win over a decision in the decision's
       own cycle. The cycle of a decision is the cycle in which it is logged
       and offered, one cycle after the bound test, and acc drops a decision
       only when the abort comes by the cycle of its test or while it waits
       for the output. A frame cut one word later than the last cut that
       wins therefore aborts in the decision's cycle, and the message keeps
       its buy, its trigger and a cancel.
     - Low
     - No RTL change. The abort wins over every decision not yet taken,
       including one whose bounds are tested in the cycle of the abort or
       one that waits, and a decision taken in the cycle of the abort stands
       like one taken before it. Moving the tie to the abort would need fsb
       to withdraw a decision in the cycle it is offered to trg, on the path
       of the trigger latency target, and would only save a trigger that
       its frame's cancel already covers. The Interface Specification,
       sections 6.3, 8.3 and 12, states the cycle of the abort and the rule.
     - ``top.test_spec_meet::test_decision_meets_abort`` (passes)
   * - 29
     - The specification allowed two decisions in one cycle. acc has one
       output register for decisions, so when the bound tests of one cycle
       fix two decisions, the second waits a cycle and is also logged a
       cycle later, which broke the rule that a message is decided two
       cycles after its exit. A test that expected both in one cycle
       failed in every layout. In two of its layouts a field of the younger
       message landed in the cycle of the older message's derived beat and
       held the older message's records back in the lanes they share, an
       order the specification did not give.
     - Low
     - No RTL change. The Interface Specification, section 6.3, takes
       decisions one per cycle, the older message first when two are fixed
       together and none waits, and section 6.2 gives the lane order of two
       landings in one cycle and the limit of two messages exiting per
       cycle.
     - ``top.test_spec_meet::test_two_decisions_in_one_cycle`` (passes)

8. Latency, admission and port budgets of the built block
=========================================================

The admission and latency tests at the ports and the unit synthesis runs for
the port budgets showed three faults in the architecture as built. The
findings are listed in the table, numbered after those of section 7.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 30
     - ist sent the map result (slot, mapped, group, enable) only with done,
       after the message's derived beat had landed, and fsb admitted a buy or
       sell only on that result. In a template whose derived features follow
       a late price, a decision that needed neither the price nor a derived
       feature held its trigger until the price had arrived and the beat had
       landed, so the distance from the key to the price added to the latency
       of every trigger of such a message.
     - High
     - ist sends the map result from the derive stage of the key pass, four
       cycles after it takes the key, and fsb keeps it per context. A buy or
       sell taken before the result is offered from the cycle after it, and
       one taken later in its own cycle (Interface Specification, section
       7.2). Done carries only the derived count.
     - ``top.test_spec_admission`` (four tests, decision cycles from the log
       against ``tvalid`` at the ports),
       ``ist.test_ist::test_map_result_at_lookup``, the map-result assertions
       of the ist and fsb checkers
   * - 31
     - The latency budget added to the base pipeline only the last of the
       terms on a feature's path. The data item window, the first landing
       beat held four cycles after the type byte's item, the three cycles of
       a derived beat behind its source field, up to four records per lane
       and the leaf memories all add up. On 32 trees of depth 6, four derived
       features of 504 nodes each on a key that ends in the type byte's data
       item raise ``tvalid`` in cycle 18 against the 16-cycle target.
     - High
     - The budget lists every term and works this case through
       (Microarchitecture, section 4.1). No design change has been made, so
       the latency target is missed for profiles whose heavy features land
       in one beat at the node limit, both isolated and at line rate.
     - ``top.test_latency_limit``, whose nine failing tests are listed as
       known issues under their test names, while
       ``test_latency_limit_isolated_depth5`` passes
   * - 32
     - Every unit was synthesized and laid out with 768 ps of input delay and
       768 ps of output delay on every data port. A driver could take up to
       1,792 ps to its output while the receiver assumed the input at
       768 ps, so a path that used both shares met timing in both units and
       took more than a cycle in the block. A net that passes through a unit
       without a register was timed only inside that unit, and the chains
       such nets form across several units were never added up.
     - High
     - Every net between units has one budget, the time at which it reaches
       the receiver, which takes it as its input delay while the driver
       delivers it one 320 ps route earlier. The budgets come from unit
       synthesis timed alone by OpenSTA with a layout margin of 15 % and
       60 ps, and a pass-through net carries its input's budget plus the
       unit's delay and a route (Implementation Notes, section 1). ofg_acc
       sends ``acc_fsb_busy`` from a register, ofg_fsb registers the late
       bits of ``msg_fsb_ann_rx`` and ``msg_fsb_alloc_*`` before any logic,
       and the landing values go from their sources straight to ofg_cmp.
       Two nets, ``msg_fsb_alloc_epoch`` and ``msg_fsb_alloc_flags``, still
       reach ofg_fsb later than 2,080 ps and enter a register there.
     - ``syn/port_budgets.py`` on the unit netlists, which reports every net
       that reaches its receiver after 2,080 ps, and ``make pnr``, which
       times every unit layout against the generated budgets. The chains are
       listed as ``pnr::port_budget_chains``.
