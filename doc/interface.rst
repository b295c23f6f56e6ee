.. ============================================================================
.. interface.rst : ports, registers, bus and stream formats
.. ============================================================================

=============================
Cornelian-MBIST 1.1 interface
=============================

1 Conventions
=============

All ports are synchronous to ``clk_i`` unless stated. Resets are active low
(``rst_ni``). Packed structures are listed from the least significant field
up, with their bit positions. Types are defined in ``cm_mbist_pkg``.
Every valid/ready port transfers on a rising edge where both are high, and a
source holds valid and its payload until the transfer, except on reset and
abort (section 8). A port whose logic is in reset holds its ready or valid
output low, so nothing is transferred (sections 2 and 4).

2 Controller ports
==================

The controller ``cm_mbist_top`` has one parameter, ``MEM_TABLE`` (type
``cm_mem_table_t``), whose default is the chip's memory table. Its ports are
listed below.

.. table:: Ports of cm_mbist_top

   ================ ====== ======= ===================================================
   Port             Dir    Width   Description
   ================ ====== ======= ===================================================
   clk_i            in     1       Clock, 64 MHz
   rst_ni           in     1       Controller reset, asynchronous, active low
   psel_i           in     1       APB select
   penable_i        in     1       APB enable
   pwrite_i         in     1       APB write
   paddr_i          in     12      APB byte address
   pwdata_i         in     32      APB write data
   pstrb_i          in     4       APB write strobes
   pprot_i          in     3       APB protection, ignored
   prdata_o         out    32      APB read data
   pready_o         out    1       APB ready
   pslverr_o        out    1       APB error
   irq_o            out    1       Interrupt, level, active high
   start_i          in     1       Production start pin, asynchronous
   done_o           out    1       Run done
   go_o             out    1       Go result, valid while done_o is high
   tbus_sel_o       out    8       Test bus selection (``cm_tbus_sel_t``)
   tbus_req_o       out    272     Test bus request (``cm_tbus_req_t``)
   tbus_rdata_i     in     256     Test bus return data
   exp_valid_o      out    1       Export stream valid
   exp_ready_i      in     1       Export stream ready
   exp_data_o       out    4       Export nibble
   exp_first_o      out    1       First nibble of a group
   exp_last_o       out    1       Last nibble of a group
   sig_valid_o      out    1       Repair signature valid
   sig_ready_i      in     1       Repair signature ready
   sig_o            out    55      Repair signature (``cm_signature_t``)
   fuse_valid_i     in     1       Repair value from the fuse controller, valid
   fuse_ready_o     out    1       Repair value ready
   fuse_mem_i       in     5       Memory ID of the repair value
   fuse_repair_i    in     48      Repair value (``cm_repair_t``)
   ================ ====== ======= ===================================================

The start pin is synchronized by two flops that reset to high, so a pin
held high through reset does not start a run, and an edge counts only after
the pin has been sampled low at a clock edge after the one at which the
internal reset releases. ``start_i`` must be high for at least 2 cycles, and
low for at least 2 cycles between pulses. A rising edge of the synchronized pin starts a run while the
controller is idle and is ignored while it is busy (section 6.1). For the
meeting rules of section 8, the edge happens in cycle P + 2, where P is the
cycle at whose ending clock edge ``start_i`` is first sampled high, and it
starts the run as a START write happening in that cycle would. ``done_o``
rises when a run ends and stays high until the next run starts, and
``go_o`` is low while ``done_o`` is low.

The fuse port is ready while no run is in progress, no earlier fuse value
is still being sent, and the controller is out of reset, so it takes at
most one value every 3 cycles. After a run it is ready again from the first
cycle after the run's last cycle. A value transferred at the edge ending
cycle 0 puts a selection naming its memory, with test enable clear, on the
bus in cycle 2 and one REPAIR command in cycle 3, also when the memory is
absent from the table. Every accepted value is sent before the first
selection of a run that starts later. A value accepted less than 5 cycles
before the internal reset asserts may be lost (a memory behind a request
stage sees its REPAIR one cycle later) and must be sent again, and so must
a value whose REPAIR reaches a collar in reset (section 4).

The reset input is taken through two flops, so the internal reset asserts
at the second rising clock edge that samples ``rst_ni`` low and releases at
the second that samples it high, and it changes only at clock edges. ``rst_ni`` must
be low for the minimum pulse of specification section 10.1. While the
internal reset is active, ``pready_o``, ``fuse_ready_o``, ``exp_valid_o``
and ``sig_valid_o`` are low and ``fuse_valid_i`` is ignored, so no transfer
happens on any port. Before it asserts every port works as out of reset,
and a transfer at one of those edges completes on both sides. After
power-up the outputs are undefined until the internal reset first asserts,
so the blocks around the controller must be held in reset over those cycles
as well.
A transfer can happen again from the first cycle after the release, and a
fuse value held valid through the reset is taken then. ``done_o``, ``go_o``
and ``irq_o`` are low while the internal reset is active.

3 Test bus
==========

3.1 Selection
-------------

The selection ``cm_tbus_sel_t`` holds for the test of a memory. It is listed
below.

.. table:: Test bus selection (cm_tbus_sel_t)

   ======= ======== =========================================================
   Bits    Field    Description
   ======= ======== =========================================================
   1:0     ovr      Override: 0 NONE, 1 SPARE_A, 2 SPARE_B, 3 FUNC
   6:2     mem_id   Memory ID
   7       test_en  Test mode for the named memory
   ======= ======== =========================================================

Outside a run the selection has test enable clear, override NONE and the
memory ID that it last named (0 after reset).

3.2 Request
-----------

The request ``cm_tbus_req_t`` is valid for one cycle. It is listed below.

.. table:: Test bus request (cm_tbus_req_t)

   ========= ====== ============================================================
   Bits      Field  Description
   ========= ====== ============================================================
   255:0     data   Write data (bits W-1:0 used), or repair value in bits 47:0
   269:256   addr   Logical word address (bits A-1:0 used)
   271:270   cmd    0 IDLE, 1 READ, 2 WRITE, 3 REPAIR
   ========= ====== ============================================================

An IDLE request has zero address and data. A READ carries the expected
data of the read in its data field, which collars ignore, and a REPAIR has
zero address and zero data above bit 47. READ and WRITE act only on the
collar in test mode. REPAIR acts on the collar named by ``mem_id``, with or
without test enable. A collar takes each command with the selection of the
same cycle. The cycle in which the selection changes carries IDLE, so one
IDLE cycle separates a selection change from the next READ, WRITE or
REPAIR, in both directions. The only
exception is the edge at which the controller reset asserts, which clears
the selection and the request together.

3.3 Return channel
------------------

Each collar has a return input and output of 256 bits. Its output is its
input ORed with the read data of its own test-mode read (zero-extended to
256 bits), in exactly the cycle in which that data leaves the macro, and
zero otherwise. The first collar's output drives ``tbus_rdata_i``, and the
last collar's input is tied to zero.

A collar's paths from ``ret_i`` and ``mem_rdata_i`` to ``ret_o`` are
combinational. In the chip, the bus stages after collars 7, 15 and 23 cut
the channel into four segments of eight collars (section 3.4). A segment
starts at a macro's read data or at a stage's return register and ends, one
clock cycle later, at the controller's or the next stage's return register.
The read data of the farthest macro of a segment therefore passes eight
collars and the wire along the whole group. The budget of a segment at the
slow corner, counted from the ideal clock edge, is listed below.

.. table:: Return channel budget of one segment, slow corner

   ============================================================ ===== ======= ========
   Term                                                         Count Each    Total
   ============================================================ ===== ======= ========
   Macro read data valid at ``mem_rdata_i``, or stage ``ret_o``  1     6.0 ns  6.0 ns
   Wire along the group of eight collars                        1     1.5 ns  1.5 ns
   Collar, ``ret_i`` or ``mem_rdata_i`` to ``ret_o``            8     0.6 ns  4.8 ns
   ``tbus_rdata_i``, or stage ``ret_i``, to its register        1     2.6 ns  2.6 ns
   Sum                                                                        14.9 ns
   Left for clock skew of the 15.6 ns period                                  0.7 ns
   ============================================================ ===== ======= ========

The chip must deliver every macro's read data to its collar within 6.0 ns
of the clock edge and keep the wires of one segment, between neighbouring
collars and from the first collar to the register behind it, within 1.5 ns
in all. The return channel and the selection and request (section 3.4) run
along the same group, so both budgets use the same wire term. The collar
passes the macro's read data to ``func_rdata_o`` within the same 0.6 ns.
Each block is laid out with port delays that leave it exactly its own
terms, so a collar sees ``ret_i`` and ``mem_rdata_i`` arrive at 11.7 ns,
the latest arrival at the first collar of a segment, and the read enable of
its own data must reach ``ret_o`` within 6.6 ns, as the farthest collar's
macro data does.

Hold is checked at the fast corner with inputs that may change from the
clock edge at the block's clock pin on, and with outputs that need no time
after it. This holds when the chip's clock tree reaches the flops of all
blocks with the same insertion delay. The hold time of a macro's inputs
after the collar's ``mem_*`` outputs is left to the chip's timing.

3.4 Bus stage
-------------

``cm_mbist_tbus_stage`` registers the return channel and, with parameter
``REQ_STAGE`` set, the selection and request. Its ports are listed below.

.. table:: Ports of cm_mbist_tbus_stage

   ============ ====== ======== ================================================
   Port         Dir    Width    Description
   ============ ====== ======== ================================================
   clk_i        in     1        Clock
   rst_ni       in     1        Reset (the controller reset)
   sel_i        in     8        Selection from the controller side
   req_i        in     272      Request from the controller side
   sel_o        out    8        Selection to the collars behind the stage
   req_o        out    272      Request to the collars behind the stage
   ret_i        in     256      Return from the collars behind the stage
   ret_o        out    256      Return toward the controller
   ============ ====== ======== ================================================

A stage adds one cycle to the round trip of every memory behind it, or two
with ``REQ_STAGE``. The memory table's ``stages`` field of each memory must
equal the cycles added by the stages between it and the controller. A
stage takes the controller reset through its own two-flop synchronizer, so
its registers reset at the same edge as the controller's, its return
register resets to zero, and its selection and request registers reset to
idle. Its reset input is the controller's, so a stage is never reset
alone.

The chip places return-only stages, with ``REQ_STAGE`` clear, after collars
7, 15 and 23, as the ``stages`` field of its memory table (1 for memories 8
to 15, 2 for 16 to 23 and 3 for 24 to 31) requires. The selection and
request pass such a stage as wires, so they reach collars 24 to 31 in the
cycle in which the controller drives them. Their budget to the macros of
those collars at the slow corner is listed below.

.. table:: Selection and request budget to collars 24 to 31, slow corner

   ============================================================== ===== ======= ========
   Term                                                           Count Each    Total
   ============================================================== ===== ======= ========
   Controller ``tbus_sel_o`` and ``tbus_req_o`` valid              1     3.0 ns  3.0 ns
   Wire along a group of eight collars                            4     1.5 ns  6.0 ns
   Stage, ``sel_i`` and ``req_i`` to ``sel_o`` and ``req_o``      3     0.8 ns  2.4 ns
   Collar, ``tbus_sel_i`` and ``tbus_req_i`` to its ``mem_*``     1     2.0 ns  2.0 ns
   Macro setup                                                    1     1.0 ns  1.0 ns
   Sum                                                                          14.4 ns
   Left for clock skew of the 15.6 ns period                                    1.2 ns
   ============================================================== ===== ======= ========

The chip must keep the wire from the controller or a stage to every collar
of the group behind it within 1.5 ns and use macros whose input setup time
is at most 1.0 ns. A collar's functional inputs share its path to the
macro, so the chip's functional logic must deliver them within 11.4 ns of
the clock edge, the arrival of the selection and request at collars 24 to
31.

4 Collar
========

``cm_mbist_collar`` has the parameters ``MEM_ID`` and ``CFG`` (the memory's
table entry). Its ports are listed below, with W the width and A the
address width of the entry.

.. table:: Ports of cm_mbist_collar

   ============== ====== ========= =================================================
   Port           Dir    Width     Description
   ============== ====== ========= =================================================
   clk_i          in     1         Clock
   rst_ni         in     1         Collar reset, asynchronous, active low
   func_ce_i      in     1         Functional access enable
   func_we_i      in     1         Functional write
   func_addr_i    in     A         Functional address
   func_wdata_i   in     W         Functional write data
   func_rdata_o   out    W         Read data of the macro
   tbus_sel_i     in     8         Test bus selection
   tbus_req_i     in     272       Test bus request
   ret_i          in     256       Return channel input
   ret_o          out    256       Return channel output
   mem_ce_o       out    1         Macro access enable
   mem_we_o       out    1         Macro write
   mem_addr_o     out    A         Macro address
   mem_wdata_o    out    W         Macro write data
   mem_rdata_i    in     W         Macro read data
   mem_row_en_o   out    2         Spare row enables
   mem_row_o      out    2 x 14    Physical rows replaced by spare rows 0 and 1
   mem_io_en_o    out    2         IO shift enables
   mem_io_pos_o   out    2 x 8     IO shift positions
   ============== ====== ========= =================================================

The macro samples its inputs on the rising edge and returns read data L
cycles later (L is the entry's latency). Its read data holds until the
next read returns. Section 5.4 of the specification gives the expected
repair behaviour of the macro.

A functional access reaches the macro in every cycle in which the collar
is out of reset and the selection of that cycle does not put it in test
mode. One made in a test-mode cycle is ignored and not retried. A REPAIR
command in cycle t loads the repair register at the edge ending cycle t,
and the repair ports show the new value from cycle t + 1.

The collar reset is synchronized like the controller reset and affects that
collar alone. While its internal reset is active the collar is out of test
mode, ignores the bus, drives zero on its own share of the return channel,
holds its repair register at zero and ignores functional accesses (the
macro is not enabled). A REPAIR command is lost when the collar's internal
reset is active in the command's cycle or asserts at the edge ending it.

5 Repair value and signature
============================

The repair value ``cm_repair_t`` (48 bits) is listed below.

.. table:: Repair value (cm_repair_t)

   ======= =========== ==========================================
   Bits    Field       Description
   ======= =========== ==========================================
   1:0     row_en      Spare row 1 and 0 enables
   15:2    row[0]      Physical row replaced by spare row 0
   29:16   row[1]      Physical row replaced by spare row 1
   31:30   io_en       IO shift 1 and 0 enables
   39:32   io_pos[0]   IO shift 0 position
   47:40   io_pos[1]   IO shift 1 position
   ======= =========== ==========================================

The signature ``cm_signature_t`` (55 bits) is listed below.

.. table:: Repair signature (cm_signature_t)

   ======= ======== =====================================================
   Bits    Field    Description
   ======= ======== =====================================================
   4:0     mem_id   Memory ID
   6:5     status   Result, 2 repaired or 3 fail
   54:7    repair   Repair value loaded into the collar
   ======= ======== =====================================================

6 Registers
===========

6.1 Access
----------

The APB4 port is 32 bits wide. Every access takes exactly one wait state:
PREADY is low in the first cycle of the access phase and high in the
second. Read data is taken, and a write takes effect, at the clock edge
that ends the first cycle of the access phase, one edge before the transfer
completes, so a read returns the value that the register holds in that
cycle. In the meeting rules of section 8 an access happens in its first
access cycle, and a run ends in its last cycle with BUSY set (STATUS and
ERROR take their final values at the edge ending that cycle, and the
interrupt bits and ``irq_o`` one edge later). A START write or a start pin
edge that happens in cycle t and starts a run sets BUSY, and clears DONE and
GO, at the edge ending cycle t + 1. For the errors below and for ABORT the
controller is busy from cycle t + 1 to the run's last cycle, both included,
and idle otherwise, also while a fuse value is being sent. Address bits 1:0
are ignored. A transfer still in progress when the internal reset asserts
is never completed, and a master that is not reset with the controller must
start it again after the reset. A master that is reset by ``rst_ni`` may
leave its transfer in the cycle in which ``rst_ni`` falls or in any later
cycle. A master that still holds PSEL and PENABLE when the internal reset
releases is seen as a new transfer whose first access cycle is the first
cycle after the release, so it gets its wait state and completes. Write
strobes apply per byte. An access ends with PSLVERR, and changes nothing,
when it meets one of the cases below, and a read that ends with PSLVERR
returns zero.

* The address is not in the map.
* A write to a read-only register.
* A write to CTRL, MEM_EN, PAUSE_LEN or the microcode store while busy.
* A write of START to CMD while busy (ABORT in the same write is ignored).

6.2 Map
-------

The register map is listed below. Reset values are given for a chip table
(MEM_EN resets to the present memories of the table).

.. table:: Register map

   ======== ============ ====== ============= =================================================
   Offset   Name         Access Reset         Fields
   ======== ============ ====== ============= =================================================
   0x000    CTRL         RW     0x0000_0004   [0] MODE (1 fault analysis), [1] ALG (1 store),
                                              [2] REPAIR_EN, [3] SPARE_EN
   0x004    CMD          WO     0             [0] START, [1] ABORT; reads as zero
   0x008    MEM_EN       RW     present mask  One bit per memory; absent memories read zero
   0x00C    PAUSE_LEN    RW     0x0000_0400   [23:0] pause length in cycles
   0x010    STATUS       RO     0             [0] BUSY, [1] DONE, [2] GO, [3] ABORTED,
                                              [8:4] CUR_MEM, [15:12] PHASE
   0x014    ERROR        RO     0             [0] NO_END, [1] EMPTY_ELEM, [2] LONG_ELEM,
                                              [3] PAUSE_IN_ELEM, [4] NO_MEMORY
   0x018    IRQ_EN       RW     0             [0] DONE, [1] ERROR
   0x01C    IRQ_STATUS   W1C    0             [0] DONE, [1] ERROR
   0x020    RESULT0      RO     0             2 bits per memory 0 to 15
   0x024    RESULT1      RO     0             2 bits per memory 16 to 31
   0x028    SIG0         RO     0             Last signature bits 31:0
   0x02C    SIG1         RO     0             Last signature bits 54:32
   0x030    SPARE        RO     0             [3:0] bad spare row 0, row 1, column 0, column 1
   0x034    FAIL_CNT     RO     0             Failing reads of the run, saturating
   0x038    REC_CNT      RO     0             Fault records exported, saturating
   0x03C    PART_CNT     RO     0             Partial records exported, saturating
   0x040    GRP_CNT      RO     0             Groups exported, saturating
   0x044    ID           RO     0x434D_0100   Block identification
   0x100    UCODE[0..63] RW     0             [4:0] microcode word, at 0x100 + 4 x index
   ======== ============ ====== ============= =================================================

Bits not listed read as zero and ignore writes. START clears STATUS
(except BUSY, which is set), ERROR, RESULT0, RESULT1, SPARE and the
counters. A CMD write with both START and ABORT while idle starts a run and
ignores ABORT. An ABORT write while idle has no effect and ends without
error. An ABORT write while busy ends without error, and export and
signature valid fall at the edge that ends its second access cycle, after
any transfer at that edge.

FAIL_CNT counts the failing reads of every phase as they leave the
comparator, reads that retire after an abort included. REC_CNT and PART_CNT
count a record when the exporter takes it from the CAM, before its nibbles
are sent, so they include the records of a group cut by an abort. GRP_CNT
counts a group when its last nibble is transferred. The counters are 32
bits wide, stop at 0xFFFF_FFFF, and are final when DONE is set. SPARE holds
the bad spares found by the last memory of the run that ran spare passes,
and zero when none did. SIG0 and SIG1 take a signature at the edge at which it is offered and keep it
through later runs until the next offer.

DONE and ERROR of IRQ_STATUS are set when a run ends and when it ends with
an error, one edge after DONE of STATUS. ``irq_o`` is the registered OR of
the enabled bits and changes at the same edge as IRQ_STATUS and IRQ_EN. The
phase codes are 0 idle, 1 check, 2 select, 3 main, 4 spare A, 5 spare B,
6 analyze, 7 repair (also while the signature waits), 8 verify, 9 release.
A fuse load does not change the phase.

6.3 Microcode word
------------------

The microcode word is listed below.

.. table:: Microcode word (cm_uc_word_t)

   ====== ======= ==========================================================
   Bits   Field   Description
   ====== ======= ==========================================================
   1:0    code    0 END, 1 ELEM, 2 READ, 3 WRITE
   2      arg0    ELEM: order (1 down); READ, WRITE: polarity
   3      arg1    ELEM: stepping (1 fast row)
   4      arg2    ELEM: pause element
   ====== ======= ==========================================================

7 Export stream
===============

7.1 Framing
-----------

The stream carries one nibble per transfer. Bits leave in order, bit 0 of
each nibble first. ``exp_first_o`` marks the first nibble of a group and
``exp_last_o`` its final nibble. Valid may stay low between the nibbles of
a group, and both flags are low while valid is low. A receiver drops a
group that has no last nibble when it sees the next first nibble, and the
first nibble after a cut group has the first flag set.

7.2 Layouts
-----------

Every item starts with a type bit, 0 for an element marker and 1 for a fault
record. Fields follow in the order given, each least significant bit first.
The element marker is listed below.

.. table:: Element marker

   ======== ======= ===================================================
   Field    Bits    Description
   ======== ======= ===================================================
   type     1       0
   mem_id   5       Memory ID
   pass     4       Pass (background index)
   element  6       Element number
   reads    3       Reads of the element minus one (R - 1)
   ======== ======= ===================================================

The fault record is listed below.

.. table:: Fault record

   ========= ========== ================================================
   Field     Bits       Description
   ========= ========== ================================================
   type      1          1
   partial   1          Entry closed early because the CAM was full
   row       A - C      Physical row
   col       C          Physical column
   mask      R          Read-position mask, bit i for read position i
   syndrome  variable   Compressed syndrome, ceil(W/8) symbol codes
   ========= ========== ================================================

A group is one marker, its records, and zero bits up to the nibble
boundary.

8 Requests that meet
====================

The outcome of every pair of requests that can meet on one register,
resource or address in the same cycle, with cycles as defined in sections 2
and 6.1, is listed below.

.. table:: Meeting requests

   ==================================================== ======================================================
   Requests                                             Outcome
   ==================================================== ======================================================
   Start pin edge and START write in one cycle          One run starts; the write ends without error
   Start pin edge and a configuration write together    The write is accepted and applies to the run. One
                                                        cycle later it ends with PSLVERR (section 6.1)
   Start pin edge and an ABORT write in one cycle       The ABORT is ignored. One cycle later it aborts the
                                                        run before any memory is tested
   Start pin edge and the run ending in the same cycle  The edge is ignored and no run starts
   START write and the run ending in the same cycle     The run is still busy: PSLVERR, no new run
   ABORT write and the run ending in the same cycle     The ABORT is ignored and ends without error, and the
                                                        run ends with ABORTED clear. One cycle earlier the
                                                        ABORT aborts the run
   ABORT write while an abort is in progress            Ends without error and has no further effect
   IRQ_STATUS clear and a new event in one cycle        The event wins, the bit stays set. The event cycle
                                                        is the first cycle with DONE set
   STATUS read in the cycle done rises                  In the run's last cycle the read returns BUSY set
                                                        and DONE clear
   Register read and an update of that register         The read returns the value before the update
   Fuse transfer and a start in one cycle               The repair load is sent before the run's selection
   START write or pin edge while a fuse value is sent   The run starts after the REPAIR command
   ABORT write while a fuse value is sent               The REPAIR command is sent. The ABORT has no effect,
                                                        or aborts a run started meanwhile before any memory
                                                        is tested. The first memory's selection can still
                                                        reach the bus, with no READ or WRITE
   Fuse transfer while a previous value is being sent   Not possible: fuse ready is low
   Repair load and a functional access in one cycle     The access uses the old repair value
   Functional access in test mode                       Ignored; the macro sees the test bus
   Collar reset during a repair load to that collar     The load is lost (section 4) and must be sent again
   Controller reset during a repair load                The load either completes whole or does not happen
   Abort with export or signature ready held low        Valid falls without a transfer; group cut
   Export or signature transfer and ABORT at one edge   The transfer happens, then valid falls (section
                                                        6.2). A memory whose signature is taken keeps its
                                                        result (specification section 10.3)
   Transfers at a controller reset                      One at an edge before the internal reset asserts
                                                        completes on both sides. None completes while it is
                                                        active (section 2). The collars keep their repair
                                                        values
   Two failing reads of one address in one element      One record, masks and syndromes ORed
   ==================================================== ======================================================
