.. ============================================================================
.. fuse_specification.rst : behaviour of the repair-fuse controller
.. ============================================================================

=======================================
Cornelian repair-fuse 1.1 specification
=======================================

1 Design
========

The repair-fuse controller (``cm_fuse_top``) keeps the memories' repairs in
a one-time-programmable fuse macro and gives them back at every power-up. It
holds a repair image with one entry per memory, takes new repairs into the
image from a signature input or from software, programs the entries that
changed into the fuses as one compressed session, and at power-up reads every
session back, rebuilds the image and sends each entry on a repair output.

The block is usable alone. With Cornelian-MBIST the signature input is joined
to the MBIST's signature port and the repair output to its fuse port. Port
names, registers and the meeting rules are given in the interface document
(Cornelian repair-fuse interface, all sections). This document gives the
behaviour.

The block runs on one clock (64 MHz on this chip) with one active-low
asynchronous reset, synchronized inside by two flops. The fuse macro is
outside the block. The repair value ``cm_repair_t`` is defined in
``cm_repair_pkg``, which the MBIST imports as well.

The controller is built from the units below.

.. table:: Units

   ================ =================================================================
   Module           Role
   ================ =================================================================
   cm_fuse_regs     APB4 register port, commands, timing registers, counters, image window
   cm_fuse_ctrl     Load, program and raw read sequences, abort, image port arbitration
   cm_fuse_image    Repair image in a latch register file, valid, dirty and pending bits
   cm_fuse_enc      Length pass and bit pass of a session, CRC
   cm_fuse_dec      CRC pass and record pass of a session
   cm_fuse_mac      Word reads, margin reads, program enable, pulses, verify and retry
   cm_fuse_dist     Repair output stream
   ================ =================================================================

The memories are described by a constant fuse table, a parameter of the top
level. Each entry holds the fields below. The chip's table
(``cm_fuse_chip_pkg``) follows the MBIST's chip table: the row bits are the
address bits less the column bits, and the IO bits are ceil(log2 W).

.. table:: Fuse table entry

   ========== =========================================================
   Field      Meaning
   ========== =========================================================
   present    The entry describes a memory
   row_bits   Width R of a physical row number, 1 to 14
   io_bits    Width I of an IO position, 1 to 8
   ========== =========================================================

The canonical form of a repair value keeps the enable bits, clears every
field whose enable is clear, and clears the bits of a field at and above R
(rows) or I (IO positions). The image holds only canonical values, and only
canonical values are sent.

2 Fuse macro
============

The array holds ARRAY_BITS fuses (2,048 on this chip), numbered from 0. Bit b
is bit b mod 8 of word b / 8. An unprogrammed fuse reads 0, and programming
can only turn a 0 into a 1. The controller drives the macro as listed below.
All times are in clock cycles and come from the timing registers (interface
section 6), whose reset values are parameters. The chip's values are a read
strobe of 4 cycles, a pulse of 640 cycles (10 us), a setup and a hold of 64
cycles and at most 3 pulses per fuse.

.. table:: Macro rules

   ==================== ==================================================================
   Item                 Rule
   ==================== ==================================================================
   Read                 ``fuse_read_o`` is high for exactly T_READ cycles, with the word's
                        address in ``fuse_addr_o`` (bits 2:0 zero) and ``fuse_margin_o``
                        stable over those cycles. ``fuse_rdata_i`` is valid from the first
                        cycle after the strobe until the next strobe rises.
   Margin read          A read with ``fuse_margin_o`` high. It reads a weakly programmed
                        fuse as 0.
   Program enable       ``fuse_pgm_en_o`` is high at least T_SETUP cycles before a pulse
                        rises: when it rises in cycle c the first pulse is high no earlier
                        than cycle c + max(T_SETUP, 1). It stays high through cycle
                        d + T_HOLD, where d is the last cycle of the last pulse.
   Pulse                ``fuse_pulse_o`` is high for exactly T_PULSE cycles, with the
                        fuse's bit address stable in ``fuse_addr_o``, and only while program
                        enable is high. The synchronized supply-good input is high in the
                        cycle before the pulse rises, because the pulse is driven straight
                        from a flop, so that it cannot glitch.
   Spacing              Strobe and pulse are never high in one cycle, and at least one
                        cycle with neither lies between any two of them.
   Reset                Strobe, pulse and program enable fall when ``rst_ni`` falls and
                        stay low until the internal reset releases. The macro is not
                        clocked logic, so they are gated by ``rst_ni`` itself, and a
                        reset ends a pulse in the cycle in which ``rst_ni`` falls.
   ==================== ==================================================================

A zero in T_READ, T_PULSE or the pulse limit acts as 1. A pulse is never cut
short by anything but a reset. ``fuse_supply_ok_i`` is asynchronous and is
synchronized by two flops.

3 Session format
================

3.1 Sessions
------------

The fuses hold a sequence of sessions from bit 0. A session starting at bit P
and L bits long occupies bits P to P + L - 1, and the next session starts at
bit P + L. Every field is stored least significant bit first at ascending bit
addresses, except the CRC, which is stored from its bit 15 down. The header
of a session is listed below.

.. table:: Session header

   ========== ========= ===========================================================
   Bits       Field     Description
   ========== ========= ===========================================================
   P+3:P      marker    All ones
   P+4        void      Set when the session is void and must be skipped
   P+15:P+5   length    L, the session's length in bits, header and CRC included
   ========== ========= ===========================================================

A data session holds records from bit P + 16 and its CRC in its last 16 bits.
A void session is skipped by its length, and only its header has a meaning.
A filler (section 7.3) is a void session.

3.2 Records
-----------

A record restores the repair of one memory. Records follow each other without
a gap, in ascending memory ID, one for every memory that the session changes.
The fields of a record are listed below, in bit order, where R and I are the
memory's widths from the fuse table.

.. table:: Record

   ========== ====== ==============================================================
   Field      Width  Description
   ========== ====== ==============================================================
   mem_id     5      Memory ID
   mask       4      Use mask: bit 0 spare row 0, bit 1 spare row 1, bit 2 IO
                     shift 0, bit 3 IO shift 1
   row0       R      Row of spare row 0, present when mask bit 0 is set
   row1       R      Row of spare row 1, present when mask bit 1 is set
   io0        I      Position of IO shift 0, present when mask bit 2 is set
   io1        I      Position of IO shift 1, present when mask bit 3 is set
   ========== ====== ==============================================================

A record restores the canonical value whose enables are the mask bits and
whose fields are the record's fields. A record with an empty mask clears the
memory's repair: the entry becomes valid with a zero value.

A memory that needs no repair costs nothing, an unused spare costs one mask
bit, and every field has the width of its memory. With all four spares used,
the chip's records are 31 to 45 bits long, and a session that repairs all 32
memories is 1,266 bits long.

3.3 CRC
-------

The CRC is 16 bits with the polynomial x^16 + x^12 + x^5 + 1 (0x1021) and the
initial value 0xFFFF. It is computed bit by bit, in bit address order, over
the marker, the length and the records. The void bit is skipped, so voiding
a session does not change its CRC. For each bit d the register c becomes
(c << 1) XOR (0x1021 if d XOR c[15]). The CRC field holds c[15] at bit
P + L - 16 down to c[0] at bit P + L - 1, so the same computation carried on
over the CRC field leaves zero. A session passes its check when it does.

For every length from 16 to 2,047, the register is not zero after the marker
and the length, and the polynomial has a constant term, so a session whose
records and CRC are still blank never passes.

4 Repair image and capture
==========================

4.1 Image
---------

The image holds one entry per memory: a 48-bit canonical repair value in a
latch register file, and a valid, a dirty and a pending bit in flops. Valid
means the entry holds a repair, dirty that it is not yet in the fuses, and
pending that it must still be sent on the repair output. After reset every
bit is clear.

4.2 Capture
-----------

A capture takes a repair for memory M. A signature whose status is repaired,
and an APB write to the image window, are captures. The value is made
canonical and compared with the entry. When the entry is not valid or holds
another value, the canonical value is written and valid, dirty and pending are
set. Otherwise nothing changes. A signature whose status is unrepairable
leaves the image unchanged, increments the unrepairable counter and sets
UNREPAIRABLE in the error register. A signature with status untested or pass
is taken and has no effect. A repaired signature for a memory absent from the
table is taken, changes nothing and sets ABSENT.

Capture takes at most 4 cycles per signature, so a source that holds its
signature valid is taken at least every fourth cycle. Capture is refused only
during the load's read passes and while a program sequence runs: signature
ready is low and APB image writes end with PSLVERR. It is never held up by a
distribution that waits for its receiver, because the MBIST waits for
signature ready during its run while its fuse port is not ready until the run
ends.

5 Power-up load
===============

5.1 Sequence
------------

The load starts in the first cycle after the internal reset releases, and on
LOAD. It clears valid, dirty and pending of every entry. A LOAD that finds a
dirty entry sets DISCARDED in the status, because captured repairs that were
not programmed are lost. Then it reads the sessions from bit 0 with the bit
pointer P, as below.

1. When P + 16 exceeds ARRAY_BITS, the data ends at P.
2. The 16 header bits at P are read. When all are zero, the data ends at P.
3. A header whose marker is all ones is checked. A length below 16, or one
   with P + L beyond ARRAY_BITS, is a format error. A void session is
   skipped. A data session shorter than 32 bits fails its CRC check. Any
   other data session is read once for its CRC check (CRC pass), and when it
   passes, read again and decoded into the image (record pass). A session
   that fails sets CRC in the error register and is skipped. P moves to
   P + L.
4. A header whose marker is not all ones ends the data at P, whatever
   follows it. It is stray programmed bits, or a header cut by a reset, a
   supply loss or a failed fuse, and the next PROGRAM covers it with a
   filler. STRAY_END is set in the status. This is safe because the
   controller never programs past a header that it did not complete, so
   only stray bits can lie beyond it.

A format error sets FORMAT in the error register and ends the load at that
header. PROGRAM is then refused until the next load. The record pass writes
each record's value into its entry with valid set and dirty clear, so a later
record for a memory replaces an earlier one. A record of a memory absent from
the table, a record that runs into the CRC field, and 1 to 8 bits left
before the CRC field are format errors. The records of the session before
the bad one stay in the image. The order of the memory IDs is not checked.

When the data ends, or at a format error, the read passes are over: every
valid entry is marked pending, and the append pointer is the bit at which the
data ended (at a format error, the bad header). Capture is refused from the
load's first cycle to the end of its read passes, because a record pass would
otherwise overwrite a newer captured repair with an older fused one. The
passes wait for nothing outside the block.

5.2 Outputs and counters
------------------------

``load_done_o`` rises when the load's read passes have ended and, for the
first time after them, no entry is pending and no transfer is held. It then
stays high until the next load, also when later captures or a DISTRIBUTE
make entries pending. ``load_ok_o`` is high when the read passes have ended
without a CRC or format error. Both are low during reset and from the first
cycle of a load until they are set. SESSIONS counts every header with an
all-ones marker and a valid length (data, void or failing its CRC), and
RECORDS every record written into the image. Both are cleared when a load
starts.

5.3 Load time
-------------

A word read takes T_READ + 1 cycles. The decoder takes one bit per cycle,
and it reads the next word while it decodes the current one, so a pass over
a session of L bits takes about L cycles plus one word read. Each data
session is read twice and its header once more. A full array of 2,048 bits
holding one 1,266-bit session with 32 repairs and void sessions in the rest
loads in about 2,600 cycles at the chip's timing. The worst layout of the
format, 49 data sessions of 41 bits, takes about 5,300. With the
distribution into an always-ready receiver both meet the budget of 6,400
cycles (100 us) from the release of the internal reset to ``load_done_o``.

6 Distribution
==============

The distributor sends pending entries on the repair output, one transfer
each. When its output register is empty it takes the lowest pending memory
ID, reads the entry and clears its pending bit in the same cycle. It then
holds valid, the memory ID and the value stable until the transfer. A capture
that changes an entry sets its pending bit again, also when the distributor
already holds the older value of that entry. The older value may then go out,
but the newer one always follows it, so the receiver always ends at the
image's value, and the repairs are current when no entry is pending.

A memory may be sent more than once. After the last capture of a memory,
its last transfer carries the image's value.

DISTRIBUTE, and a rising edge of the synchronized ``dist_req_i``, mark every
valid entry pending. ``dist_req_i`` must be high for at least 2 cycles and low
for at least 2 cycles between requests. A request during the load's read passes is kept and acts
when the passes end. None of these changes the image or the fuses. The chip
drives ``dist_req_i`` from the release of every collar reset and of the MBIST
reset, which clear or may lose a collar's repair.

7 Program
=========

7.1 Sequence
------------

PROGRAM builds one data session from the dirty entries and appends it at the
append pointer P. The sequence is listed below. The word operations are those
of section 7.2.

1. PROGRAM is refused, and blows nothing, when the synchronized supply-good
   input is low (NO_SUPPLY), when the last load found a format error (FORMAT)
   or when the array is closed (CLOSED). Every cause that applies sets its
   error bit. The outcome is REFUSED.
2. The encoder's length pass gives the session length L over the dirty
   entries. With no dirty entry the sequence ends with outcome NOTHING. When
   L exceeds 2,047 or P + L exceeds ARRAY_BITS it ends with outcome REFUSED
   and NO_FIT.
3. Blank check. Every word that holds a bit of the range from S = P to
   S + L - 1 is read with a normal read, and the bits of the range that read
   1 are found. When there are none the sequence goes on at step 5.
4. Filler. A void filler header is programmed at S (section 7.3). Its length
   F ends past the last bit found, and P and S move to S + F. The sequence
   goes back to step 3 for the new range. When the filler cannot be placed,
   the sequence ends with outcome REFUSED and NO_FIT, and the fillers already
   programmed stay.
5. The session header at S (void clear) is programmed, its length bits first
   and its marker last, each margin-verified (section 7.2).
6. The records and the CRC are programmed word by word in ascending order.
7. On success the dirty bits of the session's entries are cleared, P moves to
   S + L, and LAST_LEN takes L. The outcome is OK.
8. Program enable is held for T_HOLD and then dropped.

Program enable is raised before the first word operation of the first header
(filler or session) and is held for T_SETUP before the first pulse. It stays
high until the sequence ends, and then for T_HOLD cycles after the last
cycle of the last pulse (after the last cycle of its setup, c + max(T_SETUP,
1) - 1, when no pulse was given). A sequence that ends
before any header leaves it low.

Every PROGRAM that is not refused with BUSY runs a sequence: STATUS.SEQ is 2
for at least one cycle and PROGRAM_END is set when it ends, whatever the
outcome.

Capture is refused while the sequence runs, so the dirty entries do not
change. A capture in progress when PROGRAM is accepted completes first and is
part of the session. SESSIONS counts every filler and session past which the
sequence moved P, and RECORDS the records of a session that ended OK. Both
add to the load's counts.

7.2 Word operations
-------------------

To program a set of bits of one word, the controller margin-reads the word.
While a bit of the set reads 0 it gives one pulse to each bit of the set that
read 0, in ascending bit order, and margin-reads the word once more, whose
result decides the next round. The operation succeeds when every bit of the
set reads 1. It fails when a bit of the set still reads 0 after as many
pulses as the pulse limit in this operation. The supply-good input is
checked before every pulse. Bits outside the session or filler being
programmed are never pulsed, and a bit that must stay 0 is never pulsed.
PULSES counts every pulse and RETRIES every pulse after the first to the same
bit in one operation.

The void bit is programmed as a set of one bit. When it fails, on the
failure path of section 7.4 or after an ABORT, the failure is ignored: the
session is then not void, and the next load skips it because its CRC fails.

A pulse cut short by a reset may leave its fuse programmed, weakly
programmed or blank.

The header is programmed in two steps: first the bits of the void bit and
the length that must be 1, word by word, then the marker bits. Because the
marker is complete only when the length is, a header cut by a reset, a supply
loss or a failed fuse never has an all-ones marker with a wrong length.

7.3 Filler
----------

A filler header has a marker of all ones, its void bit set and a length F.
F is the smallest value that is at least max(16, B - S + 1), where B is the
last bit found, and that has a 1 at every bit of the length field (S + 5 to
S + 15) that already reads 1, so that the stray bits in its own length field
agree with it. When S + F + L exceeds ARRAY_BITS, the filler cannot be
placed. A stray bit in bit 15 of a header's position (length
weight 1,024) therefore makes every filler there at least 1,024 bits long,
which is a limit of the format.
The filler is programmed as a header (section 7.2, void and length first,
marker last) and no bit of its body is programmed. Once it is verified it is
a complete void session, so P already includes it if a later step fails.

7.4 Failure
-----------

A bit that fails, or a supply-good input that is low before a pulse, ends the
programming of the session or filler at S. The controller then programs the
void bit at S (not after a supply loss), reads the header back with a margin read and parses it as the load
does (section 5.1). The margin read keeps a weakly programmed marker bit from
being taken as complete.

* A marker of all ones with a valid length L' moves P to S + L'.
* A marker of all ones with an invalid length closes the array (CLOSED).
* A marker that is not all ones leaves P at S, so the next PROGRAM covers it
  with a filler. When a fuse of a header has already failed at the same S
  since the last load, the array is closed instead, because the fuse that
  failed is needed again. A supply loss is not a failed fuse.

The outcome is FAILED with PROGRAM (or NO_SUPPLY) in the error register, and
the dirty bits are kept. A closed array refuses PROGRAM until the next load.
Repairs already fused still load.

8 Abort, reset and errors
=========================

8.1 Abort
---------

ABORT acts only while a program sequence runs. It is kept until the next
safe point. The safe points are the start of each header (filler or
session), where the sequence ends at once, and, after the session header is
verified, every point before a pulse of the body. There the session is
voided (its void bit is programmed), P moves to S + L and the sequence ends.
The outcome is ABORTED and the dirty bits are kept. A header that has begun
is finished first, and a verified filler then ends the sequence at the start
of the next header. An ABORT that arrives during the length pass or a blank
check waits for the next safe point, so a sequence that ends with NOTHING or
REFUSED before it keeps that outcome. A pulse in progress always finishes.

A session that needs no further pulse after the ABORT ends OK. A fuse that
fails before the next safe point, also in a header finished after an ABORT,
is handled as in section 7.4, and the outcome is FAILED. ABORT has no effect
during the failure handling. Program enable is held as in section 7.1.

8.2 Reset
---------

Strobe, pulse and program enable fall in the cycle in which ``rst_ni`` falls.
The sequences run on until the internal reset asserts and ends them (interface
section 2.1), so a read cut short in those cycles returns undefined data. The
image, every status bit, the error register, the counters and the timing
registers return to their reset values, and the load starts again when the
reset releases. A reset that meets a program sequence leaves the fuses as
below, and no reset or abort loses the sessions before it or the rest of the
array.

* Before the marker of the header being programmed (filler or session) is
  complete: the next load ends the data at that header (STRAY_END), and the
  next PROGRAM covers it with a filler.
* After the session header is complete: the next load skips the partial
  session by its length, because its CRC fails or its void bit is set. A
  session cut in its body fails its CRC at every later load, and load_ok
  stays low.

A reset of the fuse controller alone also discards captured repairs that
were not yet programmed, as LOAD does, and the load then sends the fused
values. The chip therefore resets the fuse controller together with the
MBIST, or runs the MBIST again after a reset of the fuse controller alone.

8.3 Error causes
----------------

Each cause sets its bit in the error register, which software clears by
writing ones.

.. table:: Error causes

   ===== ============== ==============================================================
   Bit   Name           Cause
   ===== ============== ==============================================================
   0     NO_SUPPLY      PROGRAM refused, or ended, because supply-good was low
   1     FORMAT         The load found a bad header or record
   2     NO_FIT         The session, or the session with its filler, does not fit
   3     CRC            The load skipped a session whose CRC check failed
   4     PROGRAM        A fuse did not program within the pulse limit
   5     CLOSED         PROGRAM refused because the array is closed, or the array
                        closed by a failed header
   6     UNREPAIRABLE   An unrepairable signature was taken
   7     ABSENT         A repaired signature named a memory absent from the table
   8     BUSY           A command was refused because a sequence was running
   ===== ============== ==============================================================

9 Budgets
=========

The budgets of the block are listed below.

.. table:: Budgets

   ========================================================== ==========================
   Item                                                       Budget
   ========================================================== ==========================
   Fuse controller, synthesized                               under 6,000 cells
   Power-up load of a full array with 32 repairs distributed  at most 6,400 cycles
   Capture                                                    at most 4 cycles per signature
   Clock                                                      15.6 ns
   ========================================================== ==========================
