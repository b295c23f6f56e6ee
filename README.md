# Cornelian-MBIST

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
  +------------v----------v-------------v------------|---------------|----+
  | cm_mbist_regs --> cm_mbist_seq (store, ROM, phases, credit)         |    |
  |                      |                                              |    |
  |                 cm_mbist_addr + cm_mbist_bkg                        |    |
  |                      |                                              |    |
  |                 cm_mbist_tbus --------- selection, request -------+ |    |
  |                      ^                                            | |    |
  |   cm_mbist_cmp <-----+---- return data <------------------------+ | |    |
  |     |      |                                                    | | |    |
  |     |   cm_mbist_bira --> cm_mbist_rep (repair value, signature)| | |    |
  |   cm_mbist_cam --> cm_mbist_exp (+ cm_mbist_hsc) ---------------|-|-+    |
  +-----------------------------------------------------------------|-|------+
                                                                    | v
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

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file lists `cm_mbist_top.f`, `cm_mbist_collar.f`, `cm_mbist_tbus_stage.f` |
| `doc/` | Specification, interface (ports, registers, bus, stream) and design review |
| `dv/` | Verilator harness, reference model, tests, analyzer and sequencer benches, formal proofs, mutants, microcode cases in `dv/tests/cases` |
| `syn/` | OpenROAD flow configuration and SDC for IHP SG13G2 |
| `sw/` | Register header |

## Use

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys and the
OpenROAD flow. The test command is `make test`; CI runs `.ci/run`, which calls
`make lint`, `make elab`, `make test`, `make formal`, `make coverage` and
`make mutants`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the controller, collar and bus stage builds |
| `make elab` | Yosys elaboration: no latch outside the clock gate, loop, undriven or multiply driven net |
| `make test` | Top-level tests on the test and chip tables, sequencer bench, model and decoder checks, compression ratio, analyzer bench |
| `make ratio` | Compression ratio R on three 128 Kb memories |
| `make bira` | Analyzer bench with 10,000 random fault maps and the repair rate |
| `make formal` | SymbiYosys proofs of the CAM and exporter |
| `make coverage` | Line, branch and cover-point coverage of the RTL |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make synth` | Synthesis and timing of the controller and a 256-bit collar |

## Measured results

Every figure below names the make target that produced it. Runs use fixed
seeds (`+verilator+seed+7`, harness seed 1) and Verilator's random initial
state.

Cycle counts of fault-free March C- runs, measured on the test bus by the
tests `march_cycle_bounds_test_table` (test table) and `march_cycle_bounds`
(chip table) of `make test`:

| Memory | Longest pass | Bound 10N + 24 | Whole memory | Bound B(10N + 24) |
|---|---|---|---|---|
| 256 x 8 | 2,566 | 2,584 | 10,270 | 10,336 |
| 512 x 256 | 5,126 | 5,144 | 46,143 | 46,296 |
| 16K x 16 | 163,846 | 163,864 | 819,239 | 819,320 |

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

Synthesis on IHP SG13G2 (`make synth`, slow corner, before placement):

| Block | Cells | Target | Worst setup slack at 15.6 ns |
|---|---|---|---|
| Controller `cm_mbist_top` | 31,834 | under 30,000 | +8.0 ns |
| Collar at W = 256 | 1,056 | under 1,500 | +5.1 ns |

The count is the synthesized netlist's and includes 3,544 buffers that the
flow removes at floorplan; without them the controller has 28,290 cells.
Layout with the stock flow (`make pnr-collar`, `make pnr-tbus_stage`): the
collar routes with setup slack +2.3 ns at the slow corner, hold slack
+0.20 ns at the fast corner, no unrouted net and no router DRC violation; the
bus stage with +9.8 ns and +0.33 ns. The controller's layout has not
finished.

Cells per unit of the controller (`make synth`): CAM with payload 9,146,
analyzer 5,886, comparator 5,448, sequencer 4,384, test bus master 1,769,
register port 1,593, address generator 834, two background generators 652
each, exporter 748 with compressor 363, repair unit 346.

Verification (`make test`, `make formal`, `make coverage`, `make mutants`):

| Check | Result |
|---|---|
| Top-level tests, test and chip tables | all pass |
| Sequencer bench, model and decoder self-checks | all pass |
| Formal: CAM queue, order, records (unbounded), CAM reachability (BMC depth 24), exporter framing and progress (unbounded), exporter reachability (BMC depth 36) | 7 of 7 proved |
| Line, branch and cover-point coverage of `rtl/` | 99.5% lines, 99.0% branches, 57 of 57 cover points; exclusions with reasons in `dv/coverage/exclusions.txt` |
| Mutants (deliberate test bugs) | 28 killed, 1 proved equivalent by eqy, 1 waived with its reason |

## Known issues

- The controller is 31,834 cells against the target of under 30,000
  (`make synth`, first synthesis). The comparator (5,448 against a guide of
  3,000 shared with the bus master), the analyzer (5,886 against 4,500 with
  the repair unit) and the sequencer (4,384 against 3,500) are over their
  guides. Timing is met with 8 ns of slack, so the second attempt will trade
  the comparator's second register stage and the duplicated background
  generators for area.
- The controller's place and route (`make pnr-controller`) has not finished,
  and the gate-level run of the synthesized netlist from unknown values in
  Icarus has not been run. After global route the analyzer's store update
  (24 logic levels in `cm_mbist_bira_mr`) has only +1.4 ns of slack and needs
  another stage before it grows. Register files without reset map to flops
  with a tied reset, which adds about 5,300 tie cells in the layout.
- Two meeting rules of the interface have no test yet: a configuration write
  and an ABORT write meeting the start pin edge, and a transfer held across a
  controller reset by a master outside that reset.
- The reference model cannot predict retention faults whose decay depends on
  stalls of the test (a CAM held full by a slow receiver), so retention
  faults are tested only where the CAM stays below its limit.
- Mutant M17 (reset value of the CAM's drop flag) is waived as equivalent:
  no operation reaches the CAM in the first cycle after reset. It is not
  proved by eqy, because the equivalence holds only with the comparator in
  front of the CAM.
- The formal checkers of `dv/formal` are concurrent SVA, but they are not
  yet bound into the Verilator benches of `make test`, so the simulation
  twins of the proved properties do not run in CI. Export progress is proved
  for widths up to 64 bits only; at 256 bits the unbounded proof did not
  finish in 40 minutes.
- The dictionary analyzer resolves dense fault-analysis maps only partly
  (two failing IOs of one word share one read mask); this is reported by
  `make ratio` and not a pass criterion.
