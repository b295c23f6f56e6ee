# Cornelian-MBIST

Cornelian-MBIST is a memory built-in self-test, diagnosis and repair
controller in SystemVerilog. One controller serves up to 32 SRAMs of 256 to
16K words and 8 to 256 bits, each behind its own collar on a shared test bus.
It runs March tests, accumulates failing reads in a syndrome CAM, compresses
Hamming syndromes, exports diagnosis records on a 4-bit stream, and repairs
each memory with two spare rows and two spare IO columns. The target is
IHP SG13G2 at 64 MHz. Its companion, the repair-fuse controller
`cm_fuse_top`, keeps the repairs in a one-time-programmable fuse macro and
restores them at every power-up. Each block is usable alone. The first two
diagrams show their units, and the third shows how the chip joins them.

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

```
        tester / CPU (APB4)                     tester / CPU (APB4)
               |                                        |
  +------------v-----------+   signature (id,    +------v-----------------+
  |  cm_mbist_top          |   status, repair)   |  cm_fuse_top           |
  |                        |-------------------->|  capture into image    |
  |  fuse port (load the   |<--------------------|  repair output         |
  |  collars' repairs)     |   repair (id, value)|  load done / load ok --+--> chip
  +-----+------------------+                     +--+---------------^-----+
        | test bus                                  |               |
  collars and SRAMs                         fuse macro       dist_req_i from the
  (collar resets) ----------------------------------------->  release of every collar
                                                             and MBIST reset
```

The two blocks share the clock and may be reset apart. The MBIST offers a
signature for every memory that it repaired, and the fuse controller
captures it into its image. PROGRAM appends the changed entries to the fuse
macro as one session. At power-up the fuse controller loads every session and
sends each memory's repair to the MBIST's fuse port, which loads the collars
once no run is under way. The chip raises `dist_req_i` at the release of
every collar reset and of the MBIST reset, so that a repair lost to such a
reset is sent again.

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

## Release 1.1

Release 1.1 adds the repair-fuse controller to release 1.0 of the MBIST:

- The fuse controller `cm_fuse_top` with its chip fuse table
  `cm_fuse_chip_pkg`, and the repair value package `cm_repair_pkg` that both
  blocks import. The MBIST's RTL changed only where its repair value type
  now comes from that package, with the same fields and widths.
- The fuse controller's specification and interface, its design review
  rows and test plan in `doc/`, and its register header `sw/cm_fuse_regs.h`.
- Its Verilator testbench with reference model and fuse macro model, top-level
  tests on four builds, a system bench with the MBIST, formal proofs of the
  macro sequencer's programming rules, coverage in `make coverage`, 30 deliberate test bugs in
  `make mutants`, and gate-level runs of its netlist.
- Its synthesis and layout (`make synth-fuse`, `make pnr-fuse`).
- One test runner shared by the MBIST, fuse and system benches.

Release 1.0 held the MBIST controller `cm_mbist_top`, the collar
`cm_mbist_collar` and the bus stage `cm_mbist_tbus_stage` with the chip's
memory table, their documents, testbench, proofs, deliberate test bugs,
gate-level runs and flow configuration.

Every feature of both specifications is built and tested at the top level.
The figures below were measured on this release. The budgets that it misses
and the rules that its tests cover only in part are listed under known
issues.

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
runs of the test table, the sequencer bench, the analyzer's coverage maps,
the fuse controller's builds and the system bench are instrumented, so `make
coverage` reports on their data. Mutant benches
are built at `-O1` with ccache, which `.ci/run` installs. Synthesis, layout, the
gate-level runs and `make formal-wide` are release checks outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the controller, collar, bus stage and fuse controller builds |
| `make elab` | Yosys elaboration: no latch outside the clock gate and the register file, no loop, undriven or multiply driven net |
| `make test` | Top-level tests on the test and chip tables with the formal checkers bound, sequencer bench, model and decoder checks, register header checks, compression ratio, analyzer bench, the fuse controller's model check and top-level tests, and the system tests |
| `make fuse-test` | The fuse controller's model self-check and its top-level tests on four builds (chip table at the chip's timing, chip table with short pulses, a test table with absent memories, an array of 256 fuses), not instrumented |
| `make sys-test` | System tests of the MBIST, the fuse controller, collars and macro models |
| `make ratio` | Compression ratio R on three 128 Kb memories |
| `make bira` | Analyzer bench with 10,000 random fault maps and the repair rate |
| `make formal` | SymbiYosys proofs of the CAM, the exporter, the register file and the fuse controller's programming rules and load bound |
| `make formal-wide` | The exporter's progress proof at the full width, about 75 minutes, outside CI |
| `make coverage` | Line, branch and cover-point coverage of the MBIST and of the fuse controller, each block on its own, reported on the instrumented runs of `make test` when their data is current, and after running them otherwise |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make synth` | Synthesis and timing of the controller, a 256-bit collar and the fuse controller (`make synth-fuse` alone) |
| `make pnr-controller`, `make pnr-collar`, `make pnr-tbus_stage`, `make pnr-tbus_stage_req`, `make pnr-fuse` | Layout of each block at both corners, the bus stage return-only as the chip uses it and with its request registers |
| `make gl-test`, `make gl-test-fuse` | The synthesized controller or fuse controller netlist in its Verilator harness (after `make synth-controller` or `make synth-fuse`) |
| `make gl-x`, `make gl-x-fuse` | The same netlist in Icarus from unknown state, with every control output checked in and after reset |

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

The synthesis and layout figures below were measured with the test bus
budgets of interface sections 3.3 and 3.4 in `syn/cm_mbist.sdc`, which give
the controller, each collar and each bus stage its own share of the
return channel and of the selection and request path, and with a minimum
input delay of 0 on every port.

Synthesis on IHP SG13G2 (`make synth`, slow corner, before placement). The
counts are the synthesized netlist's and include the buffers of synthesis,
which the flow removes at floorplan.

| Block | Cells | Without buffers | Area | Target | Worst setup slack at 15.6 ns |
|---|---|---|---|---|---|
| Controller `cm_mbist_top` | 28,416 | 25,416 | 596,000 um2 | under 30,000 cells | +1.93 ns |
| Collar at W = 256 | 1,057 | 725 | 15,900 um2 | under 1,500 cells | +0.39 ns |

The worst setup paths before placement are the test bus budgets: in the
controller from `tbus_rdata_i` through the comparator into its syndrome
register (0.67 ns of its 2.6 ns), in the collar from the macro's read data
to the return output (0.21 ns of its 0.6 ns).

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
| Sequencer with store and ROM | 3,715 | 3,800 | +8.74 ns |
| Address and write-data generators | 1,483 | 1,700 | +10.75 ns |
| Test bus master, comparator and expected-data generator | 6,880 | 7,000 | +1.93 ns |
| CAM with payload store | 9,003 | 9,300 | +11.59 ns |
| Compressor and exporter | 1,109 | 1,200 | +8.66 ns |
| Analyzer with queue, and repair unit | 4,905 | 5,000 | +10.47 ns |

Layout (`make pnr-<block>`, OpenROAD flow, slow and fast corners, setup
slack to flops, clock gate enables and outputs):

| Block | Cells | Core area | Setup slack slow / fast | Hold slack slow / fast | Unrouted nets | Router DRC violations |
|---|---|---|---|---|---|---|
| Controller | 33,902 | 1,313,380 um2 (53.7%) | +0.05 / +1.59 ns | +0.43 / +0.17 ns | 0 | 0 |
| Collar at W = 256 | 2,805 | 228,386 um2 (12.7%) | +0.08 / +0.39 ns | +0.27 / +0.11 ns | 0 | 0 |
| Bus stage, return-only (`tbus_stage`) | 1,108 | 127,745 um2 (17.4%) | +0.71 / +0.76 ns | +0.02 / +0.01 ns | 0 | 0 |
| Bus stage with request registers (`tbus_stage_req`) | 2,309 | 127,745 um2 (36.1%) | +2.03 / +2.37 ns | +0.30 / +0.12 ns | 0 | 0 |

The controller's layout was run before its register port took the reset
pin as an input that only its assertions read. That input adds no cell:
the synthesized netlists of `make synth-controller` before and after it are
identical once flattened, so the layout was not run again. The fuse
controller's layout is of the current design.

The test bus paths of each block against their budgets at the slow corner,
as the layout check measures them, are listed below.

| Block | Path | Needs | Budget |
|---|---|---|---|
| Controller | `tbus_rdata_i` to its registers | 2.55 ns | 2.6 ns |
| Controller | Registers to `tbus_sel_o`, `tbus_req_o` | 1.89 ns | 3.0 ns |
| Collar | `ret_i` to `ret_o` | 0.49 ns | 0.6 ns |
| Collar | `mem_rdata_i` to `ret_o` | 0.52 ns | 0.6 ns |
| Collar | `mem_rdata_i` to `func_rdata_o` | 0.37 ns | 0.6 ns |
| Collar | `tbus_sel_i`, `tbus_req_i` to `mem_*` | 1.83 ns | 2.0 ns |
| Collar | `func_*` to `mem_*` | 0.60 ns | 2.0 ns |
| Collar | Read enable register to `ret_o` | 2.80 ns | 6.6 ns |
| Bus stage, return-only | `ret_i` to its register | 0.65 ns | 2.6 ns |
| Bus stage, return-only | Register to `ret_o` | 0.98 ns | 6.0 ns |
| Bus stage, return-only | `sel_i`, `req_i` to `sel_o`, `req_o` | 0.09 ns | 0.8 ns |
| Bus stage with request registers | `ret_i` to its register | 0.58 ns | 2.6 ns |
| Bus stage with request registers | Register to `ret_o` | 1.03 ns | 6.0 ns |

The worst hold slack of each kind of path at the fast corner is listed
below, from the same layouts and `make pnr-fuse`.

| Block | Input to flop | Flop to flop | Flop to output | Input to output |
|---|---|---|---|---|
| Controller | +0.37 ns | +0.17 ns | +0.77 ns | none |
| Collar | +0.25 ns | +0.12 ns | +0.39 ns | +0.11 ns (`mem_rdata_i` to `func_rdata_o`) |
| Bus stage, return-only | +0.13 ns | +0.13 ns | +0.34 ns | +0.01 ns (`req_i` to `req_o`) |
| Bus stage with request registers | +0.12 ns | +0.13 ns | +0.36 ns | none |
| Fuse controller | +0.27 ns | +0.19 ns | +0.61 ns | +1.06 ns (`pwrite_i` to `sig_ready_o`) |

With a minimum input delay of 0, every input that reaches a flop needs hold
delay at the fast corner. In the controller the hold buffers on
`tbus_rdata_i` take most of its 2.6 ns, so its worst setup path at the slow
corner runs from `tbus_rdata_i` into the comparator's syndrome register.
The collar and the bus stages are laid out with a hold margin of 0, because
their feed-throughs are timed from the clock edge at both ends and a margin
would pad each of their 256 return bits, and the bus stages let the resizer add buffers up to 60% of their instances
(`syn/cm_hold_buffers.tcl`), since each of their registered inputs takes
one. The collar's pins of each data bit are placed side by side
(`syn/cm_collar_pins.tcl`), which keeps the return feed-through within its
0.6 ns.

The layout cell counts include tap cells, clock tree, hold and placement
buffers. The collar's die is set by its 1,900 pins. The controller's paths
into the payload latches borrow 0.96 ns of the time that a latch allows at
the slow corner and leave 6.65 ns unused. Its global route sees less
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
their reset values once the internal reset is active and are known after
it: it passes. `GL_NETLIST` selects another netlist. Both runs also pass
on the routed netlist of `make pnr-controller` (`6_final.v`), with the same
cycle and check counts.

Verification of the MBIST (`make test`, `make formal`, `make formal-wide`,
`make coverage`, `make mutants`):

| Check | Result |
|---|---|
| Top-level tests, test table and chip table (`make test`), with the CAM and exporter checkers of the formal proofs bound into every simulation | 140 of 140 and 12 of 12 pass, no bound property fired |
| Sequencer bench, model self-check, diagnosis self-check, macro model check, register header in C and C++ (`make test`) | 31 of 31 pass, 335 and 1,362 checks without a failure, 4 of 4 pass, 139 checks twice without a failure |
| Analyzer bench (`make bira`) | 28 of 28 pass |
| Formal (`make formal`): CAM queue, order and records at 16 entries (k-induction, unbounded), CAM reachability (BMC depth 24), exporter framing for widths up to 256 bits and progress for widths up to 128 bits (PDR, unbounded), exporter reachability (BMC depth 36), latch register file against its flop twin at 4 x 8 bits (BMC depth 40, 20 clock cycles) | 8 of 8 proved |
| Exporter progress at the full width of 256 bits (`make formal-wide`, PDR, unbounded, outside CI, run for release 1.0 and not again) | Proved in 4,520 s |
| Line, branch and cover-point coverage of the MBIST RTL (`make coverage`) | 99.5% lines, 99.1% branches, 57 of 57 cover points; exclusions with reasons in `dv/coverage/exclusions.txt` |
| Mutants, deliberate test bugs (`make mutants`) | 28 killed, 1 proved equivalent by eqy, 1 waived with its reason |

### Repair-fuse controller

The figures of the repair-fuse controller are listed below with their
targets. The load and capture figures are printed by the named tests of
`make test` (fuse controller builds, Verilator seed 7), and the session
lengths by the model self-check in `make test`.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Power-up load of a full 2,048-bit array with 32 repairs, distributed into an always-ready receiver, at the chip's timing (reset release to `load_done_o`) | 4,173 cycles | at most 6,400 | `make test`, `gl_load_time` |
| The same for the worst layout of the format, 49 data sessions of 41 bits | 4,651 cycles | at most 6,400 | `make test`, `gl_load_time_worst` |
| Capture with signature valid held | 2 cycles per signature | at most 4 | `make test`, `capture_rate` |
| Image window read or IMAGE_HI write under signatures held valid back to back | at most 4 wait states (666 reads, 51 writes on the short-pulse build) | 1 to 6 | `make test`, `image_read_under_captures` |
| Session length, all four spares used, for 1, 4 and 32 repaired memories of the chip table | 63, 162 and 1,266 bits, against 1,536 bits of the uncompressed image | fits in 2,048 | `make test`, model self-check |
| Synthesis, slow corner, before placement | 9,350 cells (8,537 without synthesis buffers), worst setup slack +4.87 ns at 15.6 ns | under 6,000 cells | `make synth-fuse` |
| Layout at 15.6 ns | every net routed, no router DRC violation, setup +1.41 / +4.52 ns and hold +0.47 / +0.19 ns at the slow / fast corner | every net routed, no DRC violation, no negative slack | `make pnr-fuse` |

The load figures of release 1.1 are measured from the release of the reset
that starts the load. The figures given before it (4,185 and 4,813 cycles)
counted from the release of the reset before it, a few cycles earlier, and
the load's word reads took a cycle more (design review section 11).

Cells per unit of the fuse controller (`make synth-fuse`), before and after
the second area attempt, and now. The first column is the first measurement,
before any area work. The attempt put the register port's timing, staging and
address registers, the distributor's payload, the controller's pointer, end,
job and status registers and most of the encoder's and decoder's registers
behind clock gates, moved pass-through nets around the controller, dropped
the decoder's word counter and shortened the encoder's length register. The
flow's mapping moves a unit by up to a few hundred cells when any other unit
changes, chiefly the image, whose 32 x 48 latch register file and read
multiplexer take about 2,600 of its cells. The last column is the current
design, in which the controller holds the capture join for a window read
that waited. The controller, the only unit whose RTL changed, grew by 37
cells. The other units moved by the mapping alone, the image by 329 cells
down.

| Unit | First measurement | After the second attempt | Now | Worst setup slack now |
|---|---|---|---|---|
| Register port | 1,091 | 941 | 891 | +5.86 ns |
| Controller | 2,211 | 1,977 | 1,983 | +6.87 ns |
| Repair image | 4,380 | 4,122 | 4,296 | +5.90 ns |
| Session encoder | 871 | 743 | 757 | +6.67 ns |
| Session decoder | 923 | 682 | 685 | +10.27 ns |
| Macro sequencer | 597 | 608 | 587 | +9.27 ns |
| Distributor | 197 | 133 | 133 | +6.41 ns |
| Top level | 18 | 18 | 18 | |
| Total | 10,288 | 9,224 | 9,350 | +4.87 ns |

The encoder and decoder never run at once. Holding their CRC registers, bit
cursors and field-width lookups once in a shared datapath would save at most
about 77 cells of the synthesized netlist, so it would not close the gap
either. Such a datapath also crosses the architecture's unit boundary and
was not built.

Layout of the fuse controller (`make pnr-fuse`, OpenROAD flow, slow and fast
corners, separate minimum and maximum delays on every port, the fuse macro
outside the block):

| Block | Cells | Core area | Setup slack slow / fast | Hold slack slow / fast | Unrouted nets | Router DRC violations |
|---|---|---|---|---|---|---|
| Fuse controller | 10,829 | 580,593 um2 (35.8%) | +1.41 / +4.52 ns | +0.47 / +0.19 ns | 0 | 0 |

The layout cell count includes tap cells, clock tree, hold and timing repair
buffers. The first attempt, at 40% utilization with the flow's default layer
capacity, still had about 15,000 router violations after the first routing
pass and was stopped. The second, with the controller's layer capacity
(`syn/cm_fastroute.tcl`), 30% utilization and a placement density of 0.45,
routes clean. Its worst setup path at the slow corner runs from
`penable_i` through the image's read address into the capture's write
flag. Its paths into the image's latches leave 6.28 ns of the time that a
latch allows unused at the slow corner. The timing exceptions are the false
paths of `rst_ni`, `dist_req_i` and `fuse_supply_ok_i`, each of which feeds
only two-flop synchronizers, an asynchronous reset or, for `rst_ni`, the
gate of the fuse macro's strobe, pulse and enable, with their reasons in
`syn/cm_mbist.sdc`.

Gate-level runs of the fuse controller: `make gl-test-fuse` runs the netlist
of `make synth-fuse` in the fuse controller's Verilator harness, rebuilt from
the cells' Liberty functions as the controller's is. Its test
`gl_fuse_load_program` loads a pre-programmed array of three sessions,
checks the load and its distribution, programs one session (233 bits, 116
pulses) and loads again, every step against the reference model. The chip
build's load and program tests run on the netlist as well. All 7 pass.
`make gl-x-fuse` simulates the same netlist in Icarus from unknown state:
the macro's strobe, program enable and pulse are low from the first cycle
of reset, the handshakes, status, margin select and the other control
outputs once the internal reset is active, and all are known after it (12
outputs): it passes. Both also pass on the routed netlist of `make
pnr-fuse` (`6_final.v`, through `GL_FUSE_NETLIST`), with the same cycle and
check counts.

Verification of the fuse controller (`make test`, `make formal`, `make
coverage`, `make mutants`):

| Check | Result |
|---|---|
| Model self-check: CRC of every blank body, encode and decode round trips, loads and programs of hand-built arrays against an independent computation | 57 of 57 groups pass |
| Top-level tests on the chip build, the short-pulse build, the test-table build and the build with an array of 256 fuses, with the formal checkers bound | 8 of 8, 61 of 61, 57 of 57 and 10 of 10 pass, no bound property fired |
| System tests of the MBIST, the fuse controller, collars and macro models | 7 of 7 pass |
| Register header in C and C++ | 168 checks without a failure |
| Formal (`make formal`): macro sequencer at 64 fuses with every input and timing register free, every pulse inside a PROGRAM to a requested bit in the requester's window, with program enable held for its setup, the supply good, its exact width, and no strobe, pulse or enable in reset, together with the sequencer's own 41 assertions (k-induction, unbounded); macro sequencer reachability (cover, depth 24); whole controller reachability, a pulse and the load's end (cover, depth 70) | 3 of 3 proved (2 s, 9 s, 146 s) |
| Whole controller at 64 fuses: every pulse only while a PROGRAM runs, inside the window of the session or filler being programmed, which lies above the append pointer and inside the array (PDR, unbounded, `cm_fuse_top:range`) | Proved in 765 s of its 900 s limit in a `make formal` of the current state. The same proof ended undecided at its limit in both CI runs of that state, so it stays listed (known issues). Before the fix of design review finding H3 it found that fault's trace in 136 s |
| Load bound at 64 fuses: `load_done_o` within 164 cycles of the reset release for any fuse contents (BMC, depth 171, `cm_fuse_top:load`) | Not decided within its limit of 300 s (known issues). The chip's budget of 6,400 cycles runs as an assertion in every fuse build |
| Line, branch and cover-point coverage of the fuse controller's RTL (`make coverage`) | 100.0% lines (1,325), 100.0% branches (537), 62 of 62 cover points, with the exclusions and their reasons in `dv/coverage/exclusions.txt` (one cover point that no input sequence reaches) |
| Deliberate test bugs of the fuse controller (`make mutants`) | 28 killed, 1 proved equivalent by eqy (M35), 2 waived as equivalent with their reasons (M43, M63) |

Rows M51, M54 and M56 of the mutant table left it because the area work
rewrote their lines, and M62 to M64 were drawn for the same units. Row M61
left it when the fuse controller's handshake gate was rewritten, and M65 was
drawn for the same unit. M66 was drawn for the controller's hold of the
capture join.

### CI run time

`.ci/run` on a clean clone of the current state with an empty HOME passed
on this 8-core machine in 1,215 s (20 minutes) of wall time, with no layout
beside it. Its `make test` ran 305 of 305 runs in 211 s (1,122 s of CPU
time). The same run restricted to two cores (`taskset -c 0,1`) passed in
2,623 s (44 minutes), with `make test` in 709 s. In both runs the range
proof of the fuse controller ended undecided at its limit.

## Known issues

None of the issues below can corrupt a repair, lose or duplicate a record,
lose a fused session, blow a fuse where it must not, or hang a run or a
sequence.

- The return channel's budget leaves 6.0 ns from the clock edge for a
  macro's read data to reach its collar. The kit's own SRAM macros take
  7.3 ns (1,024 x 64) to 9.0 ns (2,048 x 64) at the slow corner, so with
  such macros a memory of latency 1 does not fit a segment of eight
  collars. The chip must use faster macros for those memories or a
  different placement of stages, with a memory table to match.
- The gate that keeps the fuse macro's strobe, pulse and enable low until
  the internal reset releases (design review finding K1) is checked by the
  assertion `a_macro_quiet_in_reset` in zero-delay simulation only. The
  short pulse that it prevents needs annotated reset-net delays, which no
  run here has.
- The hold time of a macro's inputs after the collar's `mem_*` outputs is
  not checked by any block run and is left to the chip's timing (interface
  section 3.3).
- After power-up the handshake outputs of both blocks are undefined until
  their internal reset first asserts, so the blocks around them must be
  held in reset over those cycles (interface section 2, fuse interface
  section 2.1). The harnesses count nothing before that edge.
- The fuse harness compares load results and repair values that appear in
  the two cycles between the reset pin's fall and the internal reset's
  assertion against the reference model, although the fuse specification
  (section 8.2) leaves a read cut in those cycles undefined. No test meets
  this case on its fixed seed, but another seed could report a false
  failure.

- The repair-fuse controller synthesizes to 9,350 cells against its budget
  of under 6,000 (`make synth-fuse`). Two area attempts took it from 10,288
  to 9,224, and the current design maps to 9,350. The image alone takes
  4,296, of which about 2,600 are the 32 x 48 latch register file and its
  read multiplexer that the architecture places there.
- Two proofs of the fuse controller are not decided reliably within their
  limits. The load bound (`cm_fuse_top:load`, BMC to depth 171 at 64 fuses,
  300 s) does not decide within its limit. The whole controller's range rules
  (`cm_fuse_top:range`, PDR, 900 s) were proved in 765 s in one run of
  `make formal` and were not decided in the CI runs of the same state, in
  which the tests share the machine with the proof. Both run in every `make formal`, which reports an undecided result
  and does not fail for it, but fails when either finds a counterexample or
  does not run. The pulse rules
  are proved at the macro sequencer against the requester's window, the
  range checkers run as assertions in every fuse build and the system bench,
  and so does the load budget of 6,400 cycles. The load proof covers the
  power-up load only, not a LOAD command.
- The clock gates of the fuse controller's register port, controller and
  distributor registers (the shared `cm_gated_reg`) do not take
  `test_en_i`, so a scan test would not clock those registers through their
  gates. The register file and the encoder's and decoder's gates do take it.
- The fuse controller's repair output does not meet the 3 cycles from a
  transfer to the next offer of fuse interface section 4 while signatures
  arrive back to back. A capture's read of the old entry and its write of
  the new one each block a read of that entry, so a stream that rewrites
  the distributor's lowest pending entry keeps the distributor off the
  image's read port until the stream ends. When the distributor wants
  another entry, a cycle taken by a distribute request or by a window read
  after its hold can fall between two compares, and the offer then comes
  up to 6 cycles after the transfer. A probe, which is not in the suite,
  measured a gap of 2,002 cycles for a stream of 1,000 signatures to the
  lowest pending entry, and 5 (always-ready receiver) or 6 (stalling
  receiver) cycles with window reads and distribute requests. The newest
  value is still sent when the stream ends. No test in the suite checks
  the offer's bound under captures.
- The fuse controller's `sig_ready_o` depends on `sig_valid_i` and on the
  APB select and address of the same cycle, through the arbitration between
  a signature and an image window write. The path from `paddr_i` to
  `sig_ready_o` meets timing in `make synth-fuse` and `make pnr-fuse`, but
  the integration must budget it.
- Fuse mutants M43 (reset value of the register port's start flag) and M63
  (reset value of the decoder's error flag, which every pass clears before
  the controller reads it) are waived as equivalent. eqy cannot prove either
  at the unit level.
- The fuse cover point `c_records_saturate` is excluded: RECORDS clears at
  every load and an array of 2,048 fuses holds at most 223 records, below
  the field's 255. SESSIONS cannot saturate for the same reason.
- A reset of the fuse controller alone brings back the fused value of a
  memory whose newer repair was captured but not yet programmed. The chip
  must reset both blocks together or run the MBIST again
  (`sys_fuse_reset_rerun`).
- A session cut in its body by a reset or a supply loss fails its CRC at
  every later load, so `load_ok_o` stays low although no repair is lost. A
  stray fuse in the length bit of weight 1,024 at a header position makes
  every filler there at least 1,024 bits long. A marker or needed length
  fuse of a header that never programs ends programming at that position
  for good. Every later PROGRAM fails there and closes the array, so no
  later repair can be fused, although the rest of the array may be blank.
- The fuse controller's test plan lists the rules that its tests cover only
  in part in its gaps section: ARRAY_BITS is built at 2,048 and 256 only,
  `test_en_i` is raised only while the block is idle, a session longer than
  2,047 bits cannot be built from any table, and STATUS.SEQ is never read as
  2 in a PROGRAM that ends with NOTHING or REFUSED.
- The fuse controller's formal checkers at the top level hold every pulse
  to the macro sequencer's window, whose upper end is not computed
  independently of the design.
- The proofs read the RTL with `SYNTHESIS` defined, so the units' own
  `CM_ASSERT` macros are empty in the CAM and exporter proofs, which prove
  their checker modules' properties. The macro sequencer's proof reads them.
- Mutant M17 (reset value of the CAM's drop flag) is waived as equivalent:
  no operation reaches the CAM in the first cycle after reset. It is not
  proved by eqy, because the equivalence holds only with the comparator in
  front of the CAM.
- The gate-level test of the MBIST runs one production scenario on two
  memories. A planted inversion in the comparator's width logic for widths
  that those two memories do not use was not caught by it.
- The test enable of the MBIST's latch-based register files and clock gates
  is tied low until the block has a scan enable, so a logic BIST would see
  the latches of never-written entries as unknown. With the enable high,
  every latch follows the register file's write data register.
- The CAM reserves F = D + 3 entries for reads in flight, one more than can
  be in flight, so it is marked full one entry early. This keeps the record
  sequence that the specification defines.
- The MBIST test plan lists the rules that are checked only in part in its
  section on gaps, among them a collar reset meeting the edge of a REPAIR
  and PART_CNT for a group cut with records still in the CAM.
- The dictionary analyzer resolves dense fault-analysis maps only partly
  (two failing IOs of one word share one read mask). This is reported by
  `make ratio` and is not a pass criterion.
- The counter saturation test of the MBIST loads the counters through a
  testbench backdoor and turns the assertions off for the one clock edge of
  each load, because the register's own hold assertion sees the load.
