# Cornelian-MBIST 1.0

Cornelian-MBIST is a memory built-in self-test, diagnosis and repair
controller in SystemVerilog. One controller serves up to 32 SRAMs of 256 to
16K words and 8 to 256 bits, each behind its own collar on a shared test bus.
It runs March tests, accumulates failing reads in a syndrome CAM, compresses
Hamming syndromes, exports diagnosis records on a 4-bit stream, and repairs
each memory with two spare rows and two spare IO columns. The target is
IHP SG13G2 at 64 MHz.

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
The figures below were measured on this release with every check of the
release run. The architecture guides that it misses and the rules that its
tests cover only in part are listed under known issues.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file lists `cm_mbist_top.f`, `cm_mbist_collar.f`, `cm_mbist_tbus_stage.f` |
| `doc/` | Specification, interface (ports, registers, bus, stream), design review and test plan |
| `dv/` | Verilator harness, reference model, tests, analyzer and sequencer benches, formal proofs, mutants, gate-level runs, microcode cases in `dv/tests/cases` |
| `syn/` | OpenROAD flow configuration and SDC for IHP SG13G2 |
| `sw/` | Register header |

## Use

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
Icarus Verilog and the OpenROAD flow. The test command is `make test`. CI
runs `.ci/run`, which calls `make lint`, `make elab`, `make test`,
`make formal`, `make coverage` and `make mutants`. Synthesis, layout, the
gate-level runs and `make formal-wide` are release checks outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the controller, collar and bus stage builds |
| `make elab` | Yosys elaboration: no latch outside the clock gate and the register file, no loop, undriven or multiply driven net |
| `make test` | Top-level tests on the test and chip tables with the formal checkers bound, sequencer bench, model and decoder checks, register header check, compression ratio, analyzer bench |
| `make ratio` | Compression ratio R on three 128 Kb memories |
| `make bira` | Analyzer bench with 10,000 random fault maps and the repair rate |
| `make formal` | SymbiYosys proofs of the CAM, the exporter and the register file |
| `make formal-wide` | The exporter's progress proof at the full width, about 75 minutes, outside CI |
| `make coverage` | Line, branch and cover-point coverage of the RTL |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make synth` | Synthesis and timing of the controller and a 256-bit collar |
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
architecture:

| Unit | Cells | Guide | Worst setup slack |
|---|---|---|---|
| Register port | 1,308 | 1,500 | +8.23 ns |
| Sequencer with store and ROM | 3,715 | 3,500 | +9.19 ns |
| Address and write-data generators | 1,490 | 1,700 | +10.73 ns |
| Test bus master and comparator (with the expected-data generator) | 6,933 | 3,000 | +10.22 ns |
| CAM with payload store | 9,159 | 10,000 | +11.55 ns |
| Compressor and exporter | 1,124 | 2,300 | +8.65 ns |
| Analyzer with queue, and repair unit | 4,905 | 4,500 | +10.47 ns |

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

CI (`.ci/run`) took 31 minutes on a clean clone on this machine, with the
full-width export proof running beside it. The coverage figure above is from
`make coverage` on a clean clone after the exclusion ranges were moved to
where the excluded functions now stand. The CI run before that move gave
99.2% of lines and 98.7% of branches.

## Known issues

None of the issues below can corrupt a repair, lose or duplicate a record,
or hang a run.

- Three units remain over the cell guides of the architecture, while the
  controller as a whole meets its target (`make synth`): the sequencer with
  3,715 cells against 3,500, the test bus master and comparator with 6,933
  against 3,000 (the comparator also holds the expected-data generator and
  the return register), and the analyzer with the repair unit with 4,905
  against 4,500.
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
