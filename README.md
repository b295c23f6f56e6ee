# Cornelian-MBIST

Cornelian-MBIST is a memory built-in self-test, diagnosis and repair
controller in SystemVerilog. One controller serves up to 32 SRAMs of 256 to
16K words and 8 to 256 bits, each behind its own collar on a shared test bus.
It runs March tests, accumulates failing reads in a syndrome CAM, compresses
Hamming syndromes, exports diagnosis records on a 4-bit stream, and repairs
each memory with two spare rows and two spare IO columns. The target is
IHP SG13G2 at 64 MHz. Its companion, the repair-fuse controller
`cm_fuse_top`, keeps the repairs in a one-time-programmable fuse macro and
restores them at every power-up. It is usable alone and joins the MBIST as
the second diagram shows.

```
              APB4   start/done/go   fuse in   signature out   export stream
               |          |             |            ^               ^
  +------------v----------v-------------v------------|---------------|-------+
  | cm_mbist_regs --> cm_mbist_seq (store, ROM, phases, credit)         |    |
  |                      |                                              |    |
  |                 cm_mbist_addr + cm_mbist_bkg (write data)           |    |
  |                      |                                              |    |
  |                 cm_mbist_tbus --------- selection, request -------+ |    |
  |                      | tag line                                   | |    |
  |   cm_mbist_cmp (expected data) <---- return data <------------+   | |    |
  |     |      |                                                  |   | |    |
  |     |   cm_mbist_bira --> cm_mbist_rep (repair value, signature)  | |    |
  |   cm_mbist_cam --> cm_mbist_exp (+ cm_mbist_hsc) -------------|---|-+    |
  +---------------------------------------------------------------|---|------+
                                                                  |   v
        collar 0 -- collar 1 -- ... -- collar 7 -- bus stage -- collar 8 -- ...
           |           |                  |                        |
         SRAM        SRAM               SRAM                     SRAM
```

```
     MBIST signature port          APB4     load done/ok    MBIST fuse port
              |                      |            ^              ^
  +-----------v----------------------v------------|--------------|---------+
  |  cm_fuse_image <---- capture ---- cm_fuse_regs              |          |
  |  (32 x 48 latch     \                |                       |          |
  |   register file,     +--> cm_fuse_dist (pending, ascending) -+          |
  |   valid, dirty,                       |                                 |
  |   pending)  <--> cm_fuse_ctrl (load, program, abort, arbiter)           |
  |                  |        |           |                                 |
  |        cm_fuse_enc   cm_fuse_dec   cm_fuse_mac (strobe, margin, pulse) |
  +-------------------------------------------|------------------------------+
                                              v
                                   fuse macro (2,048 bits, outside the block)
```

## Features

- March C- in a built-in ROM and a 64-word microcode store with up and down
  order, fast-row or fast-column stepping, pause elements and a program check.
- ceil(log2 W) + 1 data backgrounds per memory, logical-to-physical row and
  column permutation per memory from a constant memory table.
- Collars with functional bypass, read latency 1 to 3, back-to-back reads,
  row-redundancy and IO-shift ports, and a functional repair register that
  survives runs, aborts and controller resets.
- Production mode with go/no-go, and fault-analysis mode with a 16-entry
  syndrome CAM, an 8-bit symbol compressor and a 4-bit valid/ready export
  stream with group framing.
- Built-in redundancy analysis during the test: must-repair detection, an
  8-cell fault store, spare passes that test every spare cell under the
  selected algorithm, allocation over every spare order, verify passes through
  the loaded repair, and a repair signature port. A fuse input port restores
  repairs at power-up.
- APB4 register port with a C header (`sw/cm_mbist_regs.h`).
- Syndrome payload and analyzer queue in latch-based register files, which
  need no tie cell and about half the area of flops in this library.

The repair-fuse controller adds:

- A repair image with one 48-bit entry per memory in a latch register file,
  with valid, dirty and pending bits, and capture with compare from a
  signature input or an APB image window.
- Compressed sessions: an all-ones marker, a void bit and a length, then one
  record per changed memory with a 4-bit use mask and each field at the
  memory's own width, and a 16-bit CRC that a blank body never passes.
- Power-up load on reset release and on LOAD, with a CRC pass and a record
  pass per session, void and failing sessions skipped, the last record
  winning, and load-done and load-ok outputs.
- PROGRAM with supply and fit checks, blank check, void filler headers over
  stray fuses, header length first and marker last, margin verify and retry
  up to the pulse limit, voiding and margin read-back on failure, ABORT at
  safe points, and program enable setup and hold.
- Distribution in ascending memory ID with valid and payload held until the
  transfer, DISTRIBUTE and a distribute request input, raw fuse word reads,
  timing registers with parameter reset values, counters, error causes and
  an interrupt, and a C header (`sw/cm_fuse_regs.h`).

## Release 1.0

This release contains:

- The controller `cm_mbist_top`, the collar `cm_mbist_collar` and the bus
  stage `cm_mbist_tbus_stage`, with the chip's memory table in
  `cm_mbist_chip_pkg`.
- The specification, the interface, the design review and the test plan in
  `doc/`, and the register header in `sw/`.
- The Verilator testbench with its reference model, the analyzer and
  sequencer benches, the compression ratio bench, the formal proofs, the
  deliberate test bugs and the gate-level runs in `dv/`.
- The OpenROAD flow configuration and SDC of the three blocks in `syn/`.

Every feature of the specification is built and tested at the top level.
The MBIST figures below were measured on this release with every check of
the release run. The architecture guides that it misses and the rules that
its tests cover only in part are listed under known issues.

Since release 1.0 the repository also holds the repair-fuse controller
(`cm_fuse_top`, with its specification, interface, tests, system tests and
deliberate test bugs) and the shared repair value package `cm_repair_pkg`.
The MBIST's RTL changed only where its repair value type now comes from that
package, with the same fields and widths. The fuse controller is not part of
a release yet: its layout, gate-level runs, formal proofs and coverage are
not done, and it misses its cell budget (known issues).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file lists `cm_mbist_top.f`, `cm_mbist_collar.f`, `cm_mbist_tbus_stage.f`, `cm_fuse_top.f` |
| `doc/` | Specifications and interfaces of both blocks (ports, registers, bus, stream, session format), design review and test plan |
| `dv/` | Verilator harness, reference model, tests, analyzer and sequencer benches, formal proofs, mutants, gate-level runs, microcode cases in `dv/tests/cases`; the fuse controller's harness, models and tests in `dv/fuse`, the system bench in `dv/fuse/sys` |
| `syn/` | OpenROAD flow configuration and SDC for IHP SG13G2 |
| `sw/` | Register headers |

## Use

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
Icarus Verilog and the OpenROAD flow. The test command is `make test`. CI
runs `.ci/run`, which calls `make lint`, `make elab`, `make test` with
`make formal` beside it, `make coverage` and `make mutants`. `make test` runs
every top-level test and bench in a process of its own on all cores, and its
runs of the test table, the sequencer bench and the analyzer's coverage maps
are instrumented, so `make coverage` reports on their data. Mutant benches
are built at `-O1` with ccache, which `.ci/run` installs. Synthesis, layout, the
gate-level runs and `make formal-wide` are release checks outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the controller, collar, bus stage and fuse controller builds |
| `make elab` | Yosys elaboration: no latch outside the clock gate and the register file, no loop, undriven or multiply driven net |
| `make test` | Top-level tests on the test and chip tables with the formal checkers bound, sequencer bench, model and decoder checks, register header checks, compression ratio, analyzer bench, the fuse controller's model check and top-level tests, and the system tests |
| `make fuse-test` | The fuse controller's model self-check and its top-level tests on three builds (chip table at the chip's timing, chip table with short pulses, a test table with absent memories) |
| `make sys-test` | System tests of the MBIST, the fuse controller, collars and macro models |
| `make ratio` | Compression ratio R on three 128 Kb memories |
| `make bira` | Analyzer bench with 10,000 random fault maps and the repair rate |
| `make formal` | SymbiYosys proofs of the CAM, the exporter and the register file |
| `make formal-wide` | The exporter's progress proof at the full width, about 75 minutes, outside CI |
| `make coverage` | Line, branch and cover-point coverage of the MBIST RTL, reported on the instrumented runs of `make test` when their data is current, and after running them otherwise |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make synth` | Synthesis and timing of the controller, a 256-bit collar and the fuse controller (`make synth-fuse` alone) |
| `make pnr-controller`, `make pnr-collar`, `make pnr-tbus_stage` | Layout of each block at both corners |
| `make gl-test` | The synthesized controller netlist in the Verilator harness (after `make synth-controller`) |
| `make gl-x` | The same netlist in Icarus from unknown state, with every control output checked after reset |

## Measured results

Every figure below names the make target that produced it. Runs use fixed
seeds (`+verilator+seed+7`, harness seed 1) and Verilator's random initial
state.

Cycle counts of fault-free March C- runs, measured on the test bus by the
tests `march_cycle_bounds_test_table` (test table) and `march_cycle_bounds`
(chip table) of `make test`:

| Memory | Longest pass | Bound 10N + 24 | Whole memory | Bound B(10N + 24) |
|---|---|---|---|---|
| 256 x 8 | 2,566 | 2,584 | 10,269 | 10,336 |
| 512 x 256 | 5,126 | 5,144 | 46,143 | 46,296 |
| 16K x 16 | 163,846 | 163,864 | 819,238 | 819,320 |

Compression ratio R (`make ratio`), fault-analysis mode, 100 / 250 / 500
faults per memory, targets 35% (address and March syndrome) and 25%
(Hamming syndrome):

| Algorithm | Memory | R address + March | R Hamming |
|---|---|---|---|
| March C- | 2K x 64 | 31.5 / 30.9 / 30.7 % | 18.8 / 18.9 / 19.1 % |
| March C- | 1K x 128 | 27.0 / 26.4 / 26.2 % | 15.7 / 15.8 / 16.0 % |
| March C- | 512 x 256 | 23.1 / 22.6 / 22.4 % | 14.1 / 14.2 / 14.4 % |
| Fault analysis | 2K x 64 | 18.6 / 18.2 / 17.7 % | 18.8 / 18.9 / 19.4 % |
| Fault analysis | 1K x 128 | 15.5 / 14.9 / 14.4 % | 15.8 / 15.9 / 16.2 % |
| Fault analysis | 512 x 256 | 12.9 / 12.1 / 11.4 % | 14.2 / 14.3 / 14.7 % |

Repair rate (`make bira`, 10,000 random fault maps, seed 1): the analyzer
repairs 7,879 of the 7,879 maps that the exhaustive allocator finds
repairable (100.0%, target 98%), never claims a repair that leaves a failing
cell, and matches the reference model's allocation on every map.

The synthesis, layout and gate-level figures below were measured on a clean
clone of this release, whose RTL and flow files are those of release 1.0.

Synthesis on IHP SG13G2 (`make synth`, slow corner, before placement). The
counts are the synthesized netlist's and include the buffers of synthesis,
which the flow removes at floorplan.

| Block | Cells | Without buffers | Area | Target | Worst setup slack at 15.6 ns |
|---|---|---|---|---|---|
| Controller `cm_mbist_top` | 28,647 | 25,614 | 598,000 um2 | under 30,000 cells | +8.23 ns |
| Collar at W = 256 | 1,057 | 725 | 15,900 um2 | under 1,500 cells | +5.11 ns |

The controller's figures before the second area attempt were 31,901 cells
and 723,000 um2 (`make synth` on the previous design), of which 8,739 were
flops. The latch-based register files and the comparator and register
changes took it to 3,873 flops, 4,656 latches and 198 clock gates.

Cells per unit of the controller (`make synth`), against the guides of the
architecture as they were re-split when the comparator took its own
expected-data generator and return register and the payload store became a
latch register file. Every unit is within its guide.

| Unit | Cells | Guide | Worst setup slack |
|---|---|---|---|
| Register port | 1,308 | 1,500 | +8.23 ns |
| Sequencer with store and ROM | 3,715 | 3,800 | +9.19 ns |
| Address and write-data generators | 1,490 | 1,700 | +10.73 ns |
| Test bus master, comparator and expected-data generator | 6,933 | 7,000 | +10.22 ns |
| CAM with payload store | 9,159 | 9,300 | +11.55 ns |
| Compressor and exporter | 1,124 | 1,200 | +8.65 ns |
| Analyzer with queue, and repair unit | 4,905 | 5,000 | +10.47 ns |

Layout (`make pnr-<block>`, OpenROAD flow, slow and fast corners, setup
slack to flops, clock gate enables and outputs):

| Block | Cells | Core area | Setup slack slow / fast | Hold slack slow / fast | Unrouted nets | Router DRC violations |
|---|---|---|---|---|---|---|
| Controller | 32,793 | 1,316,130 um2 (52.2%) | +2.99 / +9.52 ns | +0.40 / +0.19 ns | 0 | 0 |
| Collar at W = 256 | 2,768 | 228,386 um2 (12.1%) | +2.64 / +4.81 ns | +0.49 / +0.20 ns | 0 | 0 |
| Bus stage with request stage | 1,760 | 127,745 um2 (28.9%) | +9.76 / +10.43 ns | +0.83 / +0.33 ns | 0 | 0 |

The layout cell counts include tap cells, clock tree, hold and placement
buffers. The collar's die is set by its 1,900 pins. The controller's worst
setup path runs from the CAM's head pointer through the payload store's read
multiplexer into the compressor and the exporter's chunk register. Its paths
into the payload latches borrow 0.91 ns of the time that a latch allows at
the slow corner, and leave 6.66 ns unused. Its global route sees less
capacity on Metal2 and Metal3 than the flow's default gives
(`syn/cm_fastroute.tcl`): with the default, a first attempt on an earlier
design still had 38,905 router violations after the first iteration, and
with the new setting the router reaches zero. The latch-based register files
removed 5,344 of the 5,348 tie cells that the floorplan of the earlier
flop-based design needed.

Gate-level runs: `make gl-test` runs the synthesized controller netlist (as
`make synth-controller` writes it) in the Verilator harness with the RTL
collars and macro models. Verilator cannot simulate the library's sequential
cell models, so the netlist is first rebuilt from the cells' Liberty
functions, and the clock gate keeps its library model. The test runs
production March C- on the chip table, once with a stuck-at fault on a 512 x
256 memory and once fault-free on a memory behind three bus stages, and
checks done, go, the results, the registers, the signature and every bus
operation against the reference model: it passes (154,545 cycles, 65
checks). `make gl-x` simulates the same netlist in Icarus with the library's
cell models from unknown state and checks that the 12 control outputs hold
their reset values in reset and are known after it: it passes. `GL_NETLIST`
selects another netlist. Both runs also pass on the routed netlist of `make
pnr-controller` (`6_final.v`), with the same cycle and check counts.

Verification (`make test`, `make formal`, `make formal-wide`,
`make coverage`, `make mutants`):

| Check | Result |
|---|---|
| Top-level tests, test table and chip table (`make test`), with the CAM and exporter checkers of the formal proofs bound into every simulation | 138 of 138 and 12 of 12 pass, no bound property fired |
| Sequencer bench, model self-check, diagnosis self-check, macro model check, register header in C and C++ (`make test`) | 31 of 31 pass, 335 and 1,362 checks without a failure, 4 of 4 pass, 139 checks twice without a failure |
| Analyzer bench (`make bira`) | 28 of 28 pass |
| Formal (`make formal`): CAM queue, order and records at 16 entries (k-induction, unbounded), CAM reachability (BMC depth 24), exporter framing for widths up to 256 bits and progress for widths up to 128 bits (PDR, unbounded), exporter reachability (BMC depth 36), latch register file against its flop twin at 4 x 8 bits (BMC depth 40, 20 clock cycles) | 8 of 8 proved |
| Exporter progress at the full width of 256 bits (`make formal-wide`, PDR, unbounded, outside CI) | Proved in 4,520 s |
| Line, branch and cover-point coverage of `rtl/` (`make coverage`) | 99.5% lines, 99.1% branches, 57 of 57 cover points; exclusions with reasons in `dv/coverage/exclusions.txt` |
| Mutants, deliberate test bugs (`make mutants`) | 28 killed, 1 proved equivalent by eqy, 1 waived with its reason |

The coverage figure above is from `make coverage` on a clean clone of
release 1.0. On the current state the report of `make coverage` over the
data of `make test` gave the same 99.5% of lines, 99.1% of branches and 57
of 57 cover points of the MBIST RTL. It leaves out the fuse controller's
files and says so, because no build instruments them yet.

CI run time, measured by stage on this 8-core machine while other builds
ran beside it, before the changes of the CI flow (release 1.0 plus nothing
of the fuse controller): `make test` 1,265 s, `make formal` 536 s, `make
coverage` 744 s and `make mutants` 1,539 s, in all 68 minutes of wall time
and 10,200 s of CPU time. After the changes, with the fuse controller's
tests, system tests and 30 mutants added, a clean clone took 940 s (16
minutes, 5,312 s of CPU time) from the start to the end of `make coverage`,
with a second CI run beside it, and `make mutants` on a clean clone took 475
s for all 60 mutants (60 of 60 pass). A whole run by stage, with another CI
run beside it, took 1,858 s (31 minutes) and 7,583 s of CPU time. A run
restricted to two cores was not completed, so the two-core time is not
measured. The CPU time suggests about an hour.

### Repair-fuse controller

The figures of the repair-fuse controller are listed below. The load and
capture figures are printed by the named tests of `make test` (fuse
controller builds, Verilator seed 7), and the session lengths by the model
self-check in `make test`.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Power-up load of a full 2,048-bit array with 32 repairs, distributed into an always-ready receiver, at the chip's timing (reset release to `load_done_o`) | 4,185 cycles | at most 6,400 | `make test`, `gl_load_time` |
| The same for the worst layout of the format, 49 data sessions of 41 bits | 4,813 cycles | at most 6,400 | `make test`, `gl_load_time_worst` |
| Capture with signature valid held | 2 cycles per signature | at most 4 | `make test`, `capture_rate` |
| Session length, all four spares used, for 1, 4 and 32 repaired memories of the chip table | 63, 162 and 1,266 bits, against 1,536 bits of the uncompressed image | fits in 2,048 | `make test`, model self-check |
| Synthesis, slow corner, before placement | 10,288 cells (9,304 without synthesis buffers), worst setup slack +4.99 ns at 15.6 ns | under 6,000 cells | `make synth-fuse` |

The cells per unit of the synthesized fuse controller (`make synth-fuse`) are
listed below. The image's register file of 1,536 latches with its read
multiplexer takes about 2,600 cells of the image's 4,380.

| Unit | Cells | Worst setup slack |
|---|---|---|
| Register port | 1,091 | +6.67 ns |
| Controller | 2,211 | +9.07 ns |
| Repair image | 4,380 | +6.55 ns |
| Session encoder | 871 | +6.25 ns |
| Session decoder | 923 | +10.19 ns |
| Macro sequencer | 597 | +9.33 ns |
| Distributor | 197 | +6.66 ns |

Verification of the fuse controller (`make test`, `make mutants`):

| Check | Result |
|---|---|
| Model self-check: CRC of every blank body, encode and decode round trips, loads and programs of hand-built arrays against an independent computation | 57 of 57 groups pass |
| Top-level tests on the chip build, the short-pulse build and the test-table build | 8 of 8, 40 of 40 and 39 of 39 pass |
| System tests of the MBIST, the fuse controller, collars and macro models | 5 of 5 pass |
| Register header in C and C++ | 168 checks without a failure |
| Deliberate test bugs of the fuse controller (`make mutants`) | 27 killed, 1 proved equivalent by eqy, 2 waived as equivalent with their reasons |

## Known issues

None of the issues below can corrupt a repair, lose or duplicate a record,
lose a fused session, blow a fuse where it must not, or hang a run or a
sequence.

- The repair-fuse controller synthesizes to 10,288 cells against its budget
  of under 6,000 (`make synth-fuse`, first measurement, no area work done
  yet). The image alone takes 4,380, of which about 2,600 are the 32 x 48
  latch register file and its read multiplexer that the architecture
  places there.
- The fuse controller has no layout, gate-level runs, formal proofs or
  coverage measurement yet. Its macro sequencer's safety assertions are
  concurrent SVA in every Verilator build of `make test`, and `make
  coverage` does not instrument the fuse controller.
- The MBIST's synthesis, layout and gate-level figures are those of release
  1.0. They were not measured again after its repair value type moved into
  `cm_repair_pkg` with the same fields and widths.
- Fuse mutants M43 (reset value of the register port's start flag, which the
  controller's sequence status already covers from reset) and M56 (the
  decoder's record value cleared at a later bit of the memory ID, before any
  field is written) are waived as equivalent. eqy cannot prove either at the
  unit level.
- A reset of the fuse controller alone brings back the fused value of a
  memory whose newer repair was captured but not yet programmed. The chip
  must reset both blocks together or run the MBIST again
  (`sys_fuse_reset_rerun`).
- A session cut in its body by a reset or a supply loss fails its CRC at
  every later load, so `load_ok_o` stays low although no repair is lost. A
  stray fuse in the length bit of weight 1,024 at a header position makes
  every filler there at least 1,024 bits long.
- The fuse controller's test plan lists the rules that no test covers yet in
  its section on gaps, among them other ARRAY_BITS values, the test enable,
  counter saturation and the staging register shared by all memories.
- Mutant M17 (reset value of the CAM's drop flag) is waived as equivalent:
  no operation reaches the CAM in the first cycle after reset. It is not
  proved by eqy, because the equivalence holds only with the comparator in
  front of the CAM.
- The gate-level test runs one production scenario on two memories. A
  planted inversion in the comparator's width logic for widths that those
  two memories do not use was not caught by it.
- The test enable of the latch-based register files and clock gates is tied
  low until the block has a scan enable, so a logic BIST would see the
  latches of never-written entries as unknown. With the enable high, every
  latch follows the register file's write data register.
- The CAM reserves F = D + 3 entries for reads in flight, one more than can
  be in flight, so it is marked full one entry early. This keeps the record
  sequence that the specification defines.
- The test plan lists the rules that are checked only in part in its
  section on gaps, among them a collar reset meeting the edge of a REPAIR
  and PART_CNT for a group cut with records still in the CAM.
- The dictionary analyzer resolves dense fault-analysis maps only partly
  (two failing IOs of one word share one read mask). This is reported by
  `make ratio` and is not a pass criterion.
- The counter saturation test loads the counters through a testbench
  backdoor and turns the assertions off for the one clock edge of each
  load, because the register's own hold assertion sees the load.
