.. ============================================================================
.. fuse_interface.rst : ports, registers and meeting rules of the fuse block
.. ============================================================================

===================================
Cornelian repair-fuse 1.1 interface
===================================

1 Conventions
=============

All ports are synchronous to ``clk_i`` unless stated. Resets are active low.
Packed structures are listed from the least significant field up. Types are
defined in ``cm_repair_pkg`` and ``cm_fuse_pkg``. Every valid/ready port
transfers on a rising edge where both are high, and a source holds valid and
its payload until the transfer, except on reset. A port whose logic is in
reset holds its ready or valid output low, so nothing is transferred.

2 Ports
=======

The top level ``cm_fuse_top`` has the parameters and ports listed below.

.. table:: Parameters of cm_fuse_top

   ================== ================ =========================================
   Parameter          Default          Description
   ================== ================ =========================================
   FUSE_TABLE         chip fuse table  Fuse table (``cm_fuse_table_t``)
   ARRAY_BITS         2048             Fuses in the array, a power of two, 64 to 2048
   T_READ_RESET       4                Reset value of T_READ
   T_PULSE_RESET      640              Reset value of T_PULSE
   T_SETUP_RESET      64               Reset value of T_SETUP
   T_HOLD_RESET       64               Reset value of T_HOLD
   PULSE_LIMIT_RESET  3                Reset value of the pulse limit
   ================== ================ =========================================

.. table:: Ports of cm_fuse_top

   ================= ===== ====== ==================================================
   Port              Dir   Width  Description
   ================= ===== ====== ==================================================
   clk_i             in    1      Clock, 64 MHz
   rst_ni            in    1      Reset, asynchronous, active low
   test_en_i         in    1      Test enable of the register file and of most clock gates
   psel_i            in    1      APB select
   penable_i         in    1      APB enable
   pwrite_i          in    1      APB write
   paddr_i           in    12     APB byte address
   pwdata_i          in    32     APB write data
   pstrb_i           in    4      APB write strobes
   pprot_i           in    3      APB protection, ignored
   prdata_o          out   32     APB read data
   pready_o          out   1      APB ready
   pslverr_o         out   1      APB error
   irq_o             out   1      Interrupt, level, active high
   sig_valid_i       in    1      Signature valid
   sig_ready_o       out   1      Signature ready
   sig_mem_i         in    5      Signature memory ID
   sig_status_i      in    2      Signature status: 0 untested, 1 pass, 2 repaired,
                                  3 unrepairable (the MBIST's result codes)
   sig_repair_i      in    48     Signature repair value (``cm_repair_t``)
   rep_valid_o       out   1      Repair output valid
   rep_ready_i       in    1      Repair output ready
   rep_mem_o         out   5      Repair output memory ID
   rep_repair_o      out   48     Repair output value (``cm_repair_t``)
   load_done_o       out   1      Load done and nothing pending
   load_ok_o         out   1      Last load found no CRC or format error
   dist_req_i        in    1      Distribute request, asynchronous
   fuse_addr_o       out   11     Bit address (reads use bits 10:3, bits 2:0 zero)
   fuse_read_o       out   1      Read strobe
   fuse_margin_o     out   1      Margin select
   fuse_pgm_en_o     out   1      Program enable
   fuse_pulse_o      out   1      Program pulse
   fuse_rdata_i      in    8      Read data
   fuse_supply_ok_i  in    1      Programming supply good, asynchronous
   ================= ===== ====== ==================================================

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

2.1 Reset timing
----------------

The reset input is taken through two flops, so the internal reset asserts at
the second rising clock edge that samples ``rst_ni`` low and releases at the
second that samples it high, and it changes only at clock edges. ``rst_ni`` must be low for
at least 2 cycles. While the internal reset is active, ``pready_o``,
``sig_ready_o``, ``rep_valid_o``, ``load_done_o``, ``load_ok_o`` and ``irq_o``
are low and ``sig_valid_i`` and ``rep_ready_i`` are ignored, so no transfer
happens on any port. Before it asserts every port works as out of reset, and a
transfer at one of those edges completes on both sides. After power-up the
handshake and status outputs are undefined until the internal reset first
asserts, so the blocks around the fuse controller must be held in reset over
those cycles as well. ``fuse_read_o``, ``fuse_pulse_o`` and ``fuse_pgm_en_o`` are low from
the moment ``rst_ni`` falls until the internal reset releases. The power-up
load starts in the first cycle after the release, so signature ready stays low
until its read passes end. A signature held valid through the reset is taken
after the load's read passes. An APB transfer in progress when the internal
reset asserts is never completed, and a master that is reset by ``rst_ni`` may
leave its transfer in the cycle in which ``rst_ni`` falls or in any later
cycle. A master that still holds PSEL and PENABLE when the internal reset
releases is seen as a new transfer whose first access cycle is the first cycle
after the release.

``test_en_i`` opens every clock gate of the image's register file, so that a
scan test sees its latches follow the write data register, and the clock
gates of the encoder's and decoder's registers. The clock gates of the
register port's, controller's and distributor's registers do not take it.
It must be low in functional operation.

``dist_req_i`` and ``fuse_supply_ok_i`` are synchronized by two flops that
reset to low. A rising edge of the synchronized request is a distribute
request, so a request held high through reset is seen once after it.

3 Signature input
=================

A signature is taken at a rising edge where ``sig_valid_i`` and
``sig_ready_o`` are both high. Ready is high in every cycle in which capture
is allowed (specification section 4.2), no earlier capture is in progress and
no image window read that has waited holds it. Such a read holds ready low for
one cycle at most (section 5.1). A signature is captured within 4 cycles of
its transfer, and ready is high again at most 3 cycles after a transfer while
capture stays allowed. A source may raise valid at any time and holds it and
the payload until the transfer, except that it may withdraw an offer on its
own abort or reset (the MBIST does). Nothing is captured unless valid and
ready are high at one edge.

4 Repair output
===============

A repair value is sent at a rising edge where ``rep_valid_o`` and
``rep_ready_i`` are both high. Valid, memory ID and value hold until the
transfer and change only after it, or at reset. Values are sent in the order
of specification section 6. After a transfer the next pending entry is
offered within 3 cycles.

5 Registers
===========

5.1 Access
----------

The APB4 port is 32 bits wide. An access to a register, or to an address not
in the map, takes exactly one wait state: PREADY is low in the first cycle of
the access phase and high in the second. A read of the image window takes 1 to
6 wait states, because it shares the image's read port with captures and the
repair output. A read that has waited holds signature ready low for one cycle,
so that the next cycle leaves the port free, and goes before the repair output
in that cycle. A write of IMAGE_HI takes 1 to 6 wait states, because it waits
for the capture to be taken. Read data is taken, and a write takes effect, at
the clock edge that ends the first access cycle of a one-wait-state access,
and at the edge before PREADY rises otherwise. Address bits 1:0 are ignored.
Write strobes apply per byte, except on IMAGE_HI, whose write takes bits 15:0
as they are. An access ends with PSLVERR, and changes nothing, in the cases
below, and a read that ends with PSLVERR returns zero.

* The address is not in the map.
* A write to a read-only register.
* A write to CMD with more than one of LOAD, PROGRAM and RAW_READ set.
* A write of LOAD, PROGRAM or RAW_READ to CMD while a sequence runs (BUSY is
  also set in the error register).
* A write to a timing register while a sequence runs.
* A write to IMAGE_HI while capture is refused, or for a memory absent from
  the table (ABSENT is not set).

5.2 Map
-------

The register map is listed below.

.. table:: Register map

   ========= ============ ====== ================= ===============================================
   Offset    Name         Access Reset             Description
   ========= ============ ====== ================= ===============================================
   0x000     ID           RO     0x434D4601        Block identifier
   0x004     CMD          WO     0                 Commands, read as zero
   0x008     STATUS       RO     0                 Sequence and load status
   0x00C     ERROR        W1C    0                 Error causes
   0x010     IRQ_STATUS   W1C    0                 Interrupt causes
   0x014     IRQ_ENABLE   RW     0                 Interrupt enables
   0x018     APPEND       RO     0                 Append pointer, bits 11:0
   0x01C     LAST_LEN     RO     0                 Length of the last session programmed, 10:0
   0x020     COUNT        RO     0                 Sessions, records and unrepairable counts
   0x024     PULSES       RO     0                 Pulse and retry counts
   0x028     T_READ       RW     T_READ_RESET      Read strobe cycles, 7:0
   0x02C     T_PULSE      RW     T_PULSE_RESET     Pulse cycles, 15:0
   0x030     T_PGM        RW     see fields        Setup cycles 15:0, hold cycles 31:16
   0x034     T_LIMIT      RW     PULSE_LIMIT_RESET Pulses per fuse, 3:0
   0x038     RAW_ADDR     RW     0                 Word address 7:0, margin select 8
   0x03C     RAW_DATA     RO     0                 Word read by RAW_READ, 7:0
   0x100+8m  IMAGE_LO(m)  RW     0                 Entry m value bits 31:0
   0x104+8m  IMAGE_HI(m)  RW     0                 Entry m value bits 47:32 and flags
   ========= ============ ====== ================= ===============================================

Unused bits read as zero and ignore writes. The fields are listed below.

.. table:: Register fields

   ============ ======= =============== ========================================================
   Register     Bits    Field           Description
   ============ ======= =============== ========================================================
   CMD          0       LOAD            Start a load
   CMD          1       PROGRAM         Start a program sequence
   CMD          2       DISTRIBUTE      Mark every valid entry pending
   CMD          3       ABORT           Abort a program sequence, ignored otherwise
   CMD          4       RAW_READ        Read the word at RAW_ADDR into RAW_DATA
   STATUS       2:0     SEQ             Running sequence: 0 none, 1 load, 2 program, 3 raw read
   STATUS       3       LOAD_DONE       As ``load_done_o``
   STATUS       4       LOAD_OK         As ``load_ok_o``
   STATUS       5       PENDING         An entry is pending or a transfer is held
   STATUS       6       STRAY_END       The last load ended the data at stray bits
   STATUS       7       DISCARDED       The last LOAD discarded dirty entries
   STATUS       8       CLOSED          The array is closed for programming
   STATUS       11:9    PGM_RESULT      Last PROGRAM: 0 none, 1 ok, 2 nothing, 3 refused,
                                        4 failed, 5 aborted
   STATUS       12      RAW_VALID       RAW_DATA holds the result of the last RAW_READ
   STATUS       13      FORMAT_LOCK     The last load found a format error
   ERROR        8:0     causes          Specification section 8.3
   IRQ_STATUS   0       LOAD_END        A load's read passes ended
   IRQ_STATUS   1       PROGRAM_END     A program sequence ended, whatever its outcome
   IRQ_STATUS   2       ERROR           An error cause was set
   IRQ_STATUS   3       RAW_END         A raw read ended
   IRQ_ENABLE   3:0     enables         One per IRQ_STATUS bit
   COUNT        7:0     SESSIONS        Specification sections 5.2 and 7.1, saturating
   COUNT        15:8    RECORDS         Specification sections 5.2 and 7.1, saturating
   COUNT        23:16   UNREPAIRABLE    Unrepairable signatures since reset, saturating
   PULSES       15:0    PULSES          Pulses since reset, saturating
   PULSES       31:16   RETRIES         Retry pulses since reset, saturating
   IMAGE_HI     15:0    value           Value bits 47:32
   IMAGE_HI     16      VALID           Entry valid (read only)
   IMAGE_HI     17      DIRTY           Entry dirty (read only)
   IMAGE_HI     18      PENDING         Entry pending (read only)
   ============ ======= =============== ========================================================

A write to IMAGE_LO(m) loads a staging register of the port, whatever m is,
and never ends with PSLVERR. A read of IMAGE_LO(m) returns the entry's value
bits 31:0. A write to IMAGE_HI(m) captures the value formed by its bits 15:0
above the staging register for memory m, as a repaired signature would
(specification section 4.2). The value bits of an entry that is not valid,
and every bit of the entries of absent memories, read as zero.

A write to the timing registers takes effect for the next sequence. A CMD
write takes effect at the edge that ends its first access cycle: ABORT is
kept from that edge, and DISTRIBUTE marks the entries pending within 4
cycles of it, as a rising edge of the synchronized ``dist_req_i`` does.
Program enable may stay high for its hold after STATUS.SEQ returns to 0. An
error cause sets its ERROR bit and IRQ_STATUS.ERROR at the same edge, and a
sequence's end sets its IRQ_STATUS bit at the edge at which STATUS.SEQ
returns to 0. ``irq_o`` is high while any IRQ_STATUS bit and its enable are
both set. IRQ_STATUS bits and ERROR bits set in the same cycle as a
write-one-to-clear of the same bit stay set.

6 Requests that meet
====================

The outcome of requests that meet on the image, a command or a port is
listed below. Requests not listed cannot meet, or their order is free and
each takes effect as it would alone.

.. table:: Requests that meet

   ================================================== ==========================================================
   Requests                                           Outcome
   ================================================== ==========================================================
   Signature and IMAGE_HI write in one cycle          The signature is captured first, then the write
   Capture of M while the distributor holds M         The held value is sent, then the new value (pending set
                                                      again)
   Capture of M in the cycle the distributor takes M  The distributor sends the older or newer value, and the
                                                      newer value follows when the older went out
   Capture in progress when LOAD is accepted          The capture completes and is then discarded by the load
                                                      (DISCARDED set when it made the entry dirty)
   Capture in progress when PROGRAM is accepted       The capture completes and is part of the session
   DISTRIBUTE or ``dist_req_i`` during a load         Kept, acts when the read passes end
   DISTRIBUTE or ``dist_req_i`` during a distribution Every valid entry pending again, none lost
   PROGRAM and ABORT in one CMD write                 PROGRAM starts, ABORT is ignored
   ABORT while no program sequence runs               No effect
   LOAD, PROGRAM or RAW_READ while a sequence runs    Refused with PSLVERR and BUSY
   Reset during a pulse                               Pulse ends in the cycle ``rst_ni`` falls
   Reset during a load or a distribution              Load starts again after the release, every valid entry
                                                      is sent again
   Transfer and a reset                               One at an edge before the internal reset asserts
                                                      completes on both sides, none while it is active
                                                      (section 2.1)
   Signature held valid through a reset               Taken after the read passes of the power-up load
   Image window read and a capture of the same entry  The read returns the old or the new value. A capture
                                                      between the reads of IMAGE_LO and IMAGE_HI can give
                                                      halves of two values
   Signature and an image window read that waited     Signature ready low for one cycle, then the read is
                                                      granted and the signature taken
   ABORT after the last word is verified              No effect, the outcome is OK
   ================================================== ==========================================================
