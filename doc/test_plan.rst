.. ============================================================================
.. test_plan.rst : tests, cover points and proofs by specification rule
.. ============================================================================

==========================================
Cornelian-MBIST 1.1 verification test plan
==========================================

1 Testbench
===========

The top-level testbench places the controller, its bus stages, and a collar
and behavioural macro per memory under a C++ harness built with Verilator.
The harness drives the clock, both resets in either clock phase, an APB
master with random gaps and PPROT, the start pin, the fuse port, functional
traffic, and export and signature receivers at set ready rates. It can also
drop the reset input between edges in the cycle in which a given condition
holds, and keep the outputs just before and just after the fall. Its APB
master can be reset with the controller, and then leaves its transfer in the
cycle in which the input falls and starts nothing while it is low. In each
cycle it checks the APB wait state, the handshake outputs while the internal
reset is active, the selection, the collar macro ports and the return
channel against its models, and any assertion fails the test. The macro model injects stuck-at, transition,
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
S10.1 Handshakes unchanged until the next edge reset_apb_between_edges (input falling between edges in the setup, first and
                                               second access cycle of a read, idle and in a run),
                                               sys_mbist_reset_meets_signature
I6.1  Master reset with the controller         reset_apb_master_drops (master leaving a PAUSE_LEN write or a STATUS read in
                                               the setup, first or second access cycle as the input falls, at the cycle
                                               start and between edges, idle and in a run, followed by the reset values and
                                               a run, and a write set up as the input rises ending one cycle after the
                                               release)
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
each point is hit and lines and branches reach 90%. The fuse controller is
reported as a block of its own over its four builds and the system bench,
with the same rules. Its cover point c_records_saturate is excluded, because
RECORDS clears at every load and an array of 2,048 fuses holds at most 223
records.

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

6 Repair-fuse controller
========================

The repair-fuse controller is checked against the Cornelian repair-fuse
specification (FS) and the Cornelian repair-fuse interface (FI) by the
benches of this section. Each row below names the section that states the
rule and the tests that check it.

6.1 Testbench
-------------

The fuse testbench places ``cm_fuse_top`` under a C++ harness built with
Verilator. The harness drives the reset pin, an APB master with random gaps
and PPROT, a signature source that can hold, delay or withdraw its offer, a
repair receiver at set ready rates and stalls, the distribute request and
the supply-good input, and it can drop the reset pin between edges in the
cycle in which a given condition holds. In each cycle it checks the
handshake outputs while the internal reset is active and the macro's strobe,
pulse and enable from the cycle in which ``rst_ni`` falls, the APB wait
states and refusals, the hold rule and canonical form of the repair
output, and that nothing is captured while capture is refused, and any
assertion fails the test. The behavioural macro model checks the macro rules
in every cycle (the macro check). Its fuses can be weak (they read 1 after
their first pulse and 0 at a margin read until their last), dead or stray,
and a pulse cut by a reset leaves its fuse blank, programmed or weak. The
reference model, written from the specification, predicts each load, each
PROGRAM bit for bit with its pulse order, and every repair transfer through
a set of the distributor's possible states (the predictor). At each quiet
point a test compares the registers, the image window and the receiver's
last values with the model (the quiet-point check). Four builds run the
tests. The chip build has the chip table and timing, the fast build the chip
table with a pulse of 8 cycles and a setup and hold of 4, the table build
a test table with five absent memories, row widths from 1 to 14 bits and
every IO width from 1 to 8, with the short timing, and the small build the
chip table and the short timing with an array of 256 fuses. Runs start from random
initial state (``+verilator+rand+reset+2``) on fixed seeds (Verilator 7,
harness 1, system bench 7), and each test fails at its own cycle limit. The
system bench joins the controller to the MBIST controller, its collars and
macros, and holds the collars' repairs and functional accesses through the
spares to both reference models.

6.2 Benches and targets
-----------------------

Test names carry the prefix of their bench, as listed below. Tests without
a prefix run on the fast and table builds, except that load_empty,
load_sessions, load_reset_during and regs_access also run on the chip build,
capture_rate runs on the chip and fast builds, and gl_load_time,
gl_load_time_worst and gl_program_reload run on the chip build alone. The
tests of section 6.18 run on the builds listed there.
Self-check items are named after their check functions
(``check_filler_rule`` is fmodel:filler_rule). ``make test`` runs all
benches but synthesis.

======== ========================================================== =========================
Prefix   Bench                                                      Target
======== ========================================================== =========================
(none)   Fuse testbench, builds chip, fast and table                make fuse-test
fmodel:  Self-check of the fuse reference model and macro model     make fuse-model-check
fheader: Fuse register header built as C and C++, against the map   make fuse-header-check
``sys_`` System bench of the MBIST and the fuse controller          make sys-test
synth:   Synthesis of cm_fuse_top against its budgets               make synth-fuse
======== ========================================================== =========================

6.3 Session format
------------------

The session format and the fuse table are checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FS1   Chip table follows the MBIST's table     table check at the start of each system test
FS3.1 Header fields, fields stored LSB first   load_sessions (sessions of the model's encoder), program_reload and every
                                               PROGRAM (fuses against the model bit for bit), fmodel:encoding
FS3.1 Next session at P + L                    load_sessions, load_void_session, program_reload, sys_second_insertion
FS3.1 Void session skipped, its body ignored   load_void_session (void bodies of random bits with a wrong CRC),
                                               fmodel:load_cases
FS3.1 A filler is a void session               program_stray, load_stray_end (loads after the filler)
FS3.2 Records in ascending memory ID           every PROGRAM against the model, program_reload, fmodel:encoding
FS3.2 One record per changed memory            sys_second_insertion, capture_kinds (an unchanged value is not dirty)
FS3.2 Field widths from the table              load_sessions, program_reload and random_traffic on the table build,
                                               fmodel:encoding
FS3.2 Empty mask gives a valid zero entry      program_reload (a later session clears a repair), gl_load_time_worst,
                                               fmodel:load_cases
FS3.2 Record and session lengths of the chip   gl_load_time (32 repairs in 1,266 bits), fmodel:lengths
FS3.3 CRC polynomial, bit order, void skipped  every load of the model's sessions and every PROGRAM, program_abort (voided
                                               sessions skipped by the next load), fmodel:crc
FS3.3 Blank records and CRC never pass         fmodel:crc (every length from 16 to 2,047), program_reset (session cut in its
                                               body)
===== ======================================== ==============================================================================

6.4 Load
--------

The power-up load and LOAD are checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FS5.1 Load at the release of the reset         load_empty, load_sessions, load_reset_during, harness check in each test
FS5.1 Load on LOAD                             regs_irq, regs_timing, distribute, load_format_error
FS5.1 LOAD clears the image, DISCARDED         capture_meets_command, regs_access
FS5.1 Data ends where no header fits           load_stray_end (data up to bit 2,040), load_exact_fit (array full),
                                               small_load_fit (15 and 8 bits left of 256)
FS5.1 Data ends at a blank header              load_empty, load_sessions
FS5.1 Length below 16 or past the array        load_format_error, load_exact_fit (last session one bit too long)
FS5.1 Data session under 32 bits fails CRC     load_crc_error
FS5.1 CRC error skipped, later sessions read   load_crc_error (early session, damaged CRC field), fmodel:load_cases
FS5.1 Marker not all ones ends the data        load_stray_end (also with programmed bits beyond), program_reset
FS5.1 Record errors, earlier sessions kept     load_format_error (record of an absent memory on the table build, record
                                               running into the CRC field, 1 to 8 bits before it)
FS5.1 FORMAT refuses PROGRAM until a load      load_format_error, program_refused, load_lifts_format_lock
FS5.1 A later record replaces an earlier one   program_reload, load_sessions, sys_second_insertion, fmodel:load_cases
FS5.1 Valid entries pending, append pointer    load_sessions (each valid entry sent once in ID order), gl_load_time,
                                               quiet-point check
FS5.1 Capture refused during the read passes   capture_refused_load, capture_through_reset, capture_withdrawn, harness check
                                               in each test
FS5.1 Passes wait for nothing outside          sys_run_meets_waiting_distribution (signatures taken while a fused value waits
                                               for the MBIST)
FS5.2 load_done_o rises once, kept to the next harness check in each test, capture_kinds, distribute
FS5.2 load_ok_o after CRC or format errors     load_crc_error, load_format_error, program_reset, harness check in each test
FS5.2 Both low in reset and as a load starts   harness check in each test, regs_irq, load_reset_during
FS5.2 SESSIONS and RECORDS, cleared by a load  load_sessions, load_void_session, regs_irq, fmodel:counters
FS5.3 Load time                                gl_load_time, gl_load_time_worst (section 6.13)
FS5.3 A word read in T_READ + 1 cycles         load_read_rate (T_READ of 9, 11 and 13), load_slow_reads (T_READ 4 to 14)
===== ======================================== ==============================================================================

6.5 Capture
-----------

The image and the capture of signatures and image writes are checked by the
tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FS4.1 Image clear after reset                  load_empty, outputs_known
FS1   Canonical values only                    capture_kinds (noise in every bit that is cleared), harness check of each
                                               transfer, fmodel:canonical
FS4.2 New value sets valid, dirty, pending     capture_kinds, capture_meets_transfer, capture_withdrawn
FS4.2 Same canonical value changes nothing     capture_kinds
FS4.2 Unrepairable counted, UNREPAIRABLE       capture_kinds, regs_irq, regs_timing, capture_withdrawn
FS4.2 Untested and pass have no effect         capture_kinds, capture_rate
FS4.2 Absent memory sets ABSENT only           capture_kinds (table build)
FS4.2 An IMAGE_HI write is a capture           capture_kinds, regs_access, image_write_meets_transfer
FS4.2 At most 4 cycles per signature           capture_rate
FS4.2 Refused in read passes and PROGRAM only  capture_refused_load, capture_refused_program, capture_withdrawn, regs_access,
                                               harness check of IMAGE_HI errors
FS4.2 Not held up by a waiting distribution    capture_rate (receiver held low), sys_run_meets_waiting_distribution
FI3   Ready high while capture is allowed      capture_meets_command (signature taken in its first valid cycle),
                                               capture_withdrawn (later offers)
FI3   Ready again within 3 cycles              capture_rate
FI3   A withdrawn offer captures nothing       capture_withdrawn (during PROGRAM and the power-up load's read passes)
FI3   Pending within 4 cycles of a transfer    predictor in each test
===== ======================================== ==============================================================================

6.6 Distribution
----------------

The repair output and the distribute requests are checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FS6   Lowest pending ID first, one transfer    load_sessions, gl_load_time, gl_load_time_worst, predictor in each test
FI4   Valid, ID and value held to the transfer harness check in each test, load_reset_during, capture_meets_transfer
FS6   Newer value follows a held older one     capture_meets_transfer, image_write_meets_transfer
FS6   Receiver ends at the image's value       quiet-point check, capture_through_reset, load_reset_during
FS6   DISTRIBUTE and a request edge            distribute
FI4   Next entry offered within 3 cycles       dist_next_offer (after a stalled receiver, at a low ready rate, in a
                                               PROGRAM, after a load)
FS6   Distribution during a PROGRAM            program_meets_distribution (all 32 memories, receiver resuming in the
                                               length pass or the bit pass)
FS6   Request during the read passes kept      distribute
FS6   Requests leave image and fuses alone     distribute
FS6   Request from collar and MBIST resets     sys_collar_reset_distribute
===== ======================================== ==============================================================================

6.7 Program
-----------

The program sequence, its word operations and the macro port are checked by
the tests below. Every PROGRAM holds the fuses and the pulse order to the
model.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FS7.1 Refused on supply, FORMAT or CLOSED      program_refused, load_format_error
FS7.1 Every cause that applies is set          program_refused (FORMAT with NO_SUPPLY)
FS7.1 A refusal blows nothing                  program_refused, harness check of each PROGRAM
FS7.1 Nothing dirty ends with NOTHING          program_nothing, program_abort_meets, regs_irq
FS7.1 Session past the array gives NO_FIT      program_no_fit (exact fit, then one bit over), load_stray_end,
                                               small_program_fit, small_load_fit
FS7.1 Blank check of the session's range       program_stray, program_no_fit, program_abort, random_traffic
FS7.1 Header length first, marker last         every PROGRAM, program_fail_header_body
FS7.1 Body word by word in ascending order     every PROGRAM
FS7.1 OK clears dirty, sets APPEND, LAST_LEN   program_reload, capture_refused_program, gl_program_reload
FS7.1 Program enable setup and hold            macro check in every PROGRAM, regs_timing (setup and hold from 0 to 30)
FS7.1 Enable after a setup with no pulse       fmodel:macro, program_filler_no_pulse (macro check),
                                               program_enable_hold_no_supply (supply lost in the cycle enable rises,
                                               T_SETUP 2 to 7, T_HOLD 32 to 63, the fall held to the cycle)
FS7.1 Enable low without a header              program_nothing, program_refused, harness check of each PROGRAM
FS7.1 PROGRAM_END whatever the outcome         program_nothing, program_refused, regs_irq, quiet-point check
FS7.1 SEQ reads 2 while the sequence runs      capture_withdrawn, PROGRAM of sys_insertion_restore and sys_second_insertion
FS7.1 Captures refused, one in progress kept   capture_refused_program, capture_meets_command, capture_withdrawn
FS7.1 SESSIONS and RECORDS add to the load's   program_reload, program_stray, fmodel:counters
FS7.2 Margin read, pulses, read again          program_weak_fuses, every PROGRAM
FS7.2 Pulse limit, a limit of 0 acts as 1      program_weak_fuses
FS7.2 Supply-good checked before each pulse    program_supply_loss, program_supply_edge, fmodel:macro_supply
FS7.2 Only the session's ones are pulsed       every PROGRAM, program_stray
FS7.2 PULSES and RETRIES                       program_weak_fuses, quiet-point check, counters_saturate
FS7.2 Cut pulse leaves blank or programmed     program_reset
FS7.2 Cut pulse leaves a weak fuse             program_reset_weak (header and body pulse)
FS7.2 Void-bit failure ignored                 fmodel:failure_rules, program_failure_paths
FS2   Strobe width, address and margin held    macro check in each test, regs_timing (T_READ of 0, 1 and 9), raw_read
FS2   Margin read sees a weak fuse as 0        raw_read, program_weak_fuses, program_fail_header_body
FS2   Pulse width, address, enable, spacing    macro check in each test, regs_timing (T_PULSE of 0, 3, 5 and 12)
FS2   Supply-good high before a pulse rises    program_supply_edge, fmodel:macro_supply
===== ======================================== ==============================================================================

6.8 Filler and failure
----------------------

Fillers and the handling of a failed fuse are checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FS7.3 Filler over stray bits, P past it        program_stray (bit 0, inside the range), load_stray_end, program_reset
FS7.3 Smallest length with the stray bits      program_stray (bit 15 of a header), program_fail_header_body (dead length
                                               fuse), fmodel:filler_rule
FS7.3 Filler that does not fit gives NO_FIT    program_no_fit, program_abort (fillers without room)
FS7.3 Fillers already programmed stay          program_no_fit (second filler without room)
FS7.3 No body bit of a filler programmed       program_stray
FS7.4 Body failure voids, P moves by L         program_fail_header_body (dead body fuse), program_weak_fuses (body fuse past
                                               the limit)
FS7.4 No void bit after a supply loss          program_supply_loss, program_supply_edge
FS7.4 Header read back by a margin read        program_fail_header_body (length and marker fuses past the limit)
FS7.4 Incomplete marker leaves P at S          program_fail_header_body, program_refused, program_supply_loss
FS7.4 Second header failure at S closes        program_refused, program_supply_header_closed
FS7.4 A supply loss is not a failed fuse       program_supply_header_closed
FS7.4 All-ones marker, bad length closes       fmodel:failure_rules, program_failure_paths
FS7.4 FAILED with its cause, dirty kept        program_fail_header_body, program_weak_fuses, program_supply_loss
FS7.4 A closed array refuses PROGRAM           program_refused, program_supply_header_closed (until a LOAD, which loads
                                               the sessions before the closed header)
===== ======================================== ==============================================================================

6.9 Abort
---------

ABORT is checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FS8.1 No effect outside a program sequence     program_abort_meets, regs_access (ABORT during a load)
FS8.1 Ends at the start of a header            program_abort (blank check before the first header and after a filler)
FS8.1 In the body the session is voided        program_abort (body word before its first pulse, body pulse)
FS8.1 A header that has begun is finished      program_abort (session header margin read and pulse, filler header)
FS8.1 Kept from the edge of its write          program_abort (action before which it took hold, against the model)
FS8.1 NOTHING or REFUSED before it stands      program_abort_meets, program_abort (fillers without room)
FS8.1 No further pulse needed ends OK          program_abort (last pulse, after the last word is verified)
FS8.1 Fuse failing before the safe point       program_abort (marker fuse and body fuse that then fail)
FS8.1 PROGRAM and ABORT in one write           program_abort_meets
FS8.1 Program enable held as in section 7.1    macro check in program_abort, program_enable_hold_abort (ABORT 0 to 2 cycles
                                               before enable rises for the session header, the fall held to the cycle)
FS8.1 ABORT in random pulses                   random_traffic
FS8.1 ABORT in every cycle of a PROGRAM        program_abort_sweep
FS8.1 Safe points of every action              fmodel:abort_rules
===== ======================================== ==============================================================================

6.10 Reset
----------

Resets of the controller are checked by the tests below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FI2.1 Outputs low in the internal reset        harness check in each test, program_reset
FI2.1 Handshakes unchanged until the next edge apb_reset_between_edges (rst_ni falling between edges in the setup, first and
                                               second access cycle of a read, idle and during a pulse),
                                               sys_fuse_reset_meets_distribution, sys_mbist_reset_meets_signature
FS2   Strobe, pulse, enable fall with rst_ni   program_reset (the cycle in which rst_ni falls), apb_reset_between_edges,
                                               macro check
FS8.2 Reset before the marker, STRAY_END       program_reset (header pulse, header margin read, header pulse that programs)
FS8.2 Reset after the header, session skipped  program_reset (body pulse, body pulse that programs)
FS8.2 Reset in a blank check or the hold       program_reset
FS8.2 State back to reset values, load again   program_reset, load_reset_during, apb_through_reset, random_traffic,
                                               regs_timing_reset (timing registers after a reset that met a write)
FS8.2 Fuse reset alone sends the fused value   sys_fuse_reset_rerun
FI2.1 Reset of the shortest pulse, 2 cycles    load_reset_during
FI2.1 APB transfer cut or held through reset   apb_through_reset, apb_reset_between_edges
FI2.1 Master reset by rst_ni leaves at once    apb_master_reset_drops (rst_ni falling at a cycle start and between edges in
                                               the setup and every access cycle of T_READ, STATUS and image window accesses,
                                               reset values and the load after it, a transfer set up as rst_ni rises)
FI2.1 Signature held through the reset         capture_through_reset, capture_refused_load
FI2.1 Request held through reset seen once     distribute
FI2.1 Outputs known from any initial state     outputs_known
FI2.1 Test enable opens the register file      test_enable_latches
===== ======================================== ==============================================================================

6.11 Registers and interrupt
----------------------------

The register port, the interrupt and the error causes are checked by the tests
below.

===== ======================================== ==============================================================================
Spec. Rule or feature                          Tests
===== ======================================== ==============================================================================
FI5.1 One wait state, image window 1 to 6      harness check of each transfer, image_read_under_captures (window
                                               reads and IMAGE_HI writes under signatures held valid back to back)
FI5.1 Effect at the edge ending the access     regs_w1c_same_cycle, capture_meets_image_write, capture_meets_command
FI5.1 Byte strobes, IMAGE_HI strobes ignored   regs_access
FI5.1 Address bits 1:0 and PPROT ignored       regs_access, harness (random PPROT in each transfer)
FI5.1 Unmapped, read-only, two sequence bits   regs_access, harness check of each transfer
FI5.1 BUSY and PSLVERR in a sequence           regs_access (during a load), regs_busy_sequences (PROGRAM, raw read),
                                               harness check of each transfer
FI5.1 Timing write refused in a sequence       regs_access (during a load), regs_busy_sequences (PROGRAM, raw read)
FI5.1 IMAGE_HI refused, ABSENT not set         capture_refused_load, capture_refused_program, capture_kinds, random_traffic,
                                               image_hi_absent_refused
FI5.1 A read with PSLVERR returns zero         regs_access, harness check of each transfer
FI5.2 ID, reset values, writable bits          regs_access, fheader:cm_fuse_regs_header_check, regs_timing_reset
FI5.2 STATUS fields                            quiet-point check, raw_read (SEQ 3), capture_withdrawn (SEQ 2),
                                               load_seq_status (SEQ 1)
FI5.2 APPEND, LAST_LEN, COUNT, PULSES          quiet-point check
FI5.2 Image window, zero if invalid or absent  quiet-point check, capture_kinds
FI5.2 IMAGE_LO staging, never PSLVERR          regs_access, capture_refused_load, capture_refused_program,
                                               image_staging_shared (one staging register for every memory)
FI5.2 Timing writes act on the next sequence   regs_timing
FI5.2 DISTRIBUTE acts within 4 cycles          distribute (predictor window)
FI5.2 irq_o from IRQ_STATUS and IRQ_ENABLE     regs_irq, quiet-point check
FI5.2 W1C meeting a set in one cycle           regs_w1c_same_cycle
FI5.2 UNREPAIRABLE count saturates             regs_timing
FI5.2 PULSES and RETRIES saturate              counters_saturate
FI5.2 RAW_READ, normal and margin              raw_read
FS8.3 NO_SUPPLY                                program_refused, program_supply_loss, program_supply_edge
FS8.3 FORMAT                                   load_format_error, load_exact_fit, program_refused
FS8.3 NO_FIT                                   program_no_fit, load_stray_end, program_abort
FS8.3 CRC                                      load_crc_error, program_reset
FS8.3 PROGRAM                                  program_weak_fuses, program_fail_header_body
FS8.3 CLOSED                                   program_refused
FS8.3 UNREPAIRABLE and ABSENT                  capture_kinds, regs_irq
FS8.3 BUSY                                     regs_access
FS8.3 Causes cleared by writing ones           regs_irq, regs_w1c_same_cycle
===== ======================================== ==============================================================================

6.12 Requests that meet
-----------------------

Each meeting of interface section 6, and two more, are checked by the tests below.

==================================================== ========================================================================
Requests                                             Tests
==================================================== ========================================================================
Signature and IMAGE_HI write in one cycle            capture_meets_image_write
Capture of M while the distributor holds M           capture_meets_transfer, image_write_meets_transfer
Capture of M in the cycle the distributor takes M    capture_meets_transfer
Capture in progress when LOAD is accepted            capture_meets_command
Capture in progress when PROGRAM is accepted         capture_meets_command
DISTRIBUTE or dist_req_i during a load               distribute
DISTRIBUTE or dist_req_i during a distribution       distribute
PROGRAM and ABORT in one CMD write                   program_abort_meets
ABORT while no program sequence runs                 program_abort_meets, regs_access
LOAD, PROGRAM or RAW_READ while a sequence runs      regs_access (during a load)
Reset during a pulse                                 program_reset, apb_reset_between_edges
Reset during a load or a distribution                load_reset_during, sys_fuse_reset_meets_distribution
Signature held valid through a reset                 capture_through_reset, capture_refused_load
Image window read and a capture of the same entry    image_read_meets_capture
ABORT after the last word is verified                program_abort
Offer withdrawn while capture is refused             capture_withdrawn
Write one to clear and a new cause in one cycle      regs_w1c_same_cycle
==================================================== ========================================================================

6.13 Budgets
------------

The budgets of specification section 9 are checked by the runs below.

======================================== ====================== ============================================================
Item                                     Budget                 Checked by
======================================== ====================== ============================================================
Fuse controller, synthesized             under 6,000 cells      synth:fuse
Power-up load, full array, 32 repairs    at most 6,400 cycles   gl_load_time, gl_load_time_worst, the power-up of each
                                                                system test
Capture                                  at most 4 cycles       capture_rate
Clock                                    15.6 ns                synth:fuse (worst setup slack)
======================================== ====================== ============================================================

6.14 System tests
-----------------

The system tests are listed below. Each power-up in them also holds the
load time to its budget, and the fuse registers and image to the fuse model.

================================== ========================================================================================
Test                               Checks
================================== ========================================================================================
sys_insertion_restore              A blank power-up, a production run that repairs three memories, their capture, a PROGRAM
                                   at bit 0, and a power-up that restores each repair into its collar, with functional
                                   access through the spares (FS1, FS4.2, FS5.1, FS7.1)
sys_second_insertion               A second run appends a session of the changed memories only, and the power-up restores
                                   both sessions, the later record replacing the earlier one (FS3.2, FS5.1)
sys_run_meets_waiting_distribution An MBIST run started during the load. The fused values wait for the MBIST's fuse port,
                                   signatures are taken meanwhile, and each collar ends at the newest repair (FS4.2, FS5.1,
                                   FS6)
sys_collar_reset_distribute        A collar reset clears its repair, nothing is sent before the distribute request, and the
                                   request sends every valid entry and repairs the row again (FS6)
sys_fuse_reset_rerun               A reset of the fuse controller alone after an unprogrammed capture sends the older fused
                                   value, and the next MBIST run brings the newer one back (FS8.2)
sys_mbist_reset_meets_signature    The MBIST's rst_ni falls between edges in the cycle in which it offers a signature to a
                                   ready fuse controller. No handshake output changes before the edge, the signature is
                                   taken at that edge and not offered again, and the image and then the collar hold it
                                   (FI2.1, S10.1)
sys_fuse_reset_meets_distribution  The fuse controller's rst_ni falls between edges in the cycle in which it offers a repair
                                   value to the MBIST's ready fuse port, after collar resets cleared every repair. No
                                   handshake output changes before the edge, and the value taken at that edge is loaded
                                   whole into its collar (FI2.1, FS6)
================================== ========================================================================================

6.15 Corner cases
-----------------

The corner cases of the load, the program sequence and the meetings are
checked by the tests below.

==================================================== ========================================================================
Case                                                 Tests
==================================================== ========================================================================
Empty array                                          load_empty (all builds), program_nothing, sys_insertion_restore
Session that exactly fits, and one a bit too long    load_exact_fit (last session ends at the last fuse, then claims one bit
                                                     more), program_no_fit (room for the session exactly, then one bit less)
CRC error in an early session                        load_crc_error
Void session                                         load_void_session
Fuse that fails in the header                        program_fail_header_body (dead length fuse, length and marker fuses past
                                                     the limit), program_refused (dead marker fuse)
Fuse that fails in the body                          program_fail_header_body (dead body fuse), program_weak_fuses (body fuse
                                                     past the limit)
Stray fuse at bit 0 of a blank array                 program_stray
Stray fuse inside the next session's range           program_stray
Reset during a pulse                                 program_reset (header and body pulses, pulses that program)
Reset during the header                              program_reset (header pulse and margin read)
Reset during the load and the distribution           load_reset_during
ABORT during the header                              program_abort (session header margin read and pulse, filler header)
ABORT during the body                                program_abort (body word, body pulse, last pulse), program_abort_sweep
Session of all 32 memories                           program_meets_distribution, gl_load_time
Array of 256 fuses                                   small_load_fit, small_program_fit, and the tests of section 6.18
Signature waiting through a fuse reset and its load  capture_through_reset, capture_refused_load
Capture meeting a held or stalled transfer of M      capture_meets_transfer, image_write_meets_transfer
Collar reset, then the distribute request            sys_collar_reset_distribute
PROGRAM with nothing dirty                           program_nothing, program_abort_meets, regs_irq
Later session replacing or clearing a repair         program_reload, sys_second_insertion
==================================================== ========================================================================

6.16 Review findings
--------------------

The findings of section 10 of the Cornelian-MBIST design review are
covered by the tests below.

====== ====================================================================================================
No.    Tests
====== ====================================================================================================
F1     program_fail_header_body (dead and weak length fuses, P from the length read back), program_abort
       (ABORT kept until the header is verified)
F2     capture_through_reset, capture_refused_load, capture_withdrawn
F3     capture_meets_transfer, image_write_meets_transfer
F4     sys_collar_reset_distribute, distribute
F5     program_stray (bit 0, inside the next session's range), load_stray_end
G1     load_stray_end (programmed bits beyond a bad marker), program_reset (headers cut by a reset)
G2     program_fail_header_body (dead length fuse, then the filler over it), program_stray (bit 15),
       fmodel:filler_rule
G3     program_refused (dead marker fuse, the filler at the same place closes the array)
G4     program_fail_header_body (length and marker fuses past the pulse limit)
G5     program_abort (last pulse, after the last word is verified during the hold), program_abort_meets
G6     sys_fuse_reset_rerun
G7     capture_withdrawn
G8     program_reset (body pulse), program_supply_loss (supply lost in the body)
G9     gl_load_time, gl_load_time_worst
G10    program_stray (stray fuse in bit 15 of a header position)
====== ====================================================================================================

6.17 Formal proofs and gate level
---------------------------------

The fuse controller's proofs in ``make formal`` are listed below. Their
checkers also run as concurrent assertions in every fuse build and in the
system bench, where the load bound is the specification's 6,400 cycles at
the chip's size.

==================== ====================================================== ===================== ==========================
Proof                Properties                                             Size                  Method
==================== ====================================================== ===================== ==========================
cm_fuse_mac:safety   10 on the macro port (pulse only in a PROGRAM, to a    64 fuses, inputs and  k-induction, unbounded
                     requested bit in the window, address held, program     timing free
                     enable held for its setup, supply good, exact width,
                     quiet in reset) and the sequencer's 41 assertions
cm_fuse_mac:reach    12 covers of the sequencer's operations                64 fuses              BMC cover, depth 24
cm_fuse_top:range    Pulses only while a PROGRAM runs, inside the window,   64 fuses, encoder,    PDR, unbounded, not
                     which lies above the append pointer and in the array   decoder, image free   decided (README)
cm_fuse_top:load     load_done_o within 164 cycles of the reset release     64 fuses, T_READ 1,   BMC, depth 171, not
                     for any fuse contents                                  fixed contents        decided (README)
cm_fuse_top:reach    A pulse and load_done_o reached                        64 fuses              BMC cover, depth 70
==================== ====================================================== ===================== ==========================

The gate-level runs are outside ``make test`` and CI. ``make gl-test-fuse``
runs gl_fuse_load_program and the chip build's load and program tests on
the netlist of ``make synth-fuse``, and ``make gl-x-fuse`` starts the
netlist from unknown values in Icarus and checks 12 control outputs in and
after reset.

6.18 Gaps
---------

The tests below were written against the gaps of this list, and run on the
builds given. Each one holds the fuses, the registers and the image to the
model as the other tests do.

============================ ===================== ====================================================================
Test                         Builds                Checks
============================ ===================== ====================================================================
small_load_fit               small                 Sessions that end at the last of 256 fuses, one that claims a bit
                                                   past it, and data that ends with 15 or 8 bits left (NO_FIT after)
small_program_fit            small                 A session that exactly fits after a void session, one a bit too
                                                   long, and sessions appended over a stray fuse until NO_FIT
test_enable_latches          fast, small           ``test_en_i`` high for six idle cycles after captures into memories
                                                   of one width. The flags are unchanged, every valid entry reads one
                                                   value, the same from another random initial state, and LOAD,
                                                   capture and PROGRAM then work as usual
counters_saturate            fast                  Four dead marker fuses at bit 0, a pulse limit of 15 and a LOAD
                                                   between PROGRAMs, until PULSES and RETRIES saturate, and one
                                                   PROGRAM more
image_staging_shared         fast, table, small    IMAGE_LO and IMAGE_HI of different memories back to back,
                                                   interleaved, with byte strobes and at an absent memory's address,
                                                   then PROGRAM and a load
program_abort_sweep          fast                  ABORT at every cycle offset of a one-record PROGRAM, with a pulse of
                                                   2 cycles
program_meets_distribution   fast                  PROGRAM of all 32 memories while a stalled distribution of every
                                                   entry resumes at offsets of 0 to 200 cycles, with DISTRIBUTE
                                                   during the sequence
load_slow_reads              fast, table, small    LOAD and RAW_READ at T_READ of 4 to 14, PROGRAM at 9 and 14
load_read_rate               fast, table           The shortest strobe period of a pass over a session of 20 records
dist_next_offer              fast, table, small    The next entry offered within 3 cycles of each transfer, after a
                                                   stalled receiver, at a low ready rate, while a PROGRAM starts and
                                                   in a load
program_supply_header_closed fast, table           Supply lost at a length pulse of a header, then dead marker fuses
                                                   at the same place, which fail once with the array left open and
                                                   then close it, and a LOAD that opens the array and loads the
                                                   session before it
load_lifts_format_lock       fast, table, small    A LOAD after the macro's contents changed lifts FORMAT_LOCK
load_seq_status              fast, table           STATUS.SEQ 1 in the power-up load and after LOAD
regs_timing_reset            fast, table, small    Timing registers after a reset that met a write, and one that cut a
                                                   write
regs_busy_sequences          fast, table, small    Sequence commands and timing writes refused during a PROGRAM and a
                                                   raw read, BUSY set
image_hi_absent_refused      table                 IMAGE_HI of each absent memory refused without ABSENT
program_failure_paths        fast, table           A dead void bit after a dead body fuse (session kept, CRC error at
                                                   the next load), and a dead length fuse of a filler under stray
                                                   marker fuses (all-ones marker read back, array closed)
program_filler_no_pulse      fast, table           ABORT in a filler whose header fuses are all stray, so that the
                                                   sequence ends with program enable raised and no pulse given
program_reset_weak           fast, table           A reset that cuts a length pulse or a body pulse and leaves its
                                                   fuse weak, then the load, a PROGRAM and a load again
image_read_under_captures    fast, table, small    Window reads and IMAGE_HI writes under signatures held valid back
                                                   to back, with an always-ready receiver and with backpressure. Each
                                                   access ends within 6 wait states, each read returns a value that
                                                   its entry held meanwhile, and signatures are still taken at least
                                                   every fourth cycle
============================ ===================== ====================================================================

The rules below have no test of the design yet, or are checked only in part.

* ARRAY_BITS is built at 2,048 and 256 only, and T_READ_RESET of 4 and
  PULSE_LIMIT_RESET of 3 only.
* ``test_en_i`` is raised only while the block is idle. The interface states
  only that it opens the register file's clock gates and must be low in
  functional operation, so no behaviour of a sequence with it high is
  checked.
* No table gives a session longer than 2,047 bits (the longest is 1,728), so
  that cause of NO_FIT cannot be reached.
* FORMAT_LOCK is lifted only by a LOAD after the test changed the macro's
  contents, because no fuse can be cleared.
* The offer of the next pending entry within 3 cycles is checked only in
  dist_next_offer, which sends no signature meanwhile. Elsewhere the
  predictor allows any delay. Under back-to-back signatures the bound is
  not met (README, known issues).
* SESSIONS and RECORDS cannot saturate. Both clear when a load starts, every
  header is at least 16 bits long and every record at least 9 bits in a
  session with 32 bits of header and CRC, so an array of 2,048 fuses holds at
  most 128 headers and 223 records between two loads, below the 255 of their
  fields. No test forces them from inside the block.
* STATUS.SEQ is never read as 2 in a PROGRAM that ends with NOTHING or
  REFUSED, because such a sequence may last a single cycle and an APB read
  samples two cycles after the command at the earliest. The edge at which a
  sequence's IRQ_STATUS bit is set is not held to the fall of SEQ.

Both program_abort_sweep and load_read_rate failed when they were written
and found two faults of the design, which are fixed (design review section
11): an ABORT reached the program sequence a cycle late, and the load issued
each word read a cycle after the previous one ended.
