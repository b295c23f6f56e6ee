.. ============================================================================
.. specification.rst : behaviour of the Cornelian-MBIST controller
.. ============================================================================

============================================
Cornelian-MBIST 1.1 controller specification
============================================

1 Design
========

Cornelian-MBIST is a memory built-in self-test, diagnosis and repair
controller. One controller (``cm_mbist_top``) serves up to 32 SRAMs, each
wrapped in a collar (``cm_mbist_collar``). Controller and collars are joined
by a shared test bus, with register stages (``cm_mbist_tbus_stage``) where the
chip needs them. The controller tests one memory at a time, in ascending
memory ID order.

The block runs on one clock at 64 MHz. Port names, the register map, the
test bus and all stream formats are given in the interface document
(Cornelian-MBIST interface, all sections). This document gives the behaviour.

The memories of the chip are described by a constant memory table, which is
a parameter of the controller and of every collar. Each entry holds the
fields below.

.. table:: Memory table entry

   ============ ======================================================
   Field        Meaning
   ============ ======================================================
   present      The entry describes a memory
   addr_bits    Address width A, 8 to 14 (256 to 16K words)
   col_bits     Column address width C, 0 to 3 (column mux 1 to 8)
   width        Data width W, 8 to 256
   latency      Read latency L of the macro, 1 to 3 cycles
   stages       Extra round-trip cycles S of bus stages, 0 to 3
   row_swap     Swap of logical row bits 0 and 1 in the row permutation
   row_xor      XOR mask of the row permutation
   col_xor      XOR mask of the column permutation
   ============ ======================================================

A logical address is ``{row, col}`` with the row in the upper A-C bits and
the column in the lower C bits. The physical row is the logical row with
bits 0 and 1 exchanged when row_swap is set, XORed with row_xor. The physical
column is the logical column XORed with col_xor. Diagnosis and repair always
use physical coordinates. The IO index (bit position in the word, 0 to W-1)
is the same in both views.

The round trip D of a memory is L + 2 + S cycles (3 to 8).

2 Test run
==========

2.1 Start and configuration
---------------------------

A run starts on a rising edge of the start pin or on a write of START to the
command register, in both cases only while the controller is idle. The run
configuration (mode, algorithm source, repair and spare enables, memory
enable mask, pause length) is sampled at start and holds for the run.

The two modes differ only in diagnosis. In fault-analysis mode, failing
reads of the main passes go to the syndrome CAM and the export stream. In
production mode nothing is exported. The algorithm source selects the
built-in March C- ROM or the microcode store independently of the mode. The
register reset values select production mode, the ROM, repair enabled and
every memory of the table, so a start pin pulse after reset runs the
production test.

When the microcode store is selected, the program is checked first (section
3.3). A malformed program ends the run at once with its error cause, done
set, go clear and no memory tested. An empty memory enable mask ends the run
with the error cause ``NO_MEMORY``, done set and go clear.

2.2 Phases of one memory
------------------------

For each memory in the enable mask, in ascending ID order, the controller
runs the phases below. The current memory and phase are visible in the
status register.

1. Select. The selection on the test bus names the memory with test mode set
   and the override at no repair. One idle bus cycle separates every change
   of the selection from the next access, in both directions.
2. Main passes. The algorithm runs once per background, B times, with
   B = ceil(log2(W)) + 1 (4 at W = 8, 9 at W = 256).
3. Spare passes. They run only when the main passes saw a failing read and
   repair or spare testing is enabled. Spare pass A runs the algorithm with
   all B backgrounds over the whole memory with override ``SPARE_A``. Spare
   pass B runs it with all B backgrounds over logical rows 0 to 3 only, with
   override ``SPARE_B``. Section 5.3 gives the placements. Together they read
   every cell of both spare rows and both spare columns under every
   background and every element of the algorithm.
4. Analysis. With repair enabled, the analyzer decides whether and how the
   memory can be repaired (section 8).
5. Repair. A repairable memory gets its repair value loaded into the collar
   by a repair load command.
6. Verify passes. After a repair load, the algorithm runs again with all B
   backgrounds over the whole memory with override ``FUNC``, that is through
   the repair just loaded. Any failing read makes the memory unrepairable.
7. Signature. When the memory needed repair (a failing main read with repair
   enabled), the repair signature is offered on the signature port and held
   until it is taken or the run is aborted.
8. Release. The memory's result is recorded and the selection returns to
   functional mode. Reads in flight retire, and the CAM and the export
   stream drain, at the end of every pass, before the next pass or the
   release.

A memory's result is one of the values below.

.. table:: Per-memory result

   ============ ====== ==================================================
   Result       Code   Condition
   ============ ====== ==================================================
   untested     0      Not in the mask, or not reached before an abort
   pass         1      No failing read in the main passes
   repaired     2      Failing main reads, repair loaded, verify passed
   fail         3      Failing main reads and no verified repair
   ============ ====== ==================================================

The run ends with done set. Go is set when no error occurred, the run was
not aborted, and every tested memory passed or was repaired.

3 Sequencer
===========

3.1 Operations
--------------

The sequencer issues at most one operation per cycle. An operation is a read
or a write of one address with a data polarity. Write data and expected read
data are the current background, inverted when the polarity is 1.

The March index of an element runs from 0 to N-1 for up order and from N-1
to 0 for down order, with N the number of addresses covered (the whole
memory, or 4 x 2^C addresses in spare pass B). With fast-column stepping the
index is the logical address. With fast-row stepping the low A-C index bits
are the row and the high C bits the column. In spare pass B the row takes
the low 2 index bits (fast row) or the bits above the column (fast column).

An element applies its operation list (1 to 8 reads and writes) to each
address in turn. Every operation carries the pass (background index), the
element number (counted from 0 over all elements of the algorithm, pause
elements included, at most 63) and, for reads, the read position (0 to 7,
the number of earlier reads at this address in this element).

3.2 Timing
----------

With the read credit high, operations follow each other with no idle cycle
inside an element, including reads and writes of one address and reads of
consecutive addresses. At most 2 idle cycles separate the last operation of
an element from the first operation of the next, and the same holds across
a background change. A pause element holds the bus idle for exactly the
programmed pause length, counted in cycles, in addition to that turnaround.

For a fault-free memory of N words, every pass of March C- takes at most
10N + 24 cycles from its first bus access to the first access of the next
pass, and the whole memory at most B(10N + 24) cycles from its first access
to the cycle in which its selection is released.

A read is issued only while the read credit is high. The reads in flight
in a cycle are the reads issued in earlier cycles that have not yet left the
comparator. Their number is at most D + 2, which is also their number in a
long run of reads, and the CAM rule of section 7.1 allows for F = D + 3 of
them. The credit is high while the entries of the CAM in use
plus the reads in flight are fewer than 16, and the summaries queued at the
analyzer plus the reads in flight are fewer than 12, so a fault-free run is
never held. While failing reads wait in the analyzer's queue or the CAM is
close to full, reads can be held, and the idle time this adds is not
bounded by the rules above. Holding a read holds every later operation.

A memory that fails its main passes with repair enabled takes at most
3B(10N + 24) + B(40 x 2^C + 24) cycles of passes, plus 512 cycles of
analysis and the time the signature waits for the fuse controller.

3.3 Algorithms and microcode
----------------------------

The built-in ROM holds March C- with 6 elements and 10N operations:
{up(w0); up(r0,w1); up(r1,w0); down(r0,w1); down(r1,w0); up(r0)}.
Elements with either order run up.

The microcode store holds 64 words of 5 bits. Each word is one of the codes
below; the interface document gives the bit layout.

.. table:: Microcode words

   ====== ================================================================
   Code   Meaning
   ====== ================================================================
   END    End of the program
   ELEM   Opens an element; arguments order (up, down), stepping (fast
          column, fast row) and pause
   READ   Read with the expected polarity in the argument
   WRITE  Write with the polarity in the argument
   ====== ================================================================

An element is an ELEM word followed by its READ and WRITE words, up to the
next ELEM or END word. An ELEM word with pause set is a pause element and has
no operations. The program is read from word 0, and the first word must be
ELEM or END. Argument bits that a code does not use are ignored. The check at
start scans from word 0 and reports the first fault it reaches as one of the
causes below, and the run does not start. A fault is reached at the word that
shows it, and reaching the end of the store without END is NO_END (so an ELEM
at word 63 gives NO_END). With a program fault the memory mask is not
checked.

.. table:: Program check

   ================= ===========================================================
   Cause             Condition
   ================= ===========================================================
   NO_END            No END word in the 64 words at an element boundary
   EMPTY_ELEM        An ELEM without pause followed by ELEM or END, or a READ or
                     WRITE before the first ELEM
   LONG_ELEM         More than 8 READ and WRITE words in one element
   PAUSE_IN_ELEM     A pause element followed by a READ or WRITE word
   ================= ===========================================================

A program of only END is legal and runs no operation. The check scans at
most 64 words, one per cycle. A store word written over APB is registered
and lands in the store one clock edge after the write takes effect at the
port, which is no later than the first word that the check reads in a run
started by a pin edge in the same cycle.

4 Data backgrounds
==================

Background 0 is solid (all zeros). Background k, for k from 1 to B-1, has
bit i equal to bit k-1 of i (0101..., 0011..., and so on). Bits at and above
W are zero and are not compared.

5 Test bus and collar
=====================

5.1 Protocol
------------

The test bus carries a selection (test enable, memory ID, override) and a
per-cycle request (command, logical address, data) from the controller, and
read data back. The controller registers both onto the bus. A collar is in
test mode while the selection has test enable set and names its memory ID.

A read request placed on the bus in cycle t is sampled by the macro at the
end of cycle t. Its data appears on the collar's return output L cycles
later and reaches the controller S cycles later again, where the
comparator's first register takes its syndrome.
A collar returns zero on every cycle except the one that carries the data of
its own test-mode read, so the return channel is the OR of all collars and
bus stages.

A repair load command (``REPAIR``) writes the 48-bit repair value from the
data field into the functional repair register of the collar named by the
selection, whether or not test enable is set.

5.2 Collar
----------

Outside test mode the macro is driven from the functional port, and its row
redundancy and IO-shift ports from the functional repair register. In test
mode the macro is driven from the test bus, functional accesses are
ignored, and the override drives the repair ports. The functional read data
is the macro output in both modes.

The functional repair register is written only by a repair load and cleared
only by the collar's own reset. Leaving test mode for any reason restores
the functional repair at once.

5.3 Overrides
-------------

The override selects the repair seen by the macro in test mode.

.. table:: Test-mode overrides

   ========= ==================================================================
   Override  Repair ports
   ========= ==================================================================
   NONE      No spare row, no IO shift
   SPARE_A   Spare rows 0 and 1 on the physical rows of logical rows 0 and 1;
             both IO shifts at position W-2 (IOs W-2, W-1 on spare columns
             W, W+1)
   SPARE_B   Spare rows 0 and 1 on the physical rows of logical rows 2 and 3;
             both IO shifts at position 0 (IO i on column i+2)
   FUNC      The functional repair register
   ========= ==================================================================

5.4 Repairable macro
--------------------

The collar expects a macro with W + 2 physical columns, the two spare
columns at W and W+1, and two spare rows. IO i reads and writes physical
column i + [io_en0 and i >= io_pos0] + [io_en1 and i >= io_pos1]. An access
to a physical row equal to row_row0 with row_en0 set uses spare row 0, and
else one equal to row_row1 with row_en1 set uses spare row 1. Row
comparison is on the physical row of the address.

6 Comparator
============

The comparator forms the Hamming syndrome, expected data XOR read data
masked to W bits, for every read. A read fails when its syndrome is not
zero. The read data is not registered before the comparator. Its first
stage registers the syndrome, formed from the bus and from expected data
that a data generator inside the comparator rebuilds from the operation's
background and polarity, and its second stage reduces it and forms the fail
summary. Every operation leaves the comparator in issue order, with its pass,
element, read position, physical row and column, element-end and pass-end
markers, fail flag and syndrome.

Every failing read also produces a fail summary for the analyzer, formed as
follows.

* Main passes: every failing IO; their count saturated at 3, and the two
  lowest of them.
* Spare passes on a row that holds a spare row (logical rows 0 and 1 in
  pass A, 2 and 3 in pass B): every failing IO, converted to its physical
  column; count and the two lowest columns, with the spare row index.
* Spare passes on other rows: only IOs W-2 and W-1, which read the spare
  columns; the positions are the spare columns W and W+1.
* Verify passes: no summary.

The summary does not depend on the analyzer's state, so it is the same
whatever the timing of the pipeline between comparator and analyzer. In the
spare passes a dead spare column behind a must-repair IO is therefore still
seen.

7 Diagnosis path
================

7.1 Syndrome accumulation
-------------------------

In fault-analysis mode, failing reads of the main passes enter a CAM of 16
entries keyed by memory ID, physical row and physical column. An entry
holds the pass, the element number, the read-position mask (one bit per
read of the element) and the OR of the syndromes of its reads. An entry is
open while its element is in progress at the CAM input and closes when the
element-end marker of that element reaches it. Only open entries match. A
failing read that matches an open entry merges into it, and a miss
allocates a new entry.

Let F be D + 3, one more than the most reads in flight for the memory
(section 3.2). The CAM is full
when its open entries reach 16 - F. A failing read that misses every open
entry and finds the CAM full closes the oldest open entry with the partial
flag set before it allocates. A read that hits an open entry merges and
never closes another entry. Closed entries are exported in closing order, and the entries
of one element close in allocation order when its end marker arrives. The
record sequence therefore depends only on the memory contents and the
algorithm. The read credit is low while the entries in use plus the reads
in flight reach 16.

Spare and verify passes never enter the CAM.

The syndromes and element tags of the entries, and the analyzer's summary
queue (section 8.1), are held in latch-based register files. Every flop of
the library has a reset pin, and a flop without reset needs a tie cell,
which makes it about twice the area of a latch. Write data is registered
at the end of the write cycle and enters the entry's latches in the first
half of the next cycle, so a read in the cycle after a write returns the
new data. A read of the entry that is written in the same cycle is not
supported and is flagged by an assertion. The CAM reads only closed
entries, and the queue reads only its head while the head is valid. The
latches have no reset, and each reader keeps valid bits of its own. With
the register file's test enable high, every latch follows the write data
register, so a scan test sees no unknown value from an entry that was
never written.

7.2 Syndrome compressor
-----------------------

The syndrome of a record is coded as ceil(W/8) symbols of 8 bits, symbol 0
first (bits 7 to 0). Bits above W in the last symbol are zero.

.. table:: Symbol codes

   ================ ============ ===================================
   Symbol           Code length  Code, first bit sent first
   ================ ============ ===================================
   all zero         1            ``0``
   one bit set      5            ``1``, ``0``, bit position p[0..2]
   any other value  10           ``1``, ``1``, symbol bits s[0..7]
   ================ ============ ===================================

7.3 Records and groups
----------------------

Records are sent in groups, one group for each element that has records.
A group is an element marker followed by the fault records of that element
in export order, then zero bits to the next nibble boundary. Every field is
sent least significant bit first. Field widths follow the memory (row
A-C bits, column C bits, mask equal to the element's read count R). The
interface document gives the layouts and the stream framing.

A group ends after the element's last record, known once the element has
closed. Valid may stay low between records inside a group. A controller
reset or an abort cuts the group in flight, which then has no last flag.

7.4 Compression ratio
---------------------

The compression ratio R is compressed bits over original bits. For address
and March syndrome, the original is, for every failing read, the address
(A bits) plus the March syndrome of the whole test (one bit per read of the
test at that address, R_total = reads per address x B). The compressed
count is every bit of the stream (markers, type bits, partial flags,
addresses, masks and padding) except the compressed syndromes. For Hamming
syndromes, the original is W bits per fault record and the compressed count
is the compressed syndrome bits.

R is measured on memories of 2K x 64, 1K x 128 and 512 x 256 (col_bits 1,
no permutation) with 100, 250 and 500 faults drawn from fixed seeds. Each
fault sits at a distinct random cell. Fault types are drawn with equal
weight from stuck-at 0, stuck-at 1, transition up, transition down, and
idempotent, inversion and state coupling with the aggressor in a random
cell of the same word row. R is reported for March C- and for the
fault-analysis program (section 9).

7.5 Export progress
-------------------

While the receiver holds exp_ready high, the exporter takes a fault record
from the CAM within T(W) cycles of the record being offered, where W is the
width of the memory under test. T(W) is the time the stream needs, at one
nibble per cycle, to send a group marker and the longest record of that
width. That record has the type and partial bits, a 14-bit address, an
8-bit read mask and a 10-bit raw code for every symbol, which is the
compressor's worst case.

::

   T(W) = ceil((19 + 2 + 14 + 8 + 10 x ceil(W/8)) / 4)

Bits of earlier items that are still in the exporter do not lengthen the
wait, because a record is taken as soon as its last symbol code is formed,
before its own bits have been sent. With exp_ready held high, the last
nibble of a group is sent at most 5 cycles after the CAM's group end is
taken.

The table below gives T(W) for the widths of the proofs and for the widest
memory, together with the tighter bound that the progress proof
establishes for the design, 11 cycles plus 2.5 cycles for every symbol
after the first, rounded up.

.. table:: Record wait bound

   ===== ======= ====== ============
   W     Symbols T(W)   Proved bound
   ===== ======= ====== ============
   8     1       14     11
   32    4       21     19
   64    8       31     29
   256   32      91     not proved
   ===== ======= ====== ============

8 Redundancy analysis and repair
================================

8.1 Main passes
-----------------

With repair enabled, the analyzer works on the fail summaries of the main
passes, per memory, with rows as physical rows and columns as IOs. It
assumes two good spare rows and two good spare columns. A new cell is a
failing (row, IO) not already stored and not on a must-repair line.

* A summary with three or more failing IOs marks its row must-repair. This
  gives the same result as counting only new IOs, because a row that fails
  on a must-repair column and on two other IOs, or on both must-repair
  columns and one other IO, exceeds the spare columns left under the next
  rule anyway.
* Otherwise, cells on must-repair columns are dropped, and the new cells
  are added to the row and column counters before anything is stored. A row whose count would exceed the spare columns not
  yet assigned becomes must-repair, and a column against the spare rows
  likewise. The rule is applied until nothing changes.
* Whenever a line becomes must-repair, on either path, every stored row
  and column is checked again against the new limits, until nothing
  changes. The cells of every must-repair line leave the store. More
  must-repair rows than spare rows, or columns than spare columns, make the
  memory unrepairable.
* Only the remaining new cells are stored. The store holds 8 cells, and a
  remaining cell that finds it full makes the memory unrepairable.

Fail summaries wait in a queue of 12 entries (the most reads in flight
plus one), and the read credit is held as section 3.2 states. The oldest
entry is held in a register, so a summary is examined two cycles after it
enters the queue at the earliest, and one summary can be examined per cycle.
A re-check examines one store slot per cycle, and each slot is read one
cycle before it is examined.

8.2 Spare passes
----------------

Each spare records up to two failing positions and an overflow flag. A
spare with overflow is bad. A spare row records physical bit columns (0 to
W+1), taken from summaries with the spare-row flag. A spare column records
physical rows, taken from summaries without the flag whose positions are W
(spare column 0) or W+1 (spare column 1). A failing cell at a crossing of a
spare row and a spare column is therefore recorded only on the spare row,
as position W or W+1.

8.3 Allocation
--------------

After the spare passes, the must-repair rule runs again over the store with
the spares that are not bad. Store order is slot order: a new cell takes the
lowest free of the 8 slots (of two new cells of one summary, the lower IO
first), and a cell that leaves the store frees its slot.

Candidates are tried until one succeeds, in three nested loops, outermost
first.

1. Kind sequence: every order of the row and column spares left after the
   must-repair lines, as RRCC, RCRC, RCCR, CRRC, CRCR, CCRR restricted to
   the counts left.
2. Row order: (0, 1), then (1, 0) when both spare rows are good and at most
   one row is must-repair; otherwise the good spare rows.
3. Column order: likewise for the spare columns.

In each candidate the steps below are taken.

* Two must-repair rows take spare rows 0 and 1, the lower row on spare row
  0, and one takes the first spare row of the row order. Must-repair columns
  likewise.
* The walk then takes, one per step, the first pending item of this list:
  store slots 0 to 7, then the positions of spare row 0, spare row 1, spare
  column 0 and spare column 1, each in recording order (first failure first,
  the lower position first within one summary). A position is pending once
  its spare is used.
* A cell is covered by a used spare row on its row or a used spare column on
  its IO, a spare-row position c < W by a used spare column on IO c, and a
  spare-column position r by a used spare row on row r. Positions W and W+1
  are passed over.
* An uncovered item takes the next kind of the sequence and the first unused
  spare of that kind in the order: a spare row on the cell's row or row r,
  or a spare column on the cell's IO or IO c. The candidate fails when no
  kind is left, a spare-row position gets a row, or a spare-column position
  gets a column.
* With nothing pending, the candidate fails if a used spare row has position
  W and spare column 0 is used, or W+1 and spare column 1 is used. Otherwise
  it succeeds and its spares give the repair.

Spares left over stay unused. When no candidate succeeds, the memory is
unrepairable. The analysis takes at most 512 cycles.

The analyzer's result gives, for each spare row k, whether it is used and
the physical row it replaces, for each spare column k, whether it is used
and the IO the walk gave it, and the bad spares (bit 0 spare row 0, bit 1
spare row 1, bit 2 spare column 0, bit 3 spare column 1, set when the
record overflowed).

8.4 Repair value and signature
------------------------------

Spare row k on row R sets row_en[k] and row[k] = R. The IO shifts are set
from the column spares used, as follows, with W the width.

.. table:: IO shift encoding

   ================================= ========================================
   Column spares used                io_en, io_pos[0], io_pos[1]
   ================================= ========================================
   none                              0, 0, 0
   spare 0 on IO a                   01, a, 0
   spare 1 on IO a                   11, a, W-1
   both, on IOs a < b                11, a, b-1
   ================================= ========================================

With both, IO W-2 reads spare column 0 and IO W-1 spare column 1 whatever
the assignment, so both spares must be good.

The signature holds the memory ID, the result (repaired or fail) and the
repair value loaded into the collar, or zero when none was loaded. It is
offered only for a memory that needed repair (a failing main read with
repair enabled), after its verify passes, and the test waits in the repair
phase while the fuse controller is not ready. The fuse controller must not
make its signature ready depend on its own fuse transfer. A repair that
failed its verify passes stays loaded in the collar. Analysis does not run
for a memory whose main passes did not fail.

9 Fault-analysis algorithm
==========================

The fault-analysis algorithm extends March C- with a read after every write
and two pause elements for retention faults. It is loaded into the
microcode store by software and runs with 16N operations plus two pauses:
{up(w0); up(r0,w1,r1); up(r1,w0,r0); down(r0,w1,r1); down(r1,w0,r0);
pause; up(r0,w1); pause; up(r1)}.

10 Reset, abort and errors
==========================

10.1 Controller reset
---------------------

The controller reset input is asynchronous. It is taken through a clocked
register, so the internal reset is asserted at the second rising clock
edge after the input falls and released at the second rising edge after it
rises. The clock must run during reset, and a reset pulse must last at
least 2 cycles. Bus stages synchronize the same reset in the same way, so
they reset at the same edge as the controller. Every controller flop, the
bus selection included, changes at one clock edge, so a collar never sees a
partly cleared selection or repair value. The handshakes are gated by the
internal reset, so none changes between clock edges because of the reset
input. While the internal reset is active, the APB port does not complete a
transfer (PREADY low), export and signature valid are low and fuse ready is
low. Until it asserts every port works as out of reset, and a transfer at
one of those edges completes on both sides. The first transfer after the
internal reset releases is handled normally.

A controller reset ends the run. Every collar returns to functional mode
with its repair register kept, and a group in flight on the export stream
is cut.

10.2 Collar reset
-----------------

A collar reset affects that collar alone. It is synchronized like the
controller reset. While it is active the collar is out of test mode,
ignores the bus, returns zero and has its repair register cleared. A test
running on that memory sees the resulting fails and reports them.

10.3 Abort
----------

Abort stops the run at an operation boundary, retires the reads in flight,
drops the CAM contents, cuts the export group in flight and withdraws a
pending signature offer, whatever the ready inputs do. A pause, the program
check and the analysis stop at once. The abort takes effect in the second
access cycle of the ABORT write. It keeps the result of every memory that
is in or past its release phase in that cycle, and of a memory whose
signature is taken at the edge ending that cycle, because the fuse
controller then holds the signature. The other memories stay untested. Done
and the aborted flag are set, and busy falls, at most 24 cycles after the
cycle in which the abort write completes.

10.4 Requests that meet
-----------------------

The interface document lists every place where requests meet on one
register, resource or address, and the outcome for each.

11 Formal proofs
================

The syndrome CAM and the exporter are proved with SymbiYosys against two
checkers of the verification environment, one per unit. Every property is
one expression over registered state, and each CAM proof assumes the
properties of the CAM proofs before it. The proofs, their sizes and their
depths are listed below.

.. table:: Proofs

   ============== ========================================== ================= ================================
   Proof          Properties                                 Size              Method
   ============== ========================================== ================= ================================
   CAM queue      Entry counts, full limit, credit rule,     16 entries,       k-induction, unbounded, depth 2
                  queue slots and flags                      keys free
   CAM order      Records close and leave in allocation      16 entries,       k-induction, unbounded, depth 2
                  order, nothing lost or duplicated          keys free
   CAM records    Record payload, allocation on a miss,      16 entries        k-induction, unbounded, depth 2
                  open keys unique, offer held
   CAM reach      Full CAM, partial close, merge, credit     16 entries        Cover, BMC depth 24
                  low, export while full, abort
   Exp framing    Stream hold, first and last flags, group   W up to 256       PDR, unbounded
                  ends
   Exp progress   Record and group end waits (section 7.5)   W up to 128       PDR, unbounded
   Exp full       The same at the full width                 W up to 256       PDR, unbounded
   Exp reach      Each wait bound reached for 1 to 4         W up to 32        Cover, BMC depth 36
                  symbols, abort in group
   RF twin        Latch register file and its flop twin      4 entries of      BMC depth 40 (20 clock cycles),
                  agree at the ports                         8 bits            both clock phases
   ============== ========================================== ================= ================================

The CAM proofs take flops only, so they read a flop-based twin of the
register file. The RF twin proof compares the two on the entries written
since the last reset, with no write in reset and no read of the entry
written in the same cycle. At the full width the progress proof takes about
75 minutes, so it runs outside CI (``make formal-wide``). The same checkers
are bound as concurrent assertions into every CAM and exporter of the top-
level testbench and of the compression ratio bench, so every property also
runs at full size (16 entries, memories up to 256 bits wide) in each
simulation. There, memories up to 128 bits are held to the proved record
wait bound and wider memories to T(W). The assumptions of the proofs are
checked as assertions in simulation.
