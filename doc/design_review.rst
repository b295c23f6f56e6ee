.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

=================================
Cornelian-MBIST 1.1 design review
=================================

1 Scope
=======

The architecture was reviewed before any design work, and every later change
to it was reviewed again before it was built. Reviewers worked concrete
cases through the plan and reported only faults they could show. Each row
gives the failing case, its severity, the fix, and the test or run that
covers it. Tests without a prefix are top-level tests of ``make test``;
analyzer and sequencer bench tests are named as such and also run in
``make test``.

2 Findings on the architecture
==============================

The findings on the first plan are listed below.

.. list-table:: Architecture findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Latency 3 behind the registered bus returns in 5 cycles, but the delay line assumed 1 to 3, so every read is compared with the previous operation's data.
     - High
     - The table holds the latency and the stage cycles; the round trip is L + 2 + S, and the delay line and the credit are sized for 8.
     - ``march_latency_1``, ``march_latency_2``, ``march_latency_3``, ``chip_staged_memories_run``
   * - A2
     - One stuck cell failing in two elements was stored as two cells and took two spares; two fails at one address in one element opened two CAM entries.
     - High
     - The analyzer drops cells already stored or covered; the CAM match includes the write in flight.
     - Analyzer bench ``three_isolated_cells``; ``diag_double_read_one_record``
   * - A3
     - A bad wordline plus a bad bitline marked all four spares bad in the spare pass.
     - High
     - Each spare keeps two failing positions and an overflow flag; a candidate fails only on a position it does not cover.
     - Analyzer bench ``wordline_and_bitline``, ``two_wordlines_and_a_cell``; ``repair_wordline_bitline``
   * - A4
     - A later run with repair disabled, aborted or reset overwrote the repair register, and functional reads of the repaired row failed.
     - High
     - The functional repair register is written only by a repair load and cleared only by the collar reset; test mode uses an override.
     - ``reset_repair_survives_run_abort_reset``
   * - A5
     - Eight stored cells, then a ninth whose row becomes must-repair, overflowed the store of 8.
     - Medium
     - Must-repair is decided from the counters plus the incoming cells before anything is stored.
     - Analyzer bench ``eight_stored_then_row_must_repair``, ``one_read_two_cells_onto_seven``
   * - A6
     - A spare-column cell in row 1 and a spare-row cell in column W-1 were never read; repair could be enabled with the spare pass off.
     - High
     - Two spare passes, the second on logical rows 0 to 3 with the placements moved; repair forces the spare passes.
     - ``march_spare_cells``; analyzer bench ``spare_cells_seen_in_pass_b``
   * - A7
     - A reset after six nibbles of a record made the receiver join two runs' records.
     - High
     - First and last flags; a cut group has no last flag and is dropped at the next first.
     - ``diag_reset_during_export``
   * - A8
     - With ready held low in mid-record, abort waited for the record and never ended; the signature port had the same hang.
     - High
     - Abort cuts the group in flight and withdraws the signature offer within 24 cycles.
     - ``abort_each_phase_24_cycles``, ``signature_withdrawn_by_abort``, ``export_cut_by_abort``, ``diag_abort_ready_low_mid_group``
   * - A9
     - A must-repair cascade of several cycles lost the summaries of reads in flight.
     - High
     - A summary queue of 12 and a read credit counting queued summaries plus reads in flight.
     - Analyzer bench ``cascade_back_to_back_dense``, ``cascade_back_to_back_march``
   * - A10
     - A record header of about 40 bits gave R of 74 to 87% for address and March syndrome.
     - High
     - Element markers carry the shared fields; fault records carry type, partial flag, address, mask and syndrome only.
     - ``make ratio``
   * - A11
     - A fault-free run exceeded the 10N + 4 per element allowance; the signature wait left even fault-free runs unbounded.
     - High
     - Spare passes only after a fail, turnaround of at most 2 cycles, signature only for a memory that needed repair.
     - ``march_cycle_bounds_test_table``, ``signature_offered_for_repair_only``

3 Findings on the second reading of the plan
============================================

A second reading of the plan and requirements gave the cases below.

.. list-table:: Second-reading findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A dead spare column behind a must-repair IO never showed in the summary and was used for repair.
     - High
     - Spare-pass summaries report only the IOs that read a spare cell and ignore repair marks.
     - Analyzer bench ``dead_spare_column_behind_must_repair_io``; ``march_spare_cells``
   * - B2
     - Spares were tested with the solid background only, so a coupling fault in a spare row passed, and the repaired memory was never tested again.
     - High
     - Spare passes run the selected algorithm with every background; verify passes through the functional repair come before a repair is reported.
     - ``repair_single_cell``, ``repair_wordline_bitline``; sequencer bench ``verify_fails``
   * - B3
     - An asynchronous reset cleared the memory ID before test enable, so another collar could decode a test write.
     - High
     - Controller, collar and stage resets are taken through clocked flops, so the bus flops change at one edge.
     - ``reset_between_edges``
   * - B4
     - The fuse controller had no way to restore a repair at power-up.
     - High
     - A fuse input port sends repair loads with test enable clear.
     - ``fuse_repair_functional_landing``, ``chip_fuse_repair_landing``
   * - B5
     - Both spare rows were must-repair and one had a single defect; the repair was rejected although a spare column could cover the defect.
     - Medium
     - A used spare brings its failing positions as items to cover; spare identities are enumerated.
     - Analyzer bench ``spare_row_defect_both_rows_needed``

4 Findings on the changed plan
==============================

The changed plan, with the fixes of section 3, the register map and the stream format, was reviewed again and gave the cases below.

.. list-table:: Changed-plan findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Fuse values on three consecutive cycles outran the bus, which needs an idle cycle per selection change.
     - High
     - Fuse ready also waits for the previous load, so one value is taken every 3 cycles at most.
     - ``fuse_load_back_to_back``
   * - C2
     - One repaired IO with a defect in spare column 0 was encoded as a single shift onto that column.
     - Medium
     - An exact IO-shift encoding for each set of column spares used.
     - Analyzer bench ``random_maps`` (every claimed repair re-read through the macro mapping), ``spare_row_defect_other_row_used``
   * - C3
     - A crossing defect recorded on both spares was covered by the spare that produced it.
     - Medium
     - Crossings are recorded on the spare row only, as position W or W+1, and block the matching spare column.
     - Analyzer bench ``spare_row_crossing_at_w``, ``spare_row_crossing_at_w_plus_1``
   * - C4
     - The spare taken by a must-repair line and the order of candidates were undefined, so the signature could not be predicted.
     - Medium
     - Candidates are enumerated as kind sequence, row order and column order in a fixed order.
     - Analyzer bench ``random_maps`` (design against the reference model on every map)
   * - C5
     - A program of 61 pause elements overflowed a 5-bit element number.
     - Medium
     - Element number widened to 6 bits.
     - ``ucode_many_pauses``
   * - C6
     - A bus stage with a raw asynchronous reset cleared its request register in mid-sample.
     - Medium
     - Stages synchronize the controller reset like the controller.
     - ``reset_between_edges``
   * - C7
     - A read credit that counted the read being issued left one bubble per F reads, about 1,490 cycles per pass at 16K.
     - Medium
     - Reads in flight are those issued in earlier cycles; the queue holds 12 and the CAM limit is 16 against them.
     - ``march_cycle_bounds_test_table``
   * - C8
     - A hit in a full CAM could close an entry, so partial records depended on the reading of the rule.
     - Low
     - Only a miss in a full CAM closes the oldest entry.
     - ``diag_cam_fill_stalled_export``
   * - C9
     - Reset pulses under a cycle, a stopped clock and a start pin held high through reset had no stated outcome.
     - Low
     - Minimum pulse of 2 cycles, clock running in reset, start synchronizer resetting to high.
     - ``reset_start_pin_held``

The same review asked for outcomes the plan left open. The specification now
states them: the repair field of a failing signature, the phase while the
signature waits, what FAIL_CNT and SPARE count, the abort of a pause, a
program check or an analysis, unused microcode argument bits, an ELEM in the
last word, the order of the program and mask checks, and a CMD write with
both START and ABORT.

5 Findings during design and verification
=========================================

Two faults of the plan showed only when the units were built and verified. Both changed the specification, and the changed plan was reviewed again (section 6).

.. list-table:: Design-time findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The fail summary was masked with the must-repair columns known at the comparator, but used later from the queue; a column marked in between changed the outcome with pipeline timing.
     - Medium
     - The summary holds every failing IO; three or more mark the row, and fewer drop must-repair columns in the analyzer. The counter rule makes this equal to counting new IOs only.
     - Analyzer bench ``random_maps``; ``repair_*``
   * - D2
     - The element's read count was learnt at its first address, so a record allocated there carried a wrong count and its group could not be decoded.
     - High
     - The program check records the read count of every element, so every operation carries it from the first one.
     - ``diag_first_last_address``

The allocation of section 8.3 of the specification was also changed during
design, to the stronger rule that the analyzer implements: a spare's failing
positions are covered with spares left over, where the first wording only
checked them. Every repair it claims is re-read through the macro mapping in
the analyzer bench.

6 Findings on the third reading
===============================

The plan with the changes of section 5, the allocation as built, the CAM merge rule, the fuse rate and the register write timing was reviewed again and gave the cases below. The review found no fault in the allocation walk or in the CAM's merge into the entry of the previous failing read.

.. list-table:: Third-reading findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A row marked must-repair by a summary of three IOs left a column over its new limit in the store, so two readers of the rule got different repairs and signatures.
     - Medium
     - After any must-repair mark every stored row and column is checked again against the new limits.
     - Analyzer bench ``random_maps`` (design against the reference model on every map)
   * - E2
     - A fuse value accepted 3 cycles before the reset could be lost behind a request stage, although the wording promised it.
     - Medium
     - Exact fuse timing on the bus and a loss window of 5 cycles.
     - ``fuse_load_back_to_back``, ``reset_ctrl_mid_run_first_fuse``
   * - E3
     - The controller reset cleared the selection right after a REPAIR, breaking the stated guard cycle.
     - Low
     - The guard rule names the reset edge as its one exception; collars take each command with the selection of its cycle.
     - ``reset_during_repair_load``
   * - E4
     - A configuration or ABORT write meeting the start pin edge had no stated outcome.
     - Medium
     - Meeting rows: the configuration write applies to the run, the ABORT is ignored.
     - ``meet_start_pin_and_write``, ``meet_pin_edge_start_write``, ``meet_pin_edge_ctrl_write``, ``meet_pin_edge_mem_en_write``, ``meet_pin_edge_abort_write``
   * - E5
     - 'In the same cycle' was undefined for a two-cycle access and for the end of a run.
     - Low
     - An access happens in its first access cycle; a run ends in its last cycle with BUSY set.
     - ``meet_irq_clear_and_event``, ``meet_start_write_and_run_end``
   * - E6
     - A transfer held across a controller reset by a master outside the reset had no stated outcome.
     - Low
     - Such a transfer is never completed and must be started again.
     - ``reset_held_apb_access``, ``reset_held_fuse_transfer``, ``reset_held_export_nibble``, ``reset_held_signature_offer``

7 Findings on the latch-based payload store
===========================================

The change of the payload store from clock-gated flops to latches was reviewed before it was built, and gave the findings below.

.. list-table:: Payload store findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - In Verilator, a read of an entry in the cycle in which it is written returned the previous write's data in 2,392 of 5,065 such cycles over 40,000 random cycles, because the gated clock opens the latch before the reader's flop samples. Hardware and Icarus return the old data.
     - Medium
     - A read of the entry written in the same cycle is not supported. The register file has a read enable, driven by the reader's own condition (closed CAM entries, valid queue head), and an assertion flags the case.
     - Assertion ``a_read_during_write`` in every simulation of ``make test``; assumed in ``cm_rf:equiv``
   * - R2
     - Latches are not scan cells, so a logic BIST would see unknown values from entries that were never written.
     - Medium
     - A test enable reaches every clock gate of the register file, and with it high every latch follows the write data register. It is tied low until the block has a scan enable.
     - ``cm_rf:equiv`` (test enable free)
   * - R3
     - ``formalff -declockgate`` converts a clock gate only when its AND is a gate cell. A gate left unconverted would give a proof of a different model.
     - Low
     - The AND is mapped to a gate first, and the scripts fail on any latch or any flop whose clock is not the top clock.
     - Every task of ``make formal``
   * - R4
     - The CAM proofs refuse latches.
     - Low
     - The proofs read a flop-based twin of the register file, and a bounded proof shows that twin and latch version agree at the ports.
     - ``cm_rf:equiv`` (4 entries of 8 bits, BMC depth 40, 20 clock cycles)
   * - R5
     - The CAM's copy of the last written syndrome and the register file's write data register loaded the same data on the same enable, so 256 flops were built twice.
     - Low
     - The register file outputs its write data register, and the CAM merges into it.
     - ``diag_double_read_one_record``, ``cm_cam:records``
   * - R6
     - A latch with reset (sg13g2_dlhrq_1) would save 3.6 um2 per bit over a latch without reset.
     - Low
     - Not taken. The flow maps latches to sg13g2_dlhq_1 only, so the cell would have to be instantiated by hand in a synthesis-only file.
     - Not applicable

8 Findings on the area changes
==============================

The second area attempt changed the plan in six places, and the changes were
reviewed after they were built: the return register became the comparator's
syndrome register, the expected-data generator moved into the comparator,
write data on the bus is no longer masked to the memory width, the tag line
tap became a registered one-hot select, microcode store writes land one edge
later through per-word clock gates, and configuration, counter and store
registers load through clock gates that are also open during reset. The
review worked reads in flight at the credit limits, every latency and bus
stage combination, background changes, store writes against a start, and
resets through these changes, and found the faults below.

.. list-table:: Area change findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - The synthesis timing report ended paths at flop data pins and outputs only, so about 150 clock gate enable paths, the new ones included, were never reported before layout.
     - Medium
     - The enable pins of every clock gate are endpoints of the worst-path and per-unit reports.
     - ``make synth`` (sections ``worst`` and ``unit``)
   * - Q2
     - The specification gave the most reads in flight as D + 2 in section 3.2 and F = D + 3 in section 7.1. A model written from section 3.2 marks the CAM full one entry later, and its record stream differs from the design at the eleventh failing address of an element with D = 3.
     - Low
     - F is stated as the constant D + 3, one more than the most reads in flight.
     - ``diag_cam_fill_stalled_export``, ``diag_random_maps``
   * - Q3
     - A store write whose access cycle meets the start pin edge lands at the edge at which the program check reads its first word, with no margin and no test.
     - Low
     - The landing edge is stated in the specification, an assertion flags a store write landing during the check, and the case is tested at three offsets.
     - ``meet_pin_edge_ucode_write``, assertion ``a_no_landing_in_check``

9 Findings of the release read-through
======================================

Before the release the interface was read against the specification port by
port, with every pair of requests that can meet on one register, resource or
address worked through, and a random stress test with aborts, controller and
collar resets, stalls and unrepairable maps was run on many seeds against the
reference model. The faults found are listed below.

.. list-table:: Release findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A run with spare passes left SPARE at 0x6. START of a fault-free run on another memory did not clear it, because the repair unit took the analyzer's result, which is held until the next memory starts, again after the start.
     - Medium
     - START clears the spare health, which is taken only in the first cycle of an analysis result.
     - ``regs_spare_cleared_by_start``, ``stress_spare_cleared_by_start``
   * - E2
     - A collar in reset passed functional accesses to the macro with its repair register cleared, so a write to a repaired row went to the faulty row, against the rule that no port accepts a transfer while the logic behind it is in reset.
     - Medium
     - The macro is not enabled by a functional access while the collar's internal reset is active.
     - ``reset_collar_func_access_ignored``, assertion ``a_func_ignored_in_reset``
   * - E3
     - An abort taking effect in the release phase of a repaired memory, or at the edge at which its signature was taken, left the memory untested while the fuse controller held its signature.
     - Medium
     - An abort keeps the result of a memory in its release phase and of a memory whose signature is taken at the abort edge.
     - ``meet_abort_and_signature_transfer``, ``meet_abort_write_in_last_cycle``, ``stress_abort_in_release``, sequencer bench ``abort_release``
   * - E4
     - A bus stage reset alone would zero the return data in flight, drop a REPAIR passing a request stage without notice, and release its selection together with a READ or WRITE.
     - Low
     - None in the design. The stage's reset input is the controller reset, as the interface states.
     - ``reset_between_edges``
   * - E5
     - An ABORT in the run's last cycle and a STATUS read in that cycle were given as order free, the counters had no stated width or limit, and the selection and request fields outside READ and WRITE were not stated, so no checker could be written for them.
     - Low
     - Each outcome is stated to the cycle, the counters are 32 bits and stop at 0xFFFF_FFFF, and the harness checks the request fields and the idle selection in every cycle.
     - ``meet_abort_write_in_last_cycle``, ``meet_status_read_in_last_cycle``, ``counters_saturate_backdoor``, ``bus_request_fields_and_idle_selection``
   * - E6
     - Reads in flight were asserted against 11, the bound of the longest round trip, so a memory with a short round trip could exceed its own bound of D + 2 unseen.
     - Low
     - Reads in flight are asserted against D + 2 of the memory under test.
     - Assertion ``a_inflight_round_trip`` in every top-level test

10 Findings on the repair-fuse controller
=========================================

The architecture of the repair-fuse controller was reviewed before its
specification was written, and the findings below were fixed in it. Tests
without a prefix are top-level tests of the fuse testbench, and tests named
``sys_*`` are system tests of the MBIST and the fuse controller. Both run in
``make test``.

.. list-table:: Architecture findings of the fuse controller
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A length bit of session S1 never programs. S1 is voided and the append pointer moves by the intended length, but a load parses the shorter length, lands in S1's blank body, ends the data and never reads S2.
     - Corrupts a repair
     - The header is programmed and margin-verified before any record bit, ABORT waits for a verified header, and after a failure the append pointer moves by the length as read back and parsed as the load parses it.
     - ``program_fail_header_body``, ``program_abort``
   * - F2
     - The fuse controller is reset alone while the MBIST offers a new repair. The capture lands in the first cycle after reset, then the load's record pass overwrites it with the fused value and clears dirty.
     - Corrupts a repair
     - Capture is refused during the load's read passes, which wait for nothing outside the block.
     - ``capture_through_reset``, ``capture_refused_load``
   * - F3
     - The distributor holds memory 31's fused value while a run repairs 31. The MBIST's fuse port takes the held value back into the collar after the capture.
     - Corrupts a repair
     - One pending bit per memory; a capture that changes an entry sets it again also while the older value is held, so the newer value follows.
     - ``capture_meets_transfer``, ``image_write_meets_transfer``
   * - F4
     - A collar reset clears the collar's repair, and a REPAIR that meets a collar or MBIST reset is lost, with nothing to send it again.
     - Memory runs unrepaired
     - A distribute request input, kept like DISTRIBUTE, which the chip drives from the release of every collar and MBIST reset.
     - ``sys_collar_reset_distribute``, ``distribute``
   * - F5
     - A stray fuse in the first header of a blank die gives a format error at every load, and a stray fuse inside the next session's range fails every blank check from the same pointer.
     - Array lost
     - The marker is all ones, a bad marker ends the data, and PROGRAM writes a void filler header over stray bits before its session.
     - ``program_stray``, ``load_stray_end``

The specification was then reviewed against the requirements, the
architecture and the MBIST's interface before the controller was written.
Its findings are listed below.

.. list-table:: Findings on the fuse specification
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A filler cut by a reset, a supply loss or a dead fuse leaves a header without an all-ones marker, and a stray bit lies further on. The load called that a format error, so PROGRAM was refused at every power-up.
     - Array lost
     - A header whose marker is not all ones ends the data whatever follows. Only stray bits can lie beyond it, because the controller never programs past a header that it did not complete.
     - ``load_stray_end``, ``program_reset``
   * - G2
     - A dead fuse in a length bit of the header position. The filler length, formed as the reach ORed with the stray length bits, needed the dead fuse again on every PROGRAM, although a shorter filler existed.
     - Array lost
     - The filler length is the smallest value not below the reach that holds every stray length bit.
     - ``program_stray``
   * - G3
     - A dead marker fuse. Every PROGRAM wrote a filler at the same position, failed on the same fuse and reported a failure, never closing the array.
     - Medium
     - A second fuse failure in a header at the same position since the last load closes the array.
     - ``program_refused``
   * - G4
     - A marker fuse needing more pulses than the limit reads 1 at a normal read. The read-back after the failure took the marker as complete and moved the append pointer past a header that a later power-up may read differently.
     - Corrupts a repair
     - The header is read back with a margin read after a failure.
     - ``program_fail_header_body``
   * - G5
     - PROGRAM ends OK and clears the dirty bits, and ABORT arrives during the hold. Voiding the session would lose its repairs and report nothing to program.
     - Corrupts a repair
     - ABORT acts only at safe points before a body pulse, and has no effect once no further pulse is needed or during failure handling.
     - ``program_abort``, ``program_abort_meets``
   * - G6
     - The fuse controller alone is reset after a run whose repair was captured but not programmed. The load sends the older fused value into the collar.
     - Memory runs with an old repair
     - None in the design, which cannot know the newer value. The specification states that the chip resets both blocks together, or runs the MBIST again after a reset of the fuse controller alone.
     - ``sys_fuse_reset_rerun``
   * - G7
     - The MBIST withdraws its signature offer on ABORT and on reset, against an input rule that valid holds until the transfer.
     - Medium
     - The interface allows an offer to be withdrawn, and nothing is captured unless valid and ready meet at an edge.
     - ``capture_withdrawn``
   * - G8
     - A reset or supply loss in a session's body leaves a session that fails its CRC at every later load, so load_ok stays low.
     - Low
     - None. The session is skipped by its length and the reason is reported. The specification states it.
     - ``program_reset``, ``program_supply_loss``
   * - G9
     - The load budget holds only when the next word is read while the current one decodes, and the worst layout of the format is 49 sessions of 41 bits.
     - Medium
     - The decoder reads ahead, and the specification gives the pass time and the worst layout.
     - ``gl_load_time``, ``gl_load_time_worst``
   * - G10
     - A stray fuse in the length bit of weight 1,024 at a header position makes every filler there at least 1,024 bits long, so a full-chip session no longer fits.
     - Low
     - None. It is a limit of the format, stated in the specification.
     - ``program_stray``

11 Findings of the fuse controller's closure
=============================================

The tests written for the gaps of the fuse test plan and the proofs of the
programming rules found the faults below in the design. Each was fixed in the
RTL, and the specification did not change.

.. list-table:: Findings of the fuse controller's closure
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - An ABORT kept from an edge reached the program sequence two cycles later, so a body pulse that rose in the second cycle was still given. An ABORT kept after program enable rose, during the alignment of the session header's length job, let the whole header be programmed and then voided instead of ending the sequence at the start of the header.
     - Medium
     - The sequence takes the register port's ABORT in the cycle it arrives, and a header's length job with ABORT in force stops before its first word operation unless that operation is already held for the macro sequencer.
     - ``program_abort_sweep``, assertion ``a_abort_stops_pulses``
   * - H2
     - The load issued each word read one cycle after the previous one ended, so a word read took T_READ + 2 cycles where the specification gives T_READ + 1.
     - Low
     - The decoder and the header and blank scans request the next word in the cycle the previous read ends, through the macro sequencer's bypass.
     - ``load_read_rate``, cover point ``c_read_back_to_back``
   * - H3
     - On an array of 64 fuses with the append pointer at 48, stray length bits gave a filler of 88 bits. Its end wrapped in the pointer-wide end register to 8, passed the fit check, and a pulse landed below the append pointer. An array of 2,048 fuses cannot wrap.
     - Blows a fuse where it must not (small arrays only)
     - The filler's end is checked against the array before it is kept, and a filler that does not fit refuses the PROGRAM with NO_FIT.
     - Formal proof ``cm_fuse_top:range`` (unbounded)

12 Findings after release 1.1
=============================

A read of release 1.1 against the specifications and the chip's memory
table found the faults below. The first two were fixed in the RTL, the
others in the constraints and the layout configuration.

.. list-table:: Findings after release 1.1
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - ABORT at the first header of a PROGRAM, or supply-good falling in the cycle program enable rises. No pulse is given, and program enable falls a few cycles after its setup whatever T_HOLD is, where the fuse specification holds it for T_HOLD after the last setup cycle.
     - Medium
     - The macro sequencer loads its shared count with T_HOLD in the last setup cycle as well as at the end of a pulse.
     - ``program_enable_hold_abort``, ``program_enable_hold_no_supply``, assertions ``a_enable_setup_hold`` and ``a_setup_hold_count`` in ``cm_fuse_mac:safety``
   * - J2
     - The MBIST's reset pin falls just before the edge at which a signature transfers to a ready fuse controller. Signature valid, gated by the pin, falls inside that edge's setup window, where the image's capture clock gate and compare flag can resolve apart and write a partly updated value that the next PROGRAM blows. The same holds for a repair value into the MBIST's fuse port and for PREADY to a master that is not reset with a block.
     - High
     - Every handshake that crosses to clocked logic outside a block is gated by the internal reset, which changes only at clock edges. The fuse macro's strobe, pulse and enable stay gated by the pin. Both blocks need a reset pulse of 2 cycles.
     - ``sys_mbist_reset_meets_signature``, ``sys_fuse_reset_meets_distribution``, ``apb_reset_between_edges``, ``reset_apb_between_edges``
   * - J3
     - The return channel of a group passes eight collars in one cycle, but every port had 30% of the period as input and output delay, so each collar could spend 6.24 ns on its feed-through and the block sign-offs did not add up to the chip.
     - Sign-off does not add up
     - One budget per chain, shared out to the controller, collar and bus stage as port delays, with the terms given to the integrator in interface sections 3.3 and 3.4.
     - ``make pnr-controller``, ``make pnr-collar``, ``make pnr-tbus_stage``
   * - J4
     - The minimum input delay of 1.5 ns came from the slow corner's clock insertion delay and credited every input-to-flop hold path at the fast corner.
     - Sign-off does not add up
     - A minimum input delay of 0, and the worst fast-corner hold path of each kind in the layout check.
     - ``make pnr-controller``, ``make pnr-collar``, ``make pnr-tbus_stage``, ``make pnr-fuse``
   * - J5
     - The bus stage was laid out only with its request registers, which the chip does not use, so the return-only stage and its 280 feed-throughs had no timing run.
     - Sign-off does not add up
     - The return-only stage is laid out as ``tbus_stage`` and the stage with request registers as ``tbus_stage_req``.
     - ``make pnr-tbus_stage``, ``make pnr-tbus_stage_req``

13 Findings on the reset and budget change
==========================================

The plan for findings J1 to J5 was reviewed before it was built. The
findings are listed below.

.. list-table:: Findings on the reset and budget change
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - A fuse reset pulse of exactly 2 cycles during a pulse. The internal reset asserts at the second edge and the pin rises just after it, before the reset net has cleared the sequencer's pulse and enable flops, so a gate of the pin alone gives the macro a short pulse with enable.
     - High
     - The macro outputs keep a gate that the pin clears at once and that rises only at the internal reset's release.
     - Assertion ``a_macro_quiet_in_reset``. The glitch itself needs delays that no simulation here annotates (known issues)
   * - K2
     - Power-up with the reset synchronizers' flops at 1. For the first two edges the handshake outputs follow flops that have not been reset.
     - Medium
     - The interfaces state that the outputs are undefined until the internal reset first asserts, and that the blocks around must be in reset over those cycles. The harnesses count nothing before the power-on reset has asserted.
     - Every test starts from a random initial state
   * - K3
     - The return channel's wire was budgeted at 9 x 0.4 ns per group and the request's at 1.5 ns for the same route past the same eight collars, so one of the two sums was wrong.
     - Sign-off does not add up
     - One wire term of 1.5 ns per group for both chains.
     - Interface sections 3.3 and 3.4, ``syn/cm_mbist.sdc``
   * - K4
     - The internal reset asserts at the second edge that samples the pin low, which is the third edge after its fall when the fall misses the first edge's setup window.
     - Low
     - The interfaces count the edges that sample the pin.
     - Interface section 2, fuse interface section 2.1
   * - K5
     - With minimum input and output delays of 0, the collar's paths into the macro always pass hold, and the macro's own hold time is checked nowhere.
     - Low
     - The macro's hold time is left to the chip's timing, as stated in interface section 3.3.
     - Not covered by a block run (known issues)

14 Findings on the image window's read turn
===========================================

The first version of the change that bounds an image window read under
back-to-back signatures was reviewed against the fuse interface after it was
built. The findings are listed below.

.. list-table:: Findings on the image window's read turn
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Signatures back to back to memory 31, IMAGE_LO(31) read in a loop and other entries pending behind an always-ready receiver. A read that waited went before the distributor from its first wait, also in a cycle in which the capture write of memory 31 still blocked it, so the port stayed idle and the next repair offer came 5 cycles after a transfer (6 with a receiver ready half the time), against the 3 of fuse interface section 4.
     - Medium
     - The window goes before the distributor only in the cycle after its hold, in which no compare and no capture write can block it.
     - A scratch bench of the review. No test in the suite checks the offer's bound under captures (known issues)
   * - L2
     - The assertion that the hold lasts one cycle took its antecedent from the next state of the hold's own flag, so it could not fail.
     - Low
     - Replaced by ``a_held_port_free``: no compare and no capture write in the cycle after the hold.
     - Assertion in every fuse build
   * - L3
     - The table of requests that meet did not list a signature meeting a window read that waited, whose ready is then low for one cycle.
     - Low
     - Row added to fuse interface section 6.
     - ``image_read_under_captures`` (signature ready and transfer checked in every cycle)
   * - L4
     - After the fix, a window read's cycle after its hold and a distribute request's cycle can both fall between two compares, and the next offer then comes 5 cycles after a transfer (6 with a stalling receiver), where distribute requests alone gave 4 or 5 before the change. Before and after the change, a stream that rewrites the distributor's lowest pending entry keeps the distributor off the port for the whole stream.
     - Low
     - Not fixed. The newest value still follows when the stream ends, so no repair is lost (known issues).
     - A probe outside the suite. No test checks the offer's bound under captures
