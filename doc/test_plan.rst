.. ============================================================================
.. test_plan.rst : tests, cover points and proofs by specification rule
.. ============================================================================

==========================================
Cornelian-MBIST 1.0 verification test plan
==========================================

1 Testbench
===========

The top-level testbench places the controller, its bus stages, and a collar
and behavioural macro per memory under a C++ harness built with Verilator.
The harness drives the clock, both resets in either clock phase, an APB
master with random gaps and PPROT, the start pin, the fuse port, functional
traffic, and export and signature receivers at set ready rates. In each
cycle it checks the APB wait state, the outputs in reset, the selection, the
collar macro ports and the return channel against its models, and any
assertion fails the test. The macro model injects stuck-at, transition,
stuck-open, address-decoder, inversion, idempotent and state coupling, and
retention faults (decay after 64 idle cycles) on normal and spare cells.
Any of these faults can be latent, in which case it stays inactive until the
first access through a functional repair. The reference model, written from
the specification, runs each configuration on a copy of the macros and
predicts each bus operation and idle gap, each read, the registers, the
signatures and the stream. A decoder, an invariant
checker and a dictionary analyzer turn the stream back into records and
fault maps, and the analyzer bench holds each result against an exhaustive
allocator. Runs start from random initial state (``+verilator+rand+reset+2``)
on fixed seeds (Verilator 7, harness 1, analyzer bench 1, ratio bench 2024),
with the formal checkers bound into each CAM and exporter, and each
top-level test fails at its own cycle limit. The test table holds six
memories of 256 to 4K words and 8 to 256 bits, with latencies 1 to 3 and 0
to 3 stage cycles, and the chip table the 32 memories of the chip, of up to
16K words behind up to three stages.

2 Tests by area
===============

Each row names the section of the Cornelian-MBIST controller specification
(S) or of the Cornelian-MBIST interface (I) that states the rule, and the
tests that check it. A new test is entered in the table of its area. A
model-compared run (march, fault, ucode and repair tests) compares each bus
operation, its idle gap, each test-mode read and the registers with the
model. A diagnosis run (diag and retention tests) decodes the stream under
backpressure, compares it with the model nibble by nibble, and checks that
each failing read is in exactly one record per element with its exact
syndrome.

2.1 Benches and targets
-----------------------

Test names carry the prefix of their bench, as listed below. Five register
tests (regs_reset_values, regs_rw_fields, regs_unmapped_errors,
regs_low_address_bits_ignored, regs_abort_while_idle) run on both tables.
Self-check items are named after their check functions (``check_codes`` is
decode:codes). ``make test`` runs all benches but the proofs and gl runs.

======== ========================================================== ========================
Prefix   Bench                                                      Target
======== ========================================================== ========================
(none)   Top-level testbench, test table                            make dv-test-table
chip:    Top-level testbench, chip table                            make dv-test-chip
seq:     Sequencer bench against the reference model                make dv-seq
bira:    Analyzer and repair unit bench, 10,000 random maps         make bira
model:   Reference model self-check                                 make dv-model-check
decode:  Self-check of the diagnosis model, decoder and dictionary  make diag-check
macro:   Behavioural macro self-check                               make dv-macro-check
header:  C register header built as C and C++, against the map      make dv-header-check
ratio    Compression ratio bench on three 128 Kb memories           make ratio
formal:  SymbiYosys proofs, by file and task                        make formal
gl:      Controller netlist in the harness, and from X in Icarus    make gl-test, make gl-x
======== ========================================================== ========================

2.2 Start and configuration
---------------------------

The start of a run and its configuration are checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
S2.1  Start on a pin edge or START while idle  pins_start_production_run, regs_start_with_abort_while_idle, seq:second_run
S2.1  Configuration sampled at start           seq:config_sampled_at_start, regs_busy_errors
S2.1  Reset values run the production March C- regs_reset_values, pins_start_production_run, gl:gl_march_production
S2.1  Malformed program ends the run untested  ucode_malformed, ucode_malformed_empty_mask, seq:program_errors
S2.1  Empty memory mask gives NO_MEMORY        irq_done_and_error, regs_start_clears_status, ucode_malformed_empty_mask,
                                               seq:no_memory
S2.1  Mode changes only the diagnosis          seq:analysis_mode_stream, diag_production_no_export, export_stream_framing
S2.2  Memory order, phase and CUR_MEM          regs_status_progress, abort_each_phase_24_cycles, seq:status_select_phase,
                                               seq:repair_flow
S2.2  Spare passes only after a main-pass fail march_spare_cells, seq:spare_only, seq:fail_without_enables,
                                               seq:pass_with_repair_enabled, seq:fails_outside_main_ignored
S2.2  Results, go and release of the selection model-compared runs, pins_go_low_on_fail, harness check in each test
===== ======================================== ==============================================================================

2.3 March algorithms and timing targets
---------------------------------------

The operation stream, the algorithms and the cycle targets are checked by the
tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
S3.1  March C- operation stream                march_rom_test_table_small, march_rom_test_table_large,
                                               chip:march_rom_chip_sample, seq:rom_march_exact, seq:rom_march_wide,
                                               model:march_counts, model:addressing
S3.1  Down order, fast row, spare pass B index ucode_order_step, cov_fast_row_spare_passes, fault_first_last_address
S3.2  Gaps inside and between elements, pauses model-compared runs, seq:pause_lengths, cov_pause_zero_length
S3.2  Fault-free pass and memory cycle bounds  march_cycle_bounds_test_table, chip:march_cycle_bounds, march_rom tests
S3.2  Cycle bound of a memory with repair      repair_single_cell, repair_wordline_bitline, repair_unrepairable_columns
S3.2  Read credit, fault-free runs never held  seq:credit_all_phases, seq:credit_store_program, bira:fault_free_credit,
                                               model-compared runs
S3.3  Legal programs, 64 words, 33 elements    ucode_march_c_minus, ucode_elem_8_ops, ucode_only_end, ucode_largest_program,
                                               ucode_many_pauses, seq:store_programs, model:program_files
S3.3  Program check causes and duration        ucode_malformed, seq:program_errors, model:program_check
S3.3  Program check ahead of the memory mask   ucode_malformed_empty_mask
S3.3  Unused argument bits ignored             ucode_unused_arg_bits
S4    Backgrounds, B = ceil(log2 W) + 1        model-compared runs, chip:march_cycle_bounds
S5.1  Latency, bus stages, back-to-back reads  march_latency_1, march_latency_2, march_latency_3, ucode_double_read,
                                               chip:march_stage, chip:chip_staged_memories_run
S5.1  Idle cycle around a selection change     model-compared runs, assertion a_sel_change_idle
I3.1  Idle selection outside a run, 0 at reset harness check in each test, bus_request_fields_and_idle_selection
I3.2  Request fields of each command           harness check in each test, bus_request_fields_and_idle_selection
S9    Fault-analysis algorithm                 ucode_fault_analysis, model:program_files
===== ======================================== ==============================================================================

2.4 Faults and diagnosis records
--------------------------------

Fault detection and the records of the export stream are checked by the
tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
S1    Permutation and macro repair mapping     macro:permutation, macro:repair
S6    Each fault type alone, by March theory   fault_sa0, fault_sa1, fault_tf_up, fault_tf_down, fault_sof, fault_af_also,
                                               fault_af_map, fault_cf_in, fault_cf_id, fault_cf_st, fault_drf_no_pause,
                                               fault_intra_word_coupling, macro:faults
S6    Retention under pauses of 64 or more     ucode_pause_retention, ucode_pause_first_last, ucode_fault_analysis,
                                               diag_retention_fault_map
S6    Random maps of all fault types           fault_random_maps
S6    First and last address in both orders    fault_first_last_address, diag_first_last_address
S7.1  One record per address per element       diag_double_read_one_record
S7.1  Spare and verify passes kept out of CAM  diag_spare_and_verify_not_exported, formal:cm_cam:queue
S7.3  Groups and records against the model     diag_march_c_fault_map, diag_fault_analysis_fault_map, diag_algorithm_switch,
                                               diag_every_memory, diag_random_maps, chip:diag_chip_sample
S7.3  Each failing read in exactly one record  diagnosis runs, ratio, decode:invariant_checker
S7.3  Fault maps match the injected faults     diag_march_c_fault_map, diag_fault_analysis_fault_map,
                                               diag_retention_fault_map, decode:dictionary
===== ======================================== ==============================================================================

2.5 Compression and ratio
-------------------------

The compressor, the stream format and the compression ratio are checked by
the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
S7.2  Symbol codes, exact decompression        decode:codes, decode:round_trip, diagnosis runs, ratio
S7.4  R within 35% and 25%                     ratio
S7.5  Record and group end waits               formal:cm_exp:progress, formal:cm_exp:progress_full, formal:cm_exp:reach,
                                               exporter checkers in simulation
I7.1  Group flags, valid and payload held      export_stream_framing, formal:cm_exp:framing, diagnosis runs
I7.2  Marker and record layouts                decode:layout, diagnosis runs
===== ======================================== ==============================================================================

2.6 CAM limits and stalls
-------------------------

The limits of the syndrome CAM and the stalls of the test are checked by the
tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
S7.1  Full in mid-element, oldest made partial diag_cam_fill_stalled_export, formal:cm_cam:reach
S7.1  A hit in a full CAM closes nothing       diag_cam_fill_stalled_export, formal:cm_cam:records
S7.1  Held receiver stalls the test, no loss   diag_cam_fill_stalled_export, diag_random_maps, retention_export_held_low
S7.1  Credit rule, records in allocation order formal:cm_cam:queue, formal:cm_cam:order
S7.1  Retention decay while the test is held   retention_export_held_low, retention_export_fault_analysis_case,
                                               retention_export_random_ready, chip:retention_export_chip_stages
S7.1  Full limit behind more bus stages        chip:retention_export_chip_stages
S7.1  Latch register file timing               formal:cm_rf:equiv, assertion a_read_during_write
===== ======================================== ==============================================================================

2.7 Redundancy analysis and repair
----------------------------------

The analyzer, the repair unit, the collar repair register and the fuse port
are checked by the tests below. Each analyzer bench map also checks the
repair value, the analysis time of at most 512 cycles and the signature.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
S6    Fail summaries, through SPARE and repair march_spare_register, cov_spare_columns_fail_together, repair_single_cell,
                                               repair_wordline_bitline
S8.1  Must-repair lines, store of 8 cells      bira:three_isolated_cells, bira:eight_stored_then_row_must_repair,
                                               bira:one_read_two_cells_onto_seven, bira:two_wordlines_and_a_cell,
                                               bira:mem_start_clears_state
S8.1  Cascade with reads in flight, queue      bira:cascade_back_to_back_dense, bira:cascade_back_to_back_march,
                                               bira:credit_and_drain
S8.2  Spare positions and crossings            bira:dead_spare_column_behind_must_repair_io, bira:spare_cells_seen_in_pass_b,
                                               bira:spare_row_crossing_at_w, bira:spare_row_crossing_at_w_plus_1,
                                               march_spare_cells, march_spare_register
S8.2  A faulty spare row                       bira:spare_row_defect_other_row_used, bira:spare_row_defect_both_rows_needed,
                                               diag_spare_and_verify_not_exported
S8.3  Allocation as the reference analyzer     bira:random_maps, bira:wordline_and_bitline, repair_wordline_bitline
S8.3  Repair rate at least 98%, misses printed bira:repair_rate
S8.3  Claimed repair covers each failing cell  bira:random_maps, repair_single_cell
S8.3  Column beyond the spares unrepairable    repair_unrepairable_columns, bira:three_failing_columns_unrepairable,
                                               bira:failing_column_spare_columns_dead
S8.4  Repair value and IO shift encoding       bira maps, macro:repair, repair_single_cell
S8.4  Signature only after a repair need       signature_offered_for_repair_only, reset_held_signature_offer,
                                               bira:signature_ready_first, bira:signature_ready_late,
                                               bira:signature_unrepairable, seq:repair_flow
S2.2  Unrepairable or failed verify gives fail repair_verify_fails, seq:verify_fails,
                                               seq:repair_unrepairable_zero_delay, bira:signature_verify_failed
S5.2  Repair register kept until collar reset  reset_repair_survives_run_abort_reset, reset_collar_mid_run
S8.4  Repair kept after a failed verify        repair_verify_fails
S5.2  Functional bypass, ignored in test mode  func_traffic_during_run, collar port check
I2    Fuse port rate and load timing           fuse_load_back_to_back, fuse_load_waits_for_run, fuse_load_meets_start,
                                               chip:chip_fuse_repair_landing
I2    Fuse value for an absent memory, idle    fuse_load_idle_and_absent_memory
===== ======================================== ==============================================================================

2.8 Reset, abort and errors
---------------------------

Each reset alone, in mid-run and followed by an access in its first cycle,
and the abort are checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
S10.1 Reset timing, APB access right after     reset_ctrl_mid_run_first_apb
S10.1 Fuse and functional access right after   reset_ctrl_mid_run_first_fuse, reset_ctrl_mid_run_first_func
S10.1 Reset in either phase, stages in step    reset_between_edges
S10.1 Ports quiet in reset                     harness check in each test, reset_held_apb_access, gl:cm_gl_x_tb
S10.1 Reset during export cuts the group       diag_reset_during_export, reset_held_export_nibble
S10.1 Analyzer reset in mid-traffic            bira:reset_mid_traffic, bira:reset_with_signature_pending
I2    Start pin held high through reset        reset_start_pin_held
I2    Pin edge only after a low sample         pins_start_edge_after_reset
S10.2 Collar reset alone in mid-run            reset_collar_mid_run, reset_between_edges
I4    No functional access in collar reset     reset_collar_func_access_ignored, collar port check
S10.3 Abort in each phase within 24 cycles     abort_each_phase_24_cycles, cov_abort_sweep_during_export, seq:abort_check,
                                               seq:abort_select, seq:abort_main, seq:abort_spare_a, seq:abort_spare_b,
                                               seq:abort_analyze, seq:abort_repair, seq:abort_verify, seq:abort_release,
                                               seq:abort_signature_wait
S10.3 Abort of a pause and of a held read      seq:abort_pause, seq:abort_credit_low
S10.3 Results kept by an abort                 meet_abort_and_signature_transfer, meet_abort_write_in_last_cycle,
                                               stress_abort_in_release, stress_abort_release_no_signature,
                                               seq:abort_release
S10   Random runs with aborts, resets, stalls  stress_mixed_a to stress_mixed_h (each followed by a clean run)
S10.3 Failing read in flight at an abort       diag_abort_failing_read_in_flight
S10.3 Abort cuts export, withdraws signature   export_cut_by_abort, signature_withdrawn_by_abort,
                                               diag_abort_ready_low_mid_group, bira:signature_abort
I6.1  ABORT while idle                         regs_abort_while_idle
I6.2  Valid falls at the ABORT's second edge   meet_abort_and_signature_transfer, meet_abort_and_export_transfer
===== ======================================== ==============================================================================

2.9 Register port
-----------------

The APB register port is checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
I6.1  One wait state, PPROT ignored            harness check of each transfer
I6.1  Byte strobes, address bits 1:0 ignored   regs_write_strobes, regs_low_address_bits_ignored
I6.1  PSLVERR cases                            regs_unmapped_errors, regs_read_only_errors, regs_busy_errors
I6.1  A read with PSLVERR returns zero         regs_error_read_returns_zero
I6.1  Interrupt one edge after STATUS, ERROR   irq_one_edge_after_status
I6.2  Reset values and ID                      regs_reset_values, gl:gl_march_production
I6.2  Read-write fields, microcode store, CMD  regs_rw_fields
I6.2  START clears the run state               regs_start_clears_status, regs_spare_cleared_by_start,
                                               stress_spare_cleared_by_start
I6.2  STATUS phase codes and CUR_MEM           regs_status_progress, abort_each_phase_24_cycles
I6.2  A fuse load leaves the phase unchanged   fuse_load_keeps_phase
I6.2  IRQ_EN, IRQ_STATUS and irq_o             irq_done_and_error
I6.2  FAIL_CNT and SPARE                       pins_go_low_on_fail, regs_start_clears_status, march_spare_register,
                                               march_fail_count_past_16_bits, model-compared runs
I6.2  REC_CNT, PART_CNT and GRP_CNT            diagnosis runs, ratio, export_stream_framing, abort_counts_cut_group
I6.2  Counters stop at 0xFFFF_FFFF             counters_saturate_backdoor (preloaded by the testbench backdoor)
I6.2  FAIL_CNT of reads retiring after abort   abort_fail_count_reads_in_flight, abort_counts_cut_group
I6.2  SIG0 and SIG1                            signature_offered_for_repair_only, repair_single_cell,
                                               repair_wordline_bitline, repair_unrepairable_columns, repair_verify_fails
I6.2  Register header offsets and fields       header:cm_regs_header_check
===== ======================================== ==============================================================================

2.10 Meeting rules
------------------

Each meeting of interface section 8, and each transfer held across a
controller reset (section 6.1), is checked by the tests below.

==================================================== ========================================================================
Requests                                             Tests
==================================================== ========================================================================
Start pin edge and START write in one cycle          meet_start_pin_and_write, meet_pin_edge_start_write
Start pin edge and a configuration write             meet_pin_edge_ctrl_write, meet_pin_edge_mem_en_write,
                                                     meet_pin_edge_pause_len_write, meet_pin_edge_ucode_write
Start pin edge and an ABORT write in one cycle       meet_pin_edge_abort_write
START write and the run ending in the same cycle     meet_start_write_and_run_end
Start pin edge and the run ending in the same cycle  meet_pin_edge_and_run_end
ABORT write and the run ending in the same cycle     meet_abort_write_and_run_end, meet_abort_write_in_last_cycle
ABORT write while an abort is in progress            meet_abort_during_abort
IRQ_STATUS clear and a new event in one cycle        meet_irq_clear_and_event
STATUS read in the cycle done rises                  meet_status_read_and_done, meet_status_read_in_last_cycle
Register read and an update of that register         meet_status_read_in_last_cycle, irq_one_edge_after_status
Fuse transfer and a start in one cycle               fuse_load_meets_start
ABORT write while a fuse value is sent               meet_abort_write_and_fuse_load
Fuse transfer while a previous value is being sent   fuse_load_back_to_back
Repair load and a functional access in one cycle     fuse_load_meets_func_access
Functional access in test mode                       func_traffic_during_run
Collar reset during a repair load to that collar     reset_collar_repair_load_lost
Controller reset during a repair load                reset_during_repair_load
Abort with export or signature ready held low        export_cut_by_abort, signature_withdrawn_by_abort,
                                                     diag_abort_ready_low_mid_group
Export or signature transfer and ABORT at one edge   meet_abort_and_signature_transfer, meet_abort_and_export_transfer
Two failing reads of one address in one element      diag_double_read_one_record
Transfers held across a controller reset             reset_held_apb_access, reset_held_fuse_transfer,
                                                     reset_held_export_nibble, reset_held_signature_offer
==================================================== ========================================================================

2.11 Gate level
---------------

The netlist of ``make synth-controller`` is checked by the runs below. They
need the cell library of the PDK and are not part of ``make test``.

====================== ====================================================================================== ============
Run                    Check                                                                                  Target
====================== ====================================================================================== ============
gl:gl_march_production Chip-table harness, reset values, production March C- with a stuck-at cell on          make gl-test
                       angle_buf_0 (512 x 256) and a clean run of cpu_cache_tag against the model
gl:cm_gl_x_tb          Icarus from unknown state, control outputs known and at their reset values after reset make gl-x
====================== ====================================================================================== ============

3 Cover points
==============

The cover points of the coverage target are the ``CM_COVER`` statements of
the RTL, listed below by unit. ``make coverage`` runs the test-table tests,
the sequencer bench and the analyzer bench with 1,000 maps, and fails unless
each point is hit and lines and branches reach 90%.

========== ================================================================================================================
Unit       Cover points
========== ================================================================================================================
addr       c_down_elem_end (down element ends), c_fast_row_spare_b (fast-row element ends in spare pass B), c_pass_end
bira       c_queue_full (queue of 12 full), c_unrepairable, c_crossing (spare-row summary on a spare column)
bira_alloc c_row_swap and c_col_swap (spare order (1, 0) loaded), c_crossing_clash (candidate fails on a crossing),
           c_position_taken (spare position takes a spare)
bira_mr    c_cascade_in_sweep (re-check finds a new line), c_store_full, c_second_io_line (second IO makes its column
           must-repair)
cam        c_merge_back_to_back, c_partial_close, c_partial_in_flight (with reads in flight), c_mark_many_open (element end
           closes 4 or more), c_token_from_pop (group end leaves), c_export_stall, c_credit_low
cmp        c_count_three (three failing IOs), c_spare_a_crossing (spare pass A position W+1), c_spare_b_columns (both spare
           columns fail in spare pass B)
collar     c_read_burst, c_repair_load, c_repair_load_no_test (test enable clear), c_spare_a_access, c_spare_b_access,
           c_func_in_test (functional access in test mode)
exp        c_stall_mid_group, c_abort_mid_group, c_group_end, c_back_to_back_groups (first nibble right after a last)
hsc        c_zero, c_one_hot and c_raw (each symbol code)
regs       c_start_pin_and_cmd (pin edge and START write), c_irq_set_and_clear (event and clear), c_start_while_busy
rep        c_abort_withdraws (abort withdraws the signature), c_spare_column_one_alone (spare column 1 alone)
seq        c_fuse_meets_start, c_abort_check, c_abort_main, c_abort_spare_a, c_abort_spare_b, c_abort_analyze,
           c_abort_repair, c_abort_verify, c_abort_release (abort in each phase)
seq_prog   c_credit_hold (read held by the credit), c_pause, c_pause_chain (two pauses in a row), c_abort_pause
tbus       c_read_burst, c_repair_load, c_longest_trip (read on a round trip of 8 cycles)
========== ================================================================================================================

4 Formal proofs
===============

The proofs of ``make formal`` are listed below with their size and depth.
The checkers of the CAM and exporter proofs also run at full size as
concurrent assertions in the top-level and ratio benches.

==================== ====================================================== ===================== ==========================
Proof                Properties                                             Size                  Method
==================== ====================================================== ===================== ==========================
cm_cam:queue         16 on entry counts, full limit, credit rule            16 entries, keys free k-induction, depth 2
cm_cam:order         5 on allocation order, nothing lost or duplicated      16 entries, keys free k-induction, depth 2
cm_cam:records       6 on payload, allocation on a miss, unique open keys   16 entries            k-induction, depth 2
cm_cam:reach         9 covers, full CAM, partial close, credit low, abort   16 entries            BMC cover, depth 24
cm_exp:framing       6 on stream hold, first and last flags, group ends     W up to 256           PDR, unbounded
cm_exp:progress      Framing, record wait and group end wait                W up to 128           PDR, unbounded
cm_exp:progress_full The same, in make formal-wide outside CI               W up to 256           PDR, unbounded
cm_exp:reach         Each wait bound reached for 1 to 4 symbols, abort      W up to 32            BMC cover, depth 36
cm_rf:equiv          Latch register file and flop twin agree at the ports   4 entries of 8 bits   BMC, depth 40 (20 cycles)
==================== ====================================================== ===================== ==========================

5 Gaps
======

The features and rules below have no test, or are checked only in part.

* The register file test enable is tied low in the RTL, so it is checked
  only by ``cm_rf:equiv``.
* Rules on the environment (reset pulses of 2 cycles or more, a running
  clock in reset, signature ready not waiting on a fuse transfer) are
  assumed, not tested.
* The gate-level runs are outside ``make test`` and CI, and run one
  production scenario on two memories.
* A collar reset that asserts at the edge ending a REPAIR cycle is not
  observable from the ports, because the reset clears the register that the
  REPAIR would load.
* A group cut by an abort is tested only after the exporter has taken all
  its records, so PART_CNT for records still in the CAM at the cut is not
  checked.
* The stress tests do not hold repaired memories to the cycle bound of a
  memory with repair, which the repair tests check.

