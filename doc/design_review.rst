Design review
=============

The Bollard-SSF architecture was reviewed before any RTL was written, from
the requirements and the plan alone. Concrete cases were worked through the
plan step by step (operations that meet on the same state, full queues,
errors and resets in mid-operation), its budgets were recomputed, and only
faults that could be shown with a failing case were reported. The plan was
then fixed. A second review of the fixed plan added the cases S1 to S4.

Each row gives the failing case, its severity, the fix or the reason for
none, and the test or run that covers it. The tests are
described in the Bollard-SSF verification plan (section "Tests"), which also
says how you run them. A finding whose test does not exist yet says so.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R1
     - FLIP_CAP is 1 and three generators tie on one qubit. One commit ends
       the round, and the other two generators keep valid selector entries
       for the qubit just flipped. If the next round does not rescore them,
       the selector flips the qubit back and the syndrome weight rises. A
       zero-syndrome round, a deadline stop with engine results in flight
       and a load of a smaller code leave the same state.
     - Serious
     - Every stop clears the selector, the collector and its hash set, and
       drops the engine results in flight (SPEC-RND-7). A round starts only
       on a clean lane (SPEC-RND-4).
     - ``test_corners::test_r1_after_flip_cap`` (also with a zero round
       between), ``test_r1_after_deadline`` and ``test_r1_after_reload``.
       Each requires the isolated error that follows to end CONVERGED and
       match the model. ``bol_lane_chk.a_start_clean`` runs in all three.
   * - R2
     - A load is requested while one round decodes and another waits in its
       buffer. Clearing the tables at once pulls them from under a running
       commit, leaves the frame syndrome stale and decodes the waiting round
       on the new geometry.
     - Serious
     - A load is a request. The syndrome port takes no new frame, the rounds
       already accepted finish on the old code, and only then are the
       tables, frame and syndromes cleared (SPEC-CODE-5). The geometry
       registers are writable only in load mode.
     - ``test_corners::test_load_request_in_flight``
   * - R3
     - A table burst issued right after the load request lands before the
       row-by-row clear reaches its entries and is then zeroed. An all-zero
       entry passes every limit check, so the commit accepts a code with a
       dead generator.
     - Serious
     - ``s_axi_awready`` is low and CLEAR_BUSY is set while the clear runs,
       table words are taken only in load mode, and a commit is refused
       while any entry below the geometry was never written (SPEC-CODE-4).
     - ``test_ports::test_clear_then_first_burst``,
       ``test_commit_refusals``, ``test_table_port_errors``, and
       ``bol_table_loader_chk.aw_closed_clearing`` in every test
   * - R4
     - BP ends late and its seed has 30 or more qubits. The seed runs past
       the deadline, and without a room check a large seed overflows the
       output FIFO.
     - Serious
     - Each seeded qubit is atomic and checked against the deadline and the
       output room like a commit, the seeded count is in the status beat,
       and the model cuts the seed there (SPEC-BP-7).
     - ``test_bp::test_deadline_inside_seed`` with and without output
       stalls, and ``bol_bp_chk`` seed assertions in every BP test. The BP
       unit testbench also runs ``test_deadline_inside_seed``.
   * - R5
     - A real final readout has about 800 set bits on the 1,600-qubit code,
       so the walk alone uses most of a 1,000-cycle deadline and the
       residual is never decoded. Readouts that carry only the error never
       show this.
     - Serious
     - A readout runs under READOUT_LIMIT (reset value 8,000) instead of
       DEADLINE, counted from its last beat (SPEC-RO-3). The walk reads
       eight qubits per cycle whatever the data, so the decode starts 204
       cycles after the take on this code (SPEC-RO-2), and the latency and
       the gap after a readout are stated (SPEC-RO-7).
     - ``test_readout::test_case3_logical_outcomes`` (use case 3 with
       realistic readouts, a random stabilizer plus the errors, on the
       1,600-qubit code with BP, two shots in CI and 50 by ``make
       test-case3-full``), ``test_readout_limit_reached`` and the
       scoreboard's tail bound in every readout.
   * - R6
     - Eight BP iterations that do not converge, at 80 cycles each, leave
       about 135 cycles for SSF. Sixteen iterations pass the deadline, and
       dropping BP there corrects nothing.
     - Serious
     - BP takes ``L + 11`` cycles per iteration with four ports per
       processor and 128 banks, stops when the next iteration would eat
       into BP_RESERVE, and reports the iterations run (SPEC-BP-5).
     - ``make model-figures`` measures the convergence rate and the
       projected latency of use case 1 with BP. ``test_bp::test_reserve_cuts_bp``
       cuts BP short, and ``test_bp::test_case1_with_bp`` (``make
       test-bp-full``) runs use case 1 with BP at full size.
   * - R7
     - With 4-way buckets indexed by low generator bits, the 36 generators
       of one commit on the product code fill a bucket every time, and the
       12-cycle walk becomes a 192-cycle sweep. Even a uniform hash
       overflows in 1.5 to 20 percent of commits.
     - Serious
     - Two-choice hashing with two mixing hashes. An insert overflows only
       when both candidate buckets are full (SPEC-COL-1 to SPEC-COL-3).
     - ``test_usecases::test_case1_latency`` reports the count of epochs
       after a commit that fell back to a sweep.
       ``test_corners::test_hash_set_burst`` fills the set, and the
       collector testbench's ``test_sweep_fallback_exactly_once`` checks
       that each generator is dispatched exactly once.
   * - R8
     - Banking the adjacency table by generator index modulo 4 puts 18 to
       27 of a commit's 36 generators on one engine on the product code, so
       an epoch takes about 40 cycles and case 1 misses 800 cycles.
     - Serious
     - Eight adjacency banks selected by an XOR fold of the generator index,
       and a dispatcher that issues up to four generators per cycle from
       distinct banks.
     - ``bol_collector_chk`` and ``bol_code_tables_chk.distinct_banks`` in
       every test. ``test_usecases::test_case1_latency`` reports the
       histogram of epoch lengths and fails on the 800-cycle figure.
   * - R9
     - The 255-way compare tree cannot take four binary levels in one
       stage. A level takes about 0.7 ns, so four take 2.6 to 3.2 ns
       against the 1.876 ns clock.
     - Serious
     - Two binary levels per stage, or 4-ary nodes with parallel compares,
       keep the engine at five or six stages.
     - Synthesis of the scoring engine alone at 533 MHz (``make
       synth-units``), outside CI, and its layout at the layout build's
       size (``make pnr-unit``), which meets setup and hold at both corners.
   * - R10
     - The mean case 1 round without BP takes about 516 cycles, close to
       the 533-cycle period, so streamed rounds would queue and the
       800-cycle figure would measure the queue.
     - Serious
     - Case 1 sends each round after the previous status beat and measures
       decode latency. Streaming is the job of case 2.
     - ``test_usecases::test_case1_latency`` (paced rounds),
       ``test_usecases::test_case2_streaming`` (533-cycle period, no overrun
       and frame equal to the model)
   * - R11
     - Output packing was left free, so one commit of one qubit and a later
       commit of two could come out as two beats or as one, and the model
       could not predict the beats.
     - Moderate
     - Every beat belongs to one lane, each commit starts a new beat and
       lists its qubits in slot order, and the X status beat comes before
       the Z status beat (SPEC-OUT-1, SPEC-OUT-2). The BP seed packs its
       qubits densely in slot order (SPEC-BP-8).
     - The scoreboard compares every beat in every test.
       ``test_corners::test_stall_identical_beats`` runs the same rounds with
       and without output stalls.
   * - R12
     - The answer to a framing error had no place in the order of rounds
       and could land among the next round's beats.
     - Moderate
     - A malformed frame takes a buffer and its turn, and both lanes answer
       it with a FRAMING status beat (SPEC-RND-1).
     - ``test_corners::test_framing_error_under_stall``
   * - R13
     - The first epoch walked the checks that were unsatisfied at round
       start, missing those that the BP seed made unsatisfied.
     - Moderate
     - The first epoch walks the live syndrome after the seed (SPEC-BP-8).
     - ``test_bp::test_case4_bp_matches_model`` and
       ``test_bp::test_case1_with_bp`` against the model, whose SSF starts
       from the syndrome after the seed.
   * - S1
     - The qubits of the 1,600-qubit product code are numbered row by row.
       The four qubits of a check then fall in the banks of one processor
       port, so a BP iteration takes 96 beats instead of 48, against a
       budget of 60 cycles.
     - Serious
     - The host loads the placement of every qubit with the schedule, so
       the numbering does not fix the banks (SPEC-CODE-7, SPEC-CODE-8).
     - ``test_bp_schedule::test_hgp32`` compiles both lanes to 49 beats, and
       ``test_bp::test_iteration_length_hgp32`` (``make test-bp-full``)
       measures the iteration length on the RTL.
   * - S2
     - 128-bit logical masks cannot hold every logical operator of a code
       within the limits. The hypergraph product of a (3,5)-regular code of
       length 35 has 1,666 qubits and at least 196 logical qubits.
     - Serious
     - ``MAX_LOGICALS`` is a build parameter, 256 in the full build, and
       NUM_LOGICALS loads the operator count ``k``. Each lane returns
       ``ceil(k/64)`` parity beats (SPEC-RO-4, SPEC-RO-5).
     - ``test_readout::test_readout_of_196_operators`` reads out the
       1,666-qubit code with at least 196 operators per lane and requires
       four parity beats per lane, each equal to the model's, and the
       parities of a realistic readout equal to the operators on the
       residual. The readout unit test ``test_walk_and_parity`` runs 1, 63,
       64, 65 and 256 operators.
   * - S3
     - FRAME_CLEAR is written while one round decodes and another is
       buffered. Without a defined order the buffered round could decode on
       either frame, and a frame cleared without its frame syndrome breaks
       SPEC-INV-1.
     - Moderate
     - The clear is ordered after every round whose first beat was accepted
       before the write's first BVALID cycle. It is applied between rounds,
       to the frame and the frame syndrome of both lanes in one cycle, and
       FRAME_CLEAR_BUSY is set until then (SPEC-RND-8, and section
       "Clearing the frame" of the interface document).
     - ``test_corners::test_frame_clear_in_flight`` requires both rounds in
       flight to match the model on the old frame, FRAME_CLEAR_BUSY to read
       high right after the command while they run and low at the end, and
       the next frame to be answered ZERO on the cleared frame. The same
       test writes FRAME_CLEAR while a frame is half received and requires
       FRAME_CLEAR_BUSY high and IDLE low meanwhile, that frame decoded on
       the old frame, and the next one answered ZERO.
   * - S4
     - A load is requested while a frame is partly received. The load clear
       could then remove the code under that frame.
     - Moderate
     - A frame counts from its first accepted beat. The load clear waits
       until no frame is partly received, both round buffers are empty and
       both lanes are idle (SPEC-CODE-5).
     - ``test_corners::test_load_request_mid_frame`` requires LOAD_PENDING
       with CLEAR_BUSY, LOAD_MODE and IDLE low while half the frame is in,
       the frame answered with the old code, and a zero round answered ZERO
       on the new code. ``test_corners::test_load_request_in_flight``
       requires both accepted rounds answered with the old code before
       LOAD_MODE, and a frame offered after the request not accepted before
       LOAD_MODE.

Review of the remaining units
-----------------------------

A third review read the requirements and the plan for the hash collector,
the pipelined epoch, BP with a loaded placement and the readout decoder.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R14
     - The host places qubit 900 in an earlier slot than qubit 12. If the
       seed's beats were packed in qubit order while its toggles follow the
       slot scan, a deadline cut after one seeded qubit would flip a
       different qubit than the beats report.
     - Serious
     - Slot order is the order of the toggles, of the packing and of the
       cut, and the model maps slots through the loaded placement
       (SPEC-BP-7, SPEC-BP-8).
     - ``test_bp::test_deadline_inside_seed_non_monotonic`` with and
       without stalls, frames compared, and the unit test
       ``test_non_monotonic_placement``.
   * - R15
     - Two processors' ports read one bank in one beat, so one write-back
       is lost with no fault. A check whose last read falls after its first
       write-back works on a partial minimum.
     - Serious
     - The commit refuses a beat in which two ports name one bank and a
       check whose reads span more than three beats. The pending bit stays
       as a run-time check (SPEC-CODE-8, SPEC-BP-6).
     - ``test_bp::test_loader_refuses_bad_schedules``, the BP check unit
       tests ``test_schedule_rules`` and ``test_walk_order``, and
       ``test_bp::test_schedule_fault``, whose schedule passes the commit
       and still reads a pending posterior.
   * - R16
     - A qubit-to-check entry naming check 700 is accepted under a
       768-check geometry, then the geometry is rewritten to 192 checks and
       the commit succeeds. A toggle of frame syndrome bit 700 is then never
       cleared.
     - Serious
     - The geometry registers, BP_BEATS and NUM_LOGICALS among them, take
       writes only in load mode before the first table word of the load,
       and never while a commit is evaluated (SPEC-RO-5 for NUM_LOGICALS).
     - ``test_ports::test_register_access`` and the register unit test
       ``test_slverr``, which write the geometry after a table word and
       require SLVERR with the value unchanged. The register unit test
       ``test_num_logicals`` does the same for NUM_LOGICALS outside load
       mode, after a table word and during a commit, and
       ``test_readout::test_loader_logical_masks`` at the top level after a
       table word and outside load mode.
   * - R17
     - A BP_RESERVE or READOUT_LIMIT write during a round changes that
       round's BP or readout.
     - Moderate
     - Both are latched with the round at its first beat (SPEC-RND-3), and
       a readout decodes under its latched READOUT_LIMIT (SPEC-RO-3).
     - ``test_bp::test_reserve_written_mid_round`` writes BP_RESERVE during
       reception and during decoding.
       ``test_readout::test_readout_limit_written_in_reception`` writes
       READOUT_LIMIT between the first and last beat of readout frames and
       requires the latched value to decide, and the register unit test
       ``test_readout_limit_timing`` checks when the write reaches the
       parameters.
   * - R18
     - A readout walk of one set bit per cycle takes about 1,000 cycles on
       the 1,600-qubit code, so the rounds of the next shot overrun.
     - Serious
     - The walk reads eight qubits per cycle from eight banks of the
       qubit-to-check and logical-mask tables and starts the lanes
       ``ceil(n/8) + P_WALK`` cycles after the take (SPEC-RO-2). A round
       whose last beat comes ``READOUT_LIMIT + R + 6`` cycles after the
       readout's starts with its whole deadline (SPEC-RO-7).
     - ``test_readout::test_rounds_after_readout_gap`` sends twelve rounds at
       the 533-cycle period after a dense and after a realistic readout,
       the first ``READOUT_LIMIT + R + 1`` cycles after it, five cycles
       short of that gap, and requires no round held off, no deadline stop
       and no overrun. The readout unit tests require the walk length
       in every readout, and ``test_readout_matches_model`` requires it not
       to depend on the data.

Review of the two-stage hash-set probe
--------------------------------------

The hash-set probe was split into a read stage and a grant stage to meet
the clock. The change was reviewed from the requirements and the updated
plan alone, by working cases in which two probe vectors meet on one bucket
or one generator in consecutive cycles, the set fills, and a clear or an
abort lands with a vector in flight.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - P1
     - Two checks walked in consecutive cycles name one generator that is
       not yet in the set. The second probe reads its rows in the cycle in
       which the first one is granted, before the write lands, so it
       inserts and queues the generator a second time, and the generator
       is scored twice in one epoch.
     - Serious
     - The grant stage's writes are held for one cycle and forwarded to the
       vector behind them, which counts a forwarded generator as stored.
     - ``test_probe_same_generator_back_to_back`` in the collector
       testbench, and the bound assertion that no generator sits in the
       set twice.
   * - P2
     - A bucket holds three entries. A grant writes its fourth, and in the
       next cycle a probe whose rows were read before that write sees three
       entries and takes the same free way, overwriting an entry or making
       a fifth.
     - Serious
     - The forwarded writes are merged into the waiting vector's rows before
       the bucket choice and the free way are computed.
     - ``test_bucket_fills_back_to_back``, and the bound assertions that no
       bucket takes a write on a taken way and holds no more than four.
   * - P3
     - The set fills on a bucket written one cycle earlier. If the set-full
       decision and the sweep's lookups read rows without the forwarded
       write, the walk goes on past a full bucket, or the sweep does not
       find a generator that the walk has just queued and dispatches it
       again.
     - Serious
     - The set-full decision is taken in the grant stage on the merged rows,
       and the sweep starts in the cycle after the grant, when every write
       has landed or is forwarded.
     - ``test_set_fills_with_write_in_flight`` and
       ``test_sweep_fallback_exactly_once``.
   * - P4
     - An abort or epoch start clears the set while a vector waits in the
       grant stage. The stale vector is then granted into the new epoch's
       set without being queued, so its generators are never scored in that
       epoch.
     - Serious
     - A clear empties the grant stage and the forward registers in the same
       cycle as the set.
     - ``test_clear_with_probe_in_read_stage``.
   * - P5
     - A lane held back by an earlier lane of the same vector learns so one
       cycle late, after the walk has moved to the next group, and its
       generator is lost.
     - Serious
     - A held-back lane is replayed in place from the merged rows, and the
       walk moves on only when the set takes the whole vector.
     - ``test_hash_set_burst``, ``test_random_epochs`` and the four probe
       tests, whose epochs must dispatch exactly the model's generators.
   * - P6
     - The collector reports the epoch done while a vector is still in the
       grant stage. Its generators are queued after the selection has
       started and are scored in the wrong epoch.
     - Serious
     - ``done`` waits until the grant stage is empty.
     - Every collector test requires ``done`` after the last dispatch and
       the model's generators exactly.
   * - P7
     - The queue has one free slot and two vectors are in flight (one in
       the grant stage, one on its way into the queue), so a push finds the
       queue full and is lost.
     - Moderate
     - The grant stage pushes its vector into the queue, or straight into
       a free half of the dispatch window, in the cycle of the grant. The
       grant waits while the queue is full, judged by a room flag that is
       registered a cycle ahead from the queue count and the pushes and
       pops of that cycle.
     - ``test_random_epochs`` holds the dispatch in random ``adj_hold``
       bursts. How often the queue is full in those tests was not counted.

Review of the lane borders
--------------------------

Each lane is laid out as a hard block, so every signal between a lane and
the shared units was given a register on each side of the border. A review
of that plan found two loops that close across the border and cannot be
computed a cycle early.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R19
     - With the output FIFO's room sent flop to flop, a lane sees the room
       of two cycles ago. Its FIFO has two free entries, it commits six
       qubits (two beats) and reaches the flip cap, then pushes its status
       while its own beats are still in the border registers. The status
       goes into a full FIFO and is lost, ``tlast`` with it, and every
       later round is misframed. A BP seed at a beat a cycle overruns by
       more.
     - Serious
     - Each lane counts the free entries of its FIFO itself, taking one per
       beat it sends and getting one back through the border registers per
       beat that the FIFO releases, and the FIFO is deepened by the round
       trip to 36 beats (SPEC-OUT-4). Commits, seeded qubits, status beats
       and the idle flag use the count. ``bol_lane_border_chk`` asserts that
       the count stays within the FIFO and that no beat is pushed without a
       credit, and ``bol_fifo_chk`` that no FIFO is pushed while full.
     - ``test_border::test_credits_at_commit``,
       ``test_credits_release_offsets``, ``test_credits_inside_seed`` (the
       FIFO one and two entries from full at a commit, inside a seed and at
       a status), ``test_credits_stall_identical_beats``,
       ``test_usecases::test_case2_streaming``,
       ``test_corners::test_stall_identical_beats``.
   * - R20
     - The deadline crosses the border twice. The lane sees the round's
       last syndrome beat two cycles after the ingest accepts it, and its
       status reaches the FIFO two cycles after it stops, so a round run to
       the 1,000-cycle deadline presents its status at about cycle 1,004.
     - Serious
     - The shared units add ``BOL_BORDER_IN`` to the round's elapsed cycles
       before they send it, so the lane's counter starts ahead, and the
       guard ``G`` includes ``BOL_BORDER_OUT`` (SPEC-RND-5, SPEC-RND-9).
       The round's latency grows by the border's 4 cycles and no epoch
       grows.
     - ``test_border::test_deadline_cut_points``,
       ``test_deadline_inside_sweep``,
       ``test_deadline_inside_seed_at_ports`` and
       ``test_deadline_after_bp_small_reserve``, each measuring the status
       at the ports against the deadline.

Review of the two-layer window
------------------------------

Window decoding keeps two layers of check bits per lane and scores each
check over both (Window decoding in the specification). Its review worked
through ``W = 1`` (the single-shot bits), the first epoch's walk, the
rescore after a commit and the latency budget at ``p = q = 0.3%``, and found
them sound. It found the four moderate faults below. An earlier form of the
window, with layers of syndrome differences and measurement flips, was
withdrawn before any of it was built, so its findings are not listed.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R24
     - A new ``W`` takes effect at different rounds in the two lanes. The
       host writes ``W = 2`` during a final readout. The X lane ends its
       readout decode first and takes ``W = 1``, the write reaches the
       lanes later, and the Z lane ends after it and takes ``W = 2``, so
       the next shot runs single shot in X and windowed in Z.
     - Moderate
     - The shared units hold the written value as pending and load the
       effective ``W`` at a frame clear, which is ordered with the rounds.
       Every round carries the effective ``W`` to both lanes with its
       fields across the border, and no lane reads the register
       (SPEC-WIN-1). ``bol_top_chk`` asserts that both lanes get the same
       value with each start and that the effective value changes only at
       a frame clear.
     - ``test_window_events::test_window_write_timing`` (``W`` written
       during a round, during a readout decode with one lane already done,
       just before FRAME_CLEAR and while its clear waits, each lane probed),
       ``test_window::test_first_round_after_clear``, host register
       ``test_host_regs::test_window_across_clears`` and
       ``test_window_timing``.
   * - R25
     - The window form of SPEC-INV-2 fails where a decode uses ``W = 1``
       scores. At a readout with ``W = 2``, check ``c`` is unsatisfied only
       in the newer layer and a candidate toggles only ``c``: its gain is 1
       but the weight of both layers stays 1. In a round at ``W = 2``, a
       qubit that toggles one check unsatisfied in both layers and two
       unsatisfied only in the older one has gain 1 but raises the live
       weight from 1 to 2, which the single-shot assertion flags.
     - Moderate
     - Each decode has an effective ``W`` (1 at ``W = 1`` and at every
       readout, 2 otherwise), which the tracker reports. Every checker takes
       its form from it: a commit lowers the count of checks with score +1
       by exactly its gain at either setting, and the assertion on the live
       weight holds only at effective ``W = 1``.
     - ``bol_lane_chk`` and ``bol_tracker_chk`` in every top-level test at
       ``W = 2``, the tracker proof in both forms,
       ``test_window::test_window_after_readout``,
       ``test_window_events::test_readout_after_window_rounds``.
   * - R26
     - A readout frame with a framing error leaves state for the next shot.
       At ``W = 2`` shot ``k`` ends in a readout frame of the wrong length,
       the frame and layers stay, and round 1 of shot ``k + 1`` pairs with
       shot ``k``'s last syndrome.
     - Moderate
     - As for a single-shot round, a frame answered with FRAMING or NO_CODE
       changes neither the frame nor the layers and applies no pending
       ``W``, readout flag or not, and the host ends such a shot with
       FRAME_CLEAR (SPEC-WIN-2).
     - ``test_window_events::test_framing_readout_at_window`` (with and
       without the clear, the model predicting the pairing without it),
       ``test_no_code_applies_no_window``,
       ``test_window::test_window_framing_and_no_code``.
   * - R27
     - The area figure was too low. The two-bit gather doubles the gather
       trees and the second score doubles the fan-out of each check bit into
       them, about 160,000 cells over the full build, which puts the
       layout build's routing at risk.
     - Moderate
     - The engine gathers a +1 and a -1 bit per adjacent check but keeps one
       count per subset: checks with score 0 are masked out of the change
       before the count. The engine was synthesized with its gather before
       the rest of the window was built.
     - ``make synth-units`` (engine), ``make synth`` and ``make pnr``
       (see the README for what was run).

Review of soft reliabilities
----------------------------

Soft measurement reliabilities add a 4-bit class to every syndrome bit of a
round and limit BP's check messages by a table entry of the class (Soft
measurement reliabilities in the specification). Its review worked concrete
cases through the ingest, the lane border, the class store and BP's check
processor, and recomputed the BP iteration and the study's statistics. It
found two serious faults and four moderate ones. R33 cannot arise in the
built BP, and the plan was given a stronger rule for it anyway.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R28
     - The last soft beat and its round's start reach the lane together. On
       the 400-qubit code a soft frame's beat 29 (the Z lane's classes of
       checks 176 to 191) is accepted with ``tlast`` in cycle ``c``, the
       take leaves in ``c + 1``, and both reach the lane in ``c + 3``. A
       lane that copies the fill slot into the decode slot as the start
       arrives copies it while that beat is still being written, so BP
       limits those sixteen checks with the classes of the frame two before,
       which filled the same buffer.
     - Serious
     - The copy takes in every soft beat for the started buffer that has
       reached the lane, one that arrives with the start or still sits in
       the lane's input register included, and BP reads no class before the
       copy is complete. The next frame into the same buffer has its first
       soft beat accepted at least three cycles after the take, so none of
       its beats enters the copy (SPEC-SOFT-5, Classes in the lanes in the
       specification). A bound assertion checks that no fill-slot write for
       the started buffer is left behind the copy.
     - ``test_soft::test_soft_round_taken_at_once`` (lanes idle, so each
       take follows the last beat at once, and each last soft beat differs
       from those of the two frames before),
       ``test_soft_frames_back_to_back``, the class store's bound
       assertions ``a_copy_equals_fill`` and ``a_no_write_left_behind`` in
       every test with BP, and the ordering proof ``bol_soft_order`` in
       ``make formal-full`` (from a take in the cycle after the last beat,
       bounded to 30 cycles).
   * - R29
     - A final readout in soft mode reads another round's classes. SOFT is
       latched at the readout frame's first beat as well, so at its start
       the lane copies a stale fill slot (round 9's) or keeps round 10's
       decode slot, BP limits a check that round 9 read poorly, and the
       seed, and then the parities, can differ from the model's hard
       readout decode. The first readout after a smaller code is loaded
       reads stale classes in the same way.
     - Serious
     - A round's soft flag is SOFT and not the final-readout flag
       (SPEC-SOFT-1). A lane whose flag is clear makes no copy, applies no
       limit and reads no class, so a readout is always decoded with hard
       messages. A bound assertion checks that BP reads the decode slot
       only in a soft round.
     - ``test_soft::test_readout_between_soft_rounds`` (classes all 0
       under a table that maps class 0 to 0),
       ``test_soft_across_code_loads`` (a readout as the first frame after
       a smaller code is loaded),
       ``test_soft_usecases::test_soft_streaming`` (parities on every
       readout), and the bound assertions ``a_class_read_in_soft_round``
       of the lane and BP checkers in every test with BP.
   * - R30
     - The benefit target failed as worded, and its thresholds lay inside
       the study's noise. BP at its reset registers includes the LLR table,
       whose reset entries are all 127, so soft and hard BP would fail on
       the same shots. At ``W = 2`` the counts of 500 shots (19 against 31,
       2 against 6) could not rule out a ratio of 1, and 2,000 shots give
       only about 24 hard failures at ``p = 0.1%, q = 0.3%``.
     - Moderate
     - The target names the study table, with every other register at
       reset, and each target point runs until hard BP has failed at least
       100 times, in no fewer than 2,000 shots. The ``W = 2`` threshold was
       set from a larger study run, and the thin ``W = 2`` point is
       reported and not judged.
     - ``make model-soft`` at the target points, with the shot counts
       stated (the model alone, see the README for what was run).
   * - R31
     - The fetch, the map and the limit land on BP's message path. The
       60-cycle iteration of the 1,600-qubit code has no spare drain cycle,
       a 1,024-to-1 select of the class fills a stage, and a 16-to-1 map
       and a compare against both minima between the minimum merge and the
       scaling add a stage from read to write-back. The write-back delay
       grows, every loaded schedule becomes invalid, and the iteration
       takes 61 cycles.
     - Moderate
     - The class is fetched with the schedule beat that starts the check, a
       stage before its edge reads, registered and mapped in the next
       stage, and ``lambda`` is loaded as the starting value of both running
       minima, which equals limiting them afterwards. No compare is added to
       the message path and the write-back delay is unchanged (SPEC-SOFT-7).
     - ``test_bp::test_iteration_length_hgp32_soft`` (``make
       test-bp-full``), ``test_soft::test_soft_costs_no_cycle``, and
       ``make synth-units`` on BP with the fetch (see the README for what
       was run).
   * - R32
     - A recalibration tears the table. The host writes the four table
       registers in cycles ``t`` to ``t + 18`` while rounds stream, and a
       frame whose first beat is accepted in ``t + 9`` latches entries 0 to
       7 new and 8 to 15 old, which need not even be monotone.
     - Moderate
     - The host writes a shadow table, and LLR_APPLY copies its 16 entries
       at once into the active table that frames latch. A frame whose first
       beat is accepted in the cycle in which BVALID is first asserted for
       the apply, or later, gets the new table, and one accepted earlier the
       old (SPEC-SOFT-6).
     - ``test_soft::test_table_applied_at_first_beat`` (first beats 3 and
       1 cycles before, in, and 1 and 3 cycles after the apply's BVALID
       cycle), ``test_soft_written_at_first_beat``,
       ``test_soft_written_during_frame``.
   * - R33
     - "No magnitude exceeds 127" was read as unproven. A qubit-to-check
       value spans -159 to 158 before saturation, so a limit of 127 could
       differ from release 1.0 at scalings of 3/16 or less.
     - Moderate (does not arise)
     - The built BP saturates every extrinsic value at plus or minus 127
       (step 2 of SPEC-BP-2), as the model does, so the case cannot occur.
       A round whose soft flag is clear also bypasses the limit
       (SPEC-SOFT-4), so hard rounds are release 1.0's BP by construction.
     - The whole existing suite with SOFT = 0 on the ``bp`` and
       ``full_bp`` builds, ``test_soft::test_soft_costs_no_cycle`` (soft and
       hard rounds under a table of all 127 give the same beats and
       cycles).
