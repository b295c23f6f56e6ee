.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

==============================
Cornelian-MBIST design review
==============================

1 Scope
=======

The architecture was reviewed before any design work, and every later change
to it was reviewed again before it was built. Reviewers worked concrete
cases through the plan and reported only faults they could show. Each row
below gives the failing case, its severity, the fix, and the test or run
that covers it. A test named here is in the test suite of the project; a row
whose unit is not built yet names the unit whose tests will cover it.

2 Findings on the architecture
==============================

The findings on the first plan are listed below.

.. table:: Architecture findings

   ===== ======================================================== ======== ========================================================= ==========================================
   No.   Failing case                                             Severity Fix                                                       Covered by
   ===== ======================================================== ======== ========================================================= ==========================================
   A1    Latency 3 behind the registered bus returns in 5         High     Table holds latency and stage cycles; round trip          ``march_latency_*``, ``march_stage``
         cycles, but the delay line assumed 1 to 3                         L + 2 + S, delay line and credit sized for 8
   A2    One stuck cell failing in two elements was stored as     High     Analyzer drops cells already stored or covered; CAM       Analyzer: ``three_isolated_cells``;
         two cells; two fails in one element opened two entries            match includes the write in flight                        CAM tests (not built yet)
   A3    Bad wordline plus bad bitline marked all four spares     High     Two failing positions and overflow per spare; an order    Analyzer: ``wordline_bitline``,
         bad                                                               fails only on a position it does not remove               ``two_wordlines_one_cell``
   A4    A later run with repair disabled, aborted or reset       High     Functional repair register written only by repair load,   ``reset_repair_survives_*``
         overwrote the loaded repair                                       cleared only by collar reset; test mode uses an override
   A5    Ninth cell overflowed a store of 8 although its row      Medium   Must-repair decided from counters plus incoming cells     Analyzer: ``ninth_cell_must_repair``,
         became must-repair                                                before storing                                            ``two_cells_into_seven``
   A6    Spare column cell in row 1 and spare row cell in         High     Two spare runs, the second on rows 0 to 3 with the        ``march_spare_cells``; analyzer
         column W-1 never read                                             placements moved; repair forces the spare pass            spare-record tests
   A7    Reset after six nibbles; receiver joined two runs'       High     First and last flags; a cut group has no last             Exporter tests (not built yet)
         records
   A8    Abort waited for a stalled record and never ended        High     Abort cuts the group and withdraws the signature          ``abort_*``; exporter and signature
                                                                                                                                     tests (not built yet)
   A9    Must-repair cascade lost summaries of reads in flight    High     Summary queue of 12 and the read credit                   Analyzer: ``cascade_in_flight``
   A10   Record header of 40 bits gave R of 74 to 87%             High     Element markers carry the shared fields; records carry    R measurement (not built yet)
                                                                           only type, partial, address, mask and syndrome
   A11   Fault-free run over the B(10N + 4) allowance; signature  High     Spare pass only after a fail; turnaround at most 2;       ``march_cycle_bounds``
         wait unbounded                                                    signature only for a memory that needed repair
   ===== ======================================================== ======== ========================================================= ==========================================

3 Findings on the second reading of the plan
============================================

A second reading of the plan and requirements gave the cases below.

.. table:: Second-reading findings

   ===== ======================================================== ======== ========================================================= ==========================================
   No.   Failing case                                             Severity Fix                                                       Covered by
   ===== ======================================================== ======== ========================================================= ==========================================
   B1    A dead spare column behind a must-repair IO never        High     Spare-pass summaries ignore repair marks and report only  Analyzer: ``dead_spare_column``;
         showed in the summary and was used for repair                     IOs that read a spare cell                                comparator in ``march_spare_cells``
   B2    Spares tested with the solid background only; a          High     Spare passes run the selected algorithm with every        ``march_spare_cells``; repair tests
         coupling fault in a spare row passed, and the repaired            background; verify passes through the functional repair   (analyzer not wired yet)
         memory was never tested again                                     before a repair is reported
   B3    An asynchronous reset cleared the memory ID before       High     Controller, collar and stage resets are taken through     ``reset_between_edges``
         test enable, so another collar decoded a test write               clocked flops and change at one edge
   B4    The fuse controller could not restore a repair at        High     Fuse input port sends repair loads with test enable       ``fuse_load_*``
         power-up                                                          clear
   B5    Both spare rows must-repair and one spare row with a     Medium   Used spares bring their failing positions as conditions;  Analyzer: ``spare_row_defect``
         single defect: repair rejected                                    spare identities are enumerated
   ===== ======================================================== ======== ========================================================= ==========================================

4 Findings on the changed plan
==============================

The changed plan, with the fixes of section 3, the register map and the
stream format, was reviewed again and gave the cases below.

.. table:: Changed-plan findings

   ===== ======================================================== ======== ========================================================= ==========================================
   No.   Failing case                                             Severity Fix                                                       Covered by
   ===== ======================================================== ======== ========================================================= ==========================================
   C1    Fuse values on three consecutive cycles outran the       High     Fuse ready also waits for the previous load, one value    ``fuse_load_back_to_back``
         bus, which needs a guard cycle per selection change               per 4 cycles at most
   C2    One repaired IO with spare column 0 holding a defect     Medium   Exact IO shift encoding per spare used, (a, b-1) for two  Analyzer: ``shift_encoding``
         was encoded as a single shift onto that column                    IOs, (a, W-1) for spare column 1 alone
   C3    A crossing defect recorded on both spares was covered    Medium   Crossings recorded on the spare row only, as position W   Analyzer: ``crossing_defect``
         by the spare that produced it                                     or W+1; conditions per spare kind
   C4    The spare used for a must-repair line and the order of   Medium   Candidates enumerated as row permutation, column          Analyzer: ``spare_row_defect``,
         candidates were undefined, so the signature could not             permutation and kind order in a fixed order               random maps against the model
         be predicted
   C5    A program of 61 pause elements overflowed a 5-bit        Medium   Element number widened to 6 bits                          ``ucode_many_pauses``
         element number
   C6    A bus stage with a raw asynchronous reset cleared the    Medium   Stages synchronize the controller reset like the          ``reset_between_edges``
         request register in mid-sample                                    controller
   C7    A read credit counting the read being issued left one    Medium   In-flight reads defined as those issued in earlier        ``march_cycle_bounds``
         bubble per F reads, about 1,490 cycles per pass at 16K            cycles; queue of 12 and CAM limit 16 against them
   C8    A hit in a full CAM could close an entry, so partial     Low      Only a miss in a full CAM closes the oldest entry         CAM tests (not built yet)
         records depended on the reading
   C9    Reset pulses under a cycle, a stopped clock and a start  Low      Minimum pulse of 2 cycles, clock running in reset, start  ``reset_start_pin_held``
         pin held high through reset had no stated outcome                 synchronizer resets to high
   ===== ======================================================== ======== ========================================================= ==========================================

The same review also asked for outcomes the plan left open. The
specification now states them: the repair field of a failing signature, the
phase while the signature waits, what FAIL_CNT and SPARE count, the abort
of a pause, a program check or an analysis, unused microcode argument bits,
an ELEM in the last word, the order of the program and mask checks, and a
CMD write with both START and ABORT.
