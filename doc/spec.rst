=====================================
imp-watch: debug bridge specification
=====================================

.. contents::
   :local:
   :depth: 1

Overview
========

imp-watch gives a JTAG probe and the host FPGA's SPI link the same access to a
small register file and to NUM_WP hardware watchpoints. A watchpoint that fires
on a cycle of the control sequencer's bus halts the sequencer (``break_o``) and
freezes the sample snapshot buffer (``freeze_o``) one system clock after the edge
that sampled the cycle. Release 2.0 adds magnitude address compares, range pairs
and chained sequences between neighbouring watchpoints, a pass counter and a
selectable action per watchpoint, cross-trigger pins (``trig_o``,
``ext_halt_i``) and an auxiliary register port for companion blocks. The scheme follows "JTAG Debugging Principles", sections
2.4 to 2.6 (scan chain 2, the debug control register, the watchpoint registers and
their worked example); this block is its own design and implements a subset.

Both hosts reach the register file through one 38-bit access record
``{write, address[4:0], data[31:0]}``.

::

            TCK domain                          system domain (clk_i)
  tck tms tdi trst_n
   +---------+  +-------------+  +------------+ | +------------+  +----------+  +-------------+
   | tap_fsm |->| tap_regs    |->| jchan_tck  |=|>| jchan_sys  |->|          |  | wp_unit x N |
   +---------+  | IR, BYPASS, |  | payload,   |<|=| ack, resp. |  | host_arb |->| dbg_regs    |
                | IDCODE, sel,|  | req, READY | | +------------+  | JTAG>SPI |  |  mailbox    |
     tdo <------| debug chain |  +------------+ |                 |          |  +------+------+
                +-------------+                 | +------------+  |          |         | hit
            SCLK domain                         | | spi_port   |->|          |  +------v------+
  sclk cs_n mosi +-----------+ frame, count     | | CS_n sync, |  +----------+  | halt_ctrl   |--> break_o
   ------------->| spi_shift |=================>| | commit,    |                |             |--> freeze_o
   miso <--------|           |<=================| | response   |                +------^------+--> dbgack_o
                 +-----------+ response, clear  | +------------+                       |    --> intdis_o
                                                |          bus_* --> [ bus_sample ] ---+    --> monitor_irq_o
                                                |     ext_halt_i -->                        --> trig_o
                                                |  aux_rdata_i --> dbg_regs --> aux_valid_o, aux_write_o,
                                                |                               aux_addr_o, aux_wdata_o

``=>`` marks a clock-domain crossing. Every crossing is described in `Crossings`_.

Parameters
----------

============= ============= ===========================================================
parameter     default       legal values
============= ============= ===========================================================
NUM_WP        2             1 to 3 (the map has room for three watchpoints)
ADDR_W        32            1 to 32; registers and reads are zero-extended to 32 bits
DATA_W        32            1 to 32; as ADDR_W
CTRL_W        5             5 only: the control-value layout is fixed
IR_W          4             4 only: the opcodes are fixed
IDCODE_VALUE  32'h2A3B4C5D  any value with bit 0 set (IEEE 1149.1 requires it)
EXT_BSCAN     0             0: no external boundary-scan port (its outputs are 0, its
                            input is ignored, its opcodes act as BYPASS); 1: the port
                            is present (see `External boundary-scan port`_);
                            identification bit 16 shows it
============= ============= ===========================================================

Top-level ports
===============

All system-domain inputs are sampled and all system-domain outputs are launched by
``clk_i``. Every output is the output of a flop, except ``spi_miso_o`` and
``spi_miso_oe_o`` (see `SPI slave`_) and the access strobes of the auxiliary port,
``aux_valid_o``, ``aux_write_o`` and ``aux_wdata_o``, which are decodes of the
arbitrated register access, itself a decode of system flops (see `Auxiliary
register port`_).

================== ===== ============ ==========================================================
port               dir   width        meaning
================== ===== ============ ==========================================================
clk_i              in    1            system clock, 500 MHz
rst_ni             in    1            system reset, active low, asynchronous
test_mode_i        in    1            scan test mode, static; tie 0 in function
tck_i              in    1            JTAG test clock, up to 50 MHz, may stop
tms_i              in    1            JTAG mode select, sampled on rising TCK
tdi_i              in    1            JTAG data in, sampled on rising TCK
trst_ni            in    1            JTAG reset, active low, asynchronous
tdo_o              out   1            JTAG data out, changes on falling TCK
tdo_oe_o           out   1            1 in Shift-IR and Shift-DR (pad output enable)
spi_sclk_i         in    1            SPI clock, mode 0, up to 25 MHz, stops between frames
spi_cs_ni          in    1            SPI chip select, active low
spi_mosi_i         in    1            SPI data in, sampled on rising SCLK
spi_miso_o         out   1            SPI data out, changes on falling SCLK and at CS_n fall
spi_miso_oe_o      out   1            1 while CS_n is low
bus_valid_i        in    1            a bus cycle is present this clock
bus_addr_i         in    ADDR_W       bus address A
bus_data_i         in    DATA_W       bus data D
bus_ctrl_i         in    CTRL_W       bus control C: [0] nRW, [2:1] MAS, [3] nOPC, [4] nTRANS
bus_extern_i       in    NUM_WP       EXTERN pin n gates watchpoint n
break_o            out   1            halt the sequencer (1 while halted)
freeze_o           out   1            freeze the snapshot buffer
dbgack_o           out   1            debug acknowledge: halted OR control DBGACK bit
intdis_o           out   1            interrupt disable: control INTDIS bit OR halted
monitor_irq_o      out   1            monitor-mode event pending
mbox_h2c_data_o    out   32           host-to-chip mailbox word
mbox_h2c_valid_o   out   1            host-to-chip word waiting
mbox_h2c_ready_i   in    1            chip takes the word on a clock with valid and ready
mbox_c2h_data_i    in    32           chip-to-host word
mbox_c2h_valid_i   in    1            chip offers a word
mbox_c2h_ready_o   out   1            mailbox can take a chip word (flop, reset 0: 0 until the system
                                        side leaves reset)
trig_o             out   NUM_WP       bit n: one-clock pulse for each fire of watchpoint n (flop)
ext_halt_i         in    1            external halt request, synchronous to ``clk_i``
aux_valid_o        out   1            an AUX_DATA access is performed this clock (decode)
aux_write_o        out   1            the access is a write (decode; meaningful with valid)
aux_addr_o         out   8            AUX_ADDR index (flop)
aux_wdata_o        out   32           write data (decode; meaningful with valid and write)
aux_rdata_i        in    32           read data, sampled on the access edge
bscan_select_o     out   1            external boundary register selected (IR EXTEST or
                                        SAMPLE/PRELOAD); TCK domain, see `External boundary-scan
                                        port`_ for this and the rows below
bscan_reset_o      out   1            TAP in Test-Logic-Reset
bscan_capture_dr_o out   1            Capture-DR with the external register selected
bscan_shift_dr_o   out   1            Shift-DR with the external register selected
bscan_update_dr_o  out   1            Update-DR with the external register selected
bscan_tdi_o        out   1            TDI, passed through
bscan_tdo_i        in    1            serial output of the external register (its rising-TCK flop)
bscan_extest_o     out   1            mode line EXTEST (falling-TCK flop)
bscan_clamp_o      out   1            mode line CLAMP (falling-TCK flop)
bscan_highz_o      out   1            mode line HIGHZ (falling-TCK flop)
================== ===== ============ ==========================================================

Port timing (``constraints/imp_watch.sdc``): every system-domain port, the new
ones included, has 40% of the 2000 ps period outside the block (800 ps input or
output delay on ``clk_i``) and 60% inside, but for ``aux_addr_o`` and
``aux_rdata_i`` (below). Each
``clk_i`` port also has a minimum delay, so that its hold check is real: 35 ps on
an input (the far flop's clock-to-output at the fast corner, an ASAP7 DFFHQNx1
with no logic after it, and a short wire) and -30 ps on an output (a far flop's
hold time of 30 ps).

The read path of the auxiliary port runs from imp-watch through the companion and
back within one period, and its budget sums to the period:

* ``aux_addr_o``, the INDEX flop, is out by 400 ps (20%) after the clock edge at
  ``clk_i`` (output delay 1600 ps); once the clock tree is built, the 400 ps hold
  the flop's clock insertion delay as well as its clock-to-output and wire;
* the companion drives ``aux_rdata_i`` from its flops, through at most a read mux
  selected by its own flops or by ``aux_addr_o``, in the next 600 ps (30%), so
  ``aux_rdata_i`` is in by 1000 ps (input delay 1000 ps);
* the block has the remaining 1000 ps (50%) from the pin to the response flops
  (a read mux and the response flops' setup, with the capture flops' own clock
  insertion delay in its favour).

``aux_valid_o``, ``aux_write_o`` and ``aux_wdata_o`` are decodes with the 60% on
chip, out by 1200 ps: a companion takes them only into its flops on the access
edge (800 ps to their setup) and never into its read data.

Clocks and resets
=================

Three clocks, mutually asynchronous: ``clk_i`` (2000 ps), ``tck_i`` (20000 ps) and
``spi_sclk_i`` (40000 ps). TCK and SCLK run only while their host has something
to send.

================ =========================== ========================================================
domain           reset                       why it is safe
================ =========================== ========================================================
system           ``rst_ni`` through a reset  asynchronous assert, release on ``clk_i`` through two
                 synchronizer                flops; every system flop that holds control or a
                                             software-visible value is reset. Watchpoints come out
                                             disabled.
TCK, TAP         ``trst_ni`` directly        resets the TAP to Test-Logic-Reset, the IR to IDCODE,
                                             the select register, the shift counter and the access
                                             window. TRST_n release is slow against TCK by IEEE
                                             1149.1 use (TMS high at release holds the TAP in
                                             Test-Logic-Reset), so no release synchronizer is used.
TCK, channel     ``rst_ni`` through a reset  the TCK half of the request channel (req, ack
                 synchronizer on ``tck_i``   synchronizer, pending events) resets with the system
                                             half, so both halves always restart together. TRST_n
                                             never touches it: a request already launched completes
                                             once, and its payload is never reset.
SCLK             ``spi_frame_rst_n`` from    the frame state (bit counter, MISO bit index) is
                 the system domain           cleared by a system flop, asserted during system reset
                                             and for one system clock after each frame is
                                             committed. It is released only while the synchronized
                                             CS_n is high, when SCLK is idle (mode 0), so no
                                             recovery path is live; after system reset it is held
                                             until CS_n is seen high.
================ =========================== ========================================================

A frame in progress when system reset is released meets a frame state that is
held clear until CS_n rises; its bit count is short, and it is dropped with a
frame error.

Scan test mode. ``test_mode_i`` is static: tied 0 in function, set only by a
scan test. When 1, each asynchronous reset that the block makes itself (the
system reset synchronizer's output, the TCK channel's reset synchronizer's output
and the SPI frame reset) is replaced by ``rst_ni``, so that a scan flow controls
every asynchronous reset from a pin; ``trst_ni`` stays as it is. The bypass is
one cell, ``iw_rst_mux``, inside the reset synchronizer and on the frame reset's
output; the units keep their ``rst_ni`` ports. With ``test_mode_i`` = 1 a pulse on
``rst_ni`` resets every system flop, the channel's TCK half and the SCLK frame
state with no clock edge. The SDC holds the pin at 0 for functional timing
(``set_case_analysis``).

Power-up of the TAP. IEEE 1149.1 requires Test-Logic-Reset at power-up, and the
TAP has no power-on detector of its own. Drive ``trst_ni`` from the chip's
power-on reset ANDed with the TRST_n pin, or from the power-on reset alone where
the port has no TRST_n pin; until the first ``trst_ni`` pulse the TAP state is
unknown (five TCK edges with TMS high still reach Test-Logic-Reset). The
gate-level reset bench drives ``trst_ni`` that way.

JTAG side
=========

TAP controller
--------------

The sixteen-state IEEE 1149.1 controller, state register on rising ``tck_i``,
reset to Test-Logic-Reset by ``trst_ni``. Five TCK rising edges with TMS high
reach Test-Logic-Reset from any state. State codes (``IW_TAP_*``):

============== ==== ============== ==== ============== ==== ============== ====
state          code state          code state          code state          code
============== ==== ============== ==== ============== ==== ============== ====
Exit2-DR       0    Update-DR      5    Exit2-IR       8    Run-Test/Idle  C
Exit1-DR       1    Capture-DR     6    Exit1-IR       9    Update-IR      D
Shift-DR       2    Select-DR      7    Shift-IR       A    Capture-IR     E
Pause-DR       3    Select-IR      4    Pause-IR       B    Test-Logic-Rst F
============== ==== ============== ==== ============== ==== ============== ====

Instructions
------------

IR is 4 bits, shifted LSB first. Capture-IR loads 0b0001. The IR updates on the
falling TCK edge in Update-IR and is set to IDCODE on the falling edge in
Test-Logic-Reset (and asynchronously by TRST_n).

========== ======== ===================================================================
opcode     name     register between TDI and TDO
========== ======== ===================================================================
0b0000     EXTEST   EXT_BSCAN = 1: the external boundary register; 0: BYPASS
0b0011     SAMPLE/  EXT_BSCAN = 1: the external boundary register; 0: BYPASS
           PRELOAD
0b0101     CLAMP    BYPASS (EXT_BSCAN = 1: with the CLAMP mode line)
0b0111     HIGHZ    BYPASS (EXT_BSCAN = 1: with the HIGHZ mode line)
0b0010     SCAN_N   scan-chain select register, 4 bits
0b1100     INTEST   the chain named by the select register
0b1110     IDCODE   32-bit identification register, captures IDCODE_VALUE
0b1111     BYPASS   1-bit bypass register, captures 0
any other  BYPASS   1-bit bypass register, captures 0
========== ======== ===================================================================

imp-watch has no boundary-scan register of its own. With EXT_BSCAN = 1 the four
boundary-scan opcodes drive the external boundary-scan port, where a boundary
register such as ``imp_bscan_chain`` (specification "imp_bscan: boundary-scan
block specification") hangs; with EXT_BSCAN = 0 they act as BYPASS, as in
release 1.0.

Data registers and their lengths
--------------------------------

Every DR shifts on rising TCK in Shift-DR, TDI entering the MSB, bit 0 leaving
first. A counter reset in Capture-DR counts rising edges in Shift-DR and saturates
at 63; it decides whether an Update-DR is honoured.

============== ====== ======================== =================================================
register       length capture                  Update-DR
============== ====== ======================== =================================================
select         4      0b1000                   count 4: load (falling edge); other count:
                                               unchanged, JTAG length event
debug chain    38     READY, address echo,     count 38: launch a request (falling edge, see
(INTEST sel 2)        read data                below); other count: dropped, JTAG length event
one-bit chain  1      0                        none (INTEST with any other select value)
IDCODE         32     IDCODE_VALUE             none
BYPASS         1      0                        none
============== ====== ======================== =================================================

The select register resets to 0 (TRST_n or Test-Logic-Reset), so INTEST selects
the one-bit chain until the select register is loaded with 2.

TDO is the selected register's bit 0 (the IR's bit 0 in Shift-IR), retimed into a
flop on falling TCK; ``tdo_oe_o`` is a falling-edge flop, 1 in Shift-IR and
Shift-DR.

Debug chain frame
-----------------

Bit 37 is the write bit, bits 36:32 the register address, bits 31:0 the data;
data bit 0 is shifted first, the write bit last. The worked example of "JTAG
Debugging Principles", section 2.6, writes the frame ``1, 00000, 0x0000003F``:
bit 37 = 1, address 0, data 0x3F. A read is a frame with bit 37 = 0 and its data
arrives in the next scan's capture.

Capture-DR loads ``{READY, address echo[4:0], read data[31:0]}``:

* READY = 1 when the channel is free: the last request's ack has been seen in
  the TCK domain (or no request was ever launched). Bits 36:0 are then the last
  JTAG access's address and read data (0 after a write; 0 before any access).
  READY = 1 is a promise: the Update-DR of that scan (38 bits) is executed, at
  any ratio of the clocks, within the landing budget of `Crossings`_, since only
  that Update-DR can occupy the channel between the capture and it (see `JTAG
  request channel`_).
* READY = 0 while a request is in flight and its ack has not been seen, or while
  the channel's TCK half is held in reset by the system reset; bits 36:0 read 0.
  The Update-DR of a scan that captured READY=0 is never executed. The first such
  dropped Update-DR after an executed access (or after reset) raises the JTAG
  overrun event; further drops before the next executed access raise none. The
  flag means "some Update-DR was dropped"; one event is enough to set it, and an
  event-only request per retry would keep the channel busy against a debugger
  that retries at a fixed interval shorter than a handshake. A debugger repeats
  the same scan until it captures READY=1.

At the rated clocks (system clock 10 times TCK) a request completes in under 5
system clocks, so a debugger that passes through Run-Test/Idle for one TCK between
scans (OpenOCD's default) always captures READY=1. Going from Update-DR straight
to Select-DR-Scan leaves as few as two rising TCK edges for the ack synchronizer
and may capture READY=0.

External boundary-scan port
---------------------------

With EXT_BSCAN = 1 imp-watch's TAP drives a boundary register outside the block.
Every port signal is in the TCK domain:

=================== ===================================================================
signal              value
=================== ===================================================================
bscan_select_o      IR = EXTEST or SAMPLE/PRELOAD (a decode of the falling-edge IR)
bscan_reset_o       TAP state Test-Logic-Reset (Moore decode)
bscan_capture_dr_o  Capture-DR AND bscan_select_o
bscan_shift_dr_o    Shift-DR AND bscan_select_o
bscan_update_dr_o   Update-DR AND bscan_select_o
bscan_tdi_o         ``tdi_i``
bscan_tdo_i         the external register's bit nearest TDO; imp-watch's TDO flop takes it
                    on falling TCK while the external register is selected
bscan_extest_o      falling-edge flop: 1 while the IR holds EXTEST
bscan_clamp_o       falling-edge flop: 1 while the IR holds CLAMP
bscan_highz_o       falling-edge flop: 1 while the IR holds HIGHZ
=================== ===================================================================

The external register captures on the rising edge leaving Capture-DR, shifts on
each rising edge in Shift-DR and updates on the falling edge in Update-DR.
imp-watch counts nothing for it: whatever the number of shifts, the Update-DR
decode is given (IEEE 1149.1 has no length check), and no JTAG length event is
raised. SAMPLE/PRELOAD raises no mode line. CLAMP and HIGHZ put BYPASS between TDI
and TDO while their mode line is 1.

The mode lines load on the falling TCK edge in Update-IR, from the decode of the
value the IR loads on the same edge, so each is valid from that Update-IR to the
falling edge of the next Update-IR. The falling edge in Test-Logic-Reset clears
all three (the IR becomes IDCODE), and ``trst_ni`` low clears them
asynchronously; either returns the external pins to function. At most one is 1.
With EXT_BSCAN = 0 every port output is 0 and ``bscan_tdo_i`` is not read.

The decodes are steady across the edges that use them: the state decodes change
just after a rising edge, ``bscan_select_o`` only at a falling edge in Update-IR
or Test-Logic-Reset. ``bscan_tdo_i`` has half a TCK period, from the rising edge
that shifts the external register to the falling edge that retimes it, for the
external register's clock-to-output and the wiring. TDO stays a falling-TCK flop.

::

   TCK       /~~~\___/~~~\___/~~~\___/~~~\___/~~~\___ ..     /~~~\___/~~~\___/~~~\___/~~~\___
   state     |Upd-IR |Sel-DR |Cap-DR |Sh-DR  |Sh-DR  |..     |Sh-DR  |Ex1-DR |Upd-DR |RTI
   extest    ____/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   select    ____/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   capture   ________________/~~~~~~~\_______________________________________________________
   shift     ________________________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\_______________________
   update    ________________________________________________________________/~~~~~~~\_______
   tdo_i     xxxxxxxxxxxxxxxxxxxxxxxx|bit 0  |bit 1  | ..    |last   |xxxxxxxxxxxxxxxxxxxxxxx
   tdo       xxxxxxxxxxxxxxxxxxxxxxxxxxxx|bit 0  |bit 1  | ..    |last   |xxxxxxxxxxxxxxxxxxx

Eight characters per TCK period. The mode line and ``bscan_select_o`` change at
the falling edge in Update-IR; the external register captures on the rising edge
leaving Capture-DR, so ``bscan_tdo_i`` shows its bit 0 from there and imp-watch's
``tdo_o`` from the next falling edge; the update edge is the falling edge in
Update-DR.

Access window
-------------

A TCK flop ``tr_window`` is set on the rising edge that leaves Capture-DR of the
debug chain and cleared on the rising edge that leaves Update-DR (or by
Test-Logic-Reset). Together with the system side's pending request it forms the
JTAG access window that refuses colliding SPI frames.

SPI slave
=========

Mode 0 (CPOL 0, CPHA 0), slave, MSB first, 40-bit frame:

======= ====== ==================================================
bits    width  field
======= ====== ==================================================
39:38   2      leading bits, must be 0
37      1      write
36:32   5      address
31:0    32     data
======= ====== ==================================================

MOSI is sampled on rising SCLK. A bit counter (cleared by the frame reset)
counts rising edges and saturates at 41. At the CS_n rise the frame is valid when
the count is exactly 40 and both leading bits are 0; any other frame is dropped
with a frame error.

MISO carries, during a frame, the response of the previous frame, MSB first:

======= ====== ======================================================================
bits    width  field
======= ====== ======================================================================
39      1      BUSY: the previous frame was refused because it overlapped the JTAG access window
38      1      ERROR: the previous frame was dropped (bad length or a leading 1)
37      1      DONE: the previous frame was executed
36:32   5      address echo of the previous frame (0 unless DONE)
31:0    32     read data of the previous frame (0 after a write, or unless DONE)
======= ====== ======================================================================

The first response after reset is all zero. ``spi_miso_o`` = response bit
(39 - index), where the index counts falling SCLK edges since the frame reset; it
is 0 once the index reaches 40. MISO's first bit is due at the CS_n fall, before
any SCLK edge, so it can't come from an SCLK flop: it is a 40-to-1 mux of the
response register (system flops, static for the whole frame) selected by the
falling-edge index flop. The select changes only just after a falling edge, so
MISO settles a mux delay after the falling edge and is stable for the half period
before the master's rising sampling edge. ``spi_miso_oe_o`` is ``!spi_cs_ni``,
for the same reason.

Minimum CS_n high time
----------------------

``t_CSH(min)`` = **6 system clocks** (12 ns at 500 MHz). In that time the system
side synchronizes the CS_n rise (at most 3 edges), commits the frame and writes
the response (edge 4 at the latest), then asserts the frame reset on the next edge
(edge 5 at the latest) and releases it one edge later (edge 6 at the latest), all
before the earliest CS_n fall. A master that raises CS_n for less may have the next frame cut by the
frame reset; it is then dropped with a frame error. With CS_n high for less than
about one system clock the synchronizer may never see the rise: the frame before
the gap is then never committed (no DONE, no ERROR, no access), its bits join the
next frame, and the two are dropped as one frame with one SPI_FRAME error; during
the second frame MISO does not carry the first frame's response.

Minimum CS_n low time
---------------------

``t_CSL(min)`` = **3 system clocks** (6 ns at 500 MHz). CS_n reaches the system
side through a two-flop synchronizer, so a frame whose CS_n low is shorter than
about two system clocks (possible with a slow system clock) may never be seen: no
commit follows its CS_n rise, its bits join the next frame, and that frame is then
dropped (ERROR, SPI_FRAME).

Register map
============

Addresses are 5 bits. Reserved addresses and reserved bits read 0 and ignore
writes. Reads of read-only registers have no side effects, except the mailbox data
register, which pops, and AUX_DATA, whose read a companion may take as a pop. W1C: writing 1 clears the bit, writing 0 leaves it; an event
on the same edge wins over the clear.

============ ======================= ==========================================
address      register                access
============ ======================= ==========================================
0x00         debug control           RW
0x01         debug status            RO, bits 7:4 W1C
0x02         halt cause              W1C
0x03         hit capture control     RO
0x04         mailbox control         RO, bits 3:2 W1C
0x05         mailbox data            write pushes host-to-chip, read pops
                                     chip-to-host
0x06         hit capture address     RO
0x07         hit capture data        RO
0x08+8n ..   watchpoint n registers  RW, n < NUM_WP (see below)
0x0E+8n
0x0F         AUX_ADDR                RW, whatever NUM_WP
0x17         AUX_DATA                access goes to the auxiliary port, whatever
                                     NUM_WP
0x1F         identification          RO
others       reserved                read 0
============ ======================= ==========================================

0x00 debug control (reset 0):

===== ========= =========================================================
bit   name      meaning
===== ========= =========================================================
0     DBGACK    drives ``dbgack_o`` (ORed with halted)
1     DBGRQ     debug request: halts with cause REQ while 1
2     INTDIS    drives ``intdis_o`` (ORed with halted)
3     SBZ       should be zero: always reads 0, writes ignored
4     MON_EN    monitor mode: ACTION 00 fires raise events instead of halting
5     DISABLE   blocks every watchpoint match (not ``ext_halt_i``)
===== ========= =========================================================

The worked example writes 0x3F and reads back 0x37.

0x01 debug status (reset 0x04: IFEN is 1 while ``intdis_o`` is 0):

===== ============== ================================================================
bit   name           meaning
===== ============== ================================================================
0     DBGACK         ``dbgack_o`` as it stands
1     DBGRQ          control DBGRQ bit
2     IFEN           interrupts enabled: NOT ``intdis_o``
3     HALTED         some halt-cause bit (WPn, REQ or EXT) is set; equals ``break_o``
4     JTAG_LEN       sticky: a debug-chain or select Update-DR after a wrong count
5     JTAG_OVERRUN   sticky: a 38-bit scan not executed because its capture showed READY=0
6     SPI_FRAME      sticky: an SPI frame dropped (length or leading bit)
7     SPI_BUSY       sticky: an SPI frame refused: it overlapped the JTAG access window
===== ============== ================================================================

0x02 halt cause (reset 0, W1C):

====== ======= ==================================================================
bits   name    set by
====== ======= ==================================================================
2:0    WP2:0   a fire of that watchpoint with a halt action (see `Actions`_)
3      REQ     DBGRQ; it stays set while DBGRQ is 1
4      EXT     ``ext_halt_i`` sampled high; stays set while it is sampled high
10:8   MON2:0  a fire of that watchpoint with a monitor-event action
====== ======= ==================================================================

Bits of watchpoints at or above NUM_WP read 0.

0x03 hit capture control (reset 0):

====== ======= ==================================================================
bits   name    meaning
====== ======= ==================================================================
4:0    C       bus control of the captured cycle
10:8   EXTERN  its EXTERN pins
18:16  WP      the watchpoints that fired with a halt or monitor-event action on
               the capturing edge (trigger-only fires are not recorded)
19     EXT     the capturing edge set EXT from a sampled ``ext_halt_i`` (see
               `Hit capture`_)
31     VALID   the capture holds an event
====== ======= ==================================================================

0x04 mailbox control (reset 0): bit 0 H2C_FULL (a host word waits for the chip),
bit 1 C2H_FULL (a chip word waits for the host), bit 2 H2C_OVERFLOW (sticky, W1C:
a host write found H2C_FULL), bit 3 C2H_EMPTY_READ (sticky, W1C: a host read found
C2H_FULL clear).

0x05 mailbox data: a write stores the word and sets H2C_FULL, or is dropped with
H2C_OVERFLOW if H2C_FULL is already set. A read returns the chip word and clears
C2H_FULL, or returns 0 with C2H_EMPTY_READ if C2H_FULL is clear.

0x06, 0x07 hit capture address and data (reset 0), zero-extended.

0x0F AUX_ADDR (reset 0): bits 7:0 INDEX, the auxiliary register addressed by
AUX_DATA; bit 31 AUTOINC, INDEX steps by one (mod 256) after each AUX_DATA access,
read or write. Other bits read 0. See `Auxiliary register port`_.

0x17 AUX_DATA: a read returns ``aux_rdata_i`` as it stands on the access edge; a
write sends the data on ``aux_wdata_o``. Nothing is stored in the block.

0x1F identification:

====== ========== =================================================================
bits   name       value
====== ========== =================================================================
7:0    VERSION    0x02
11:8   NUM_WP     the NUM_WP parameter
16     EXT_BSCAN  the EXT_BSCAN parameter: 1 when the external boundary-scan port is
                  present
others            0
====== ========== =================================================================

Watchpoint registers, at 0x08 + 8n + index (all reset 0):

===== ==================== ========================================================
index register             bits
===== ==================== ========================================================
0     address value        ADDR_W - 1 : 0
1     address mask         ADDR_W - 1 : 0 (1 = ignore the bit)
2     data value           DATA_W - 1 : 0
3     data mask            DATA_W - 1 : 0 (1 = ignore the bit)
4     control value        see below
5     control mask         7 RANGE, 6 CHAIN, 5 EXTERN, 4 nTRANS, 3 nOPC, 2:1 MAS,
                           0 nRW (1 = ignore the bit); bits 31:8 read 0
6     PASS                 15:0 matches still to pass before the watchpoint fires;
                           a write loads it, a read returns what remains; bits 31:16
                           read 0
7     (global)             0x0F AUX_ADDR, 0x17 AUX_DATA, 0x1F identification; never
                           a watchpoint register
===== ==================== ========================================================

Control value (index 4), bits 31:13 read 0:

====== ========== ===============================================================
bits   name       meaning
====== ========== ===============================================================
0      nRW        compared with C[0]
2:1    MAS        compared with C[2:1]
3      nOPC       compared with C[3]
4      nTRANS     compared with C[4]
5      EXTERN     compared with ``bus_extern_i[n]``
6      CHAIN      compared with the CHAIN input: the chain latch of watchpoint n+1
7      RANGE      compared with the RANGE input: the match of watchpoint n+1 on the
                  same cycle
8      ENABLE     the watchpoint can match
10:9   ADDR_MODE  address compare, see `Address modes`_
12:11  ACTION     what a fire does, see `Actions`_
====== ========== ===============================================================

At reset every field is 0: ADDR_MODE 00 and ACTION 00 are the 1.0 behaviour.
RANGE and CHAIN obey value/mask like every other compared bit, so a setup that
means to ignore its neighbour sets control mask bits 7:6 to 1 (RANGE and CHAIN
value 0 with mask 0 match only while the neighbour's match and latch are 0).

Watchpoint rule
===============

A bit matches when it equals the value bit or its mask bit is 1. "JTAG Debugging
Principles", section 2.6, prints the operator as XOR, but its own recipe (address
mask 0 to hit one address, data mask all ones to ignore data) needs this equality
reading.

Match
-----

Watchpoint n matches the cycle sampled at edge N when all of these hold, every
register as it stands after edge N:

::

   match_n = ENABLE_n & !DISABLE & bus_valid
           & address term (ADDR_MODE_n)
           & every bit of D matches data value/mask
           & every bit of {RANGE_in, CHAIN_in, EXTERN pin n, C[4:0]}
             matches control value/mask bits 7:0

   RANGE_in(n) = match_(n+1) of the same cycle      (0 for n = NUM_WP-1)
   CHAIN_in(n) = chain latch of watchpoint n+1      (0 for n = NUM_WP-1)

A disabled neighbour's match is 0, so a range partner must be enabled. A partner
that should only qualify its neighbour and not act itself uses ACTION = 10
(trigger only). RANGE sees the partner's match, not its fire: the partner's pass
counter and the halted state do not enter it.

Address modes
-------------

With M the address mask, V the address value and A the sampled address, all
ADDR_W bits wide and compared unsigned; masked bits are cleared on both sides:

========== ===================================== ====================================
ADDR_MODE  address term                          use
========== ===================================== ====================================
00         every bit of A matches V/M            one address or an aligned block (1.0)
01         (A & ~M) >= (V & ~M)                  lower bound of a range
10         (A & ~M) <  (V & ~M)                  upper bound (exclusive) of a range
11         (A & ~M) != (V & ~M)                  any address but one (or one block)
========== ===================================== ====================================

Mode 11 is the complement of mode 00, and mode 10 the complement of mode 01.
With M all ones, mode 01 always holds and modes 10 and 11 never do.

Pass counter and fire
---------------------

A *counted match* is ``match_n`` while not halted (``break_o`` = 0 before the
edge). Each watchpoint has a 16-bit count (the PASS register) and a flop
ZERO_n = (count = 0), loaded on the same edges as the count; the fire decision
sees only ZERO_n, never the counter's arithmetic::

   fire_n = match_n & !halted & ZERO_n

On the edge that ends the compare (N+1):

========================================= ==========================================
event at N+1                              count and ZERO after N+1
========================================= ==========================================
write of PASS lands                       the written bits 15:0; ZERO = (written = 0)
counted match, ZERO = 0, no write         count - 1; ZERO = (count = 1)
counted match, ZERO = 1, no write         unchanged (0): it fires, and every later
                                          counted match fires too
otherwise                                 unchanged
========================================= ==========================================

So the action happens on the (PASS+1)th counted match, and the count never wraps.
A write landing on the same edge as a decrement wins. A PASS write landing at edge
N is seen by the compare of the cycle sampled at N (count and ZERO change
together, so it sees wholly old or wholly new PASS state). PASS = 0 (the reset
value) fires on the first match, as in 1.0.

Chain latch
-----------

Watchpoint m (m >= 1) has a chain latch; it is CHAIN_in of watchpoint m-1.
Watchpoint 0 has none. The latch changes on an edge by this priority:

======== ============================================================ ===========
priority event on the edge                                             latch after
======== ============================================================ ===========
1        a write of watchpoint m's control value lands, or a halt     0
         starts (``halted`` rises on this edge, from any cause)
2        fire_m                                                       1
3        fire of watchpoint m-1 (the dependent: a one-shot sequence)  0
--       otherwise                                                    held
======== ============================================================ ===========

System reset clears it. Because a halt start wins over the set, a first step that
halts leaves the latch clear; the first step of a sequence uses ACTION 01 or 10.

Actions
-------

====== ================================================================================
ACTION a fire of watchpoint n does
====== ================================================================================
00     halt: sets WPn, ``break_o`` (as 1.0); a monitor event instead when MON_EN = 1
01     monitor event: sets MONn (``freeze_o``, ``monitor_irq_o``), no halt, whatever
       MON_EN
10     trigger only: no cause bit, no halt, no freeze, no capture
11     halt: sets WPn whatever MON_EN
====== ================================================================================

Every fire, any action, pulses ``trig_o[n]`` at N+1, sets the chain latch of
watchpoint n (if n >= 1) and clears the latch of watchpoint n+1, under the
priorities above. Fires are ignored while halted, as hits are in 1.0, so nothing
of the above happens then (and the pass count does not move).

Examples
--------

Stop on a write to one bank address with nOPC = 1: address value = the address,
address mask = 0, data mask = 0xFFFFFFFF, control value = 0x109 (ENABLE, nOPC,
nRW), control mask = 0xF6 (ignore RANGE, CHAIN, EXTERN, nTRANS and MAS).

Address range lo <= A < hi, halting on watchpoint 0 (address masks 0, data masks
0xFFFFFFFF): watchpoint 1 address value hi, control value 0x1500 (ENABLE, ADDR_MODE
10, ACTION 10), control mask 0xFF (it ignores its own control bits); watchpoint 0
address value lo, control value 0x380 (ENABLE, RANGE, ADDR_MODE 01), control mask
0x7F. RANGE value 0 with mask 0 instead excludes the partner's addresses.

"B only after A", once: watchpoint 1 watches A with ACTION 10; watchpoint 0
watches B with CHAIN value 1 and control mask 0xBF (only CHAIN compared). The fire
of watchpoint 0 clears watchpoint 1's latch, so the next B needs a new A.

System pipeline and break latency
=================================

::

   edge N                                 edge N+1
     | bus_sample: valid, A, D, C, EXTERN,  | halt_ctrl: cause, break_o, freeze_o,
     | ext_halt registered (stage s1)       | dbgack_o, intdis_o, monitor_irq_o,
     |                                      | trig_o; wp_unit: PASS count, ZERO,
     |                                      | chain latch; dbg_regs: hit capture
     +-> wp_unit compare x NUM_WP -> match -> (RANGE into n-1) -> fire --+

The cycle on the bus before edge N is sampled at N; the watchpoints compare it
against their registers as they stand after N; ``break_o`` rises at N+1. One
compare stage, no pipelining of the hit path: break latency is exactly 1 clock
after the sampling edge, through RANGE, CHAIN, the magnitude compares and the pass
counter alike. RANGE ripples combinationally from watchpoint NUM_WP-1 down to
watchpoint 0 inside that one clock; CHAIN and ZERO are flops.

Writes that land at edge N are seen by the compare of the cycle sampled at N; a
write landing at N+1 is not. Every register's bits change on one edge, so a
compare sees each register wholly old or wholly new. To change several registers
of one watchpoint without a mixed compare, clear ENABLE (or set DISABLE) first.

Halt protocol
=============

``halted`` = any of cause WPn, REQ or EXT is set. All outputs below are flops
loaded from next-state values, so they change on the same edge as the cause bits.

* **Fire, halt action** (ACTION 11, or ACTION 00 with MON_EN = 0): cause WPn is
  set for every such watchpoint that fired; ``break_o`` and ``freeze_o`` rise at
  N+1.
* **Fire, monitor-event action** (ACTION 01, or ACTION 00 with MON_EN = 1): MONn
  is set; ``freeze_o`` and ``monitor_irq_o`` rise at N+1; no halt. Clearing the
  MON bits releases ``freeze_o`` and ``monitor_irq_o``.
* **Fire, trigger only** (ACTION 10): only ``trig_o[n]``, the pass counter and
  the chain latches.
* **While halted** every match is ignored: the sequencer is stalled and its bus
  holds no new cycle. A match in the cycle after a halting one is therefore not
  counted, fires nothing and pulses no ``trig_o``.
* **External halt**: ``ext_halt_i`` is registered by the bus sample stage at edge
  N with the bus; at N+1 cause EXT is set and the block halts exactly as for a
  watchpoint halt (``break_o``, ``freeze_o``). EXT is set also while already
  halted (no new halt start then), is not blocked by DISABLE or MON_EN, and a W1C
  clear of EXT while ``ext_halt_i`` is still sampled high loses to the event, so
  the block stays halted. The source owns its own arming.
* **Debug request**: REQ is set on the same edge as the control write that sets
  DBGRQ lands (in either mode), so DBGACK follows DBGRQ within the crossing
  budget. REQ stays set while DBGRQ is 1.
* **Resume**: write DBGRQ = 0, then write ones to the cause bits.
  ``break_o`` falls on the edge the last cause bit clears.
* ``dbgack_o`` = halted OR DBGACK; ``intdis_o`` = INTDIS OR halted;
  ``freeze_o`` = halted OR any MON bit; ``monitor_irq_o`` = any MON bit;
  ``break_o`` = halted.
* A halt starts on the edge where ``halted`` rises (from any cause); that edge
  clears every chain latch.

Hit capture
-----------

A capture event on edge N+1 is a fire recorded as WPn or MONn, or an EXT set from
``ext_halt_i`` sampled at N while not halted (an EXT that starts a halt or meets a
monitor event; EXT sampled while already halted records nothing). The first
capture event that finds VALID = 0 loads the sampled A, D, C and EXTERN pins of
the cycle sampled at N (whatever its ``bus_valid``: they are the pins' values at
N), the WP field (fires with a halt or monitor-event action on that edge), the EXT
bit, and sets VALID. The capture is held until every cause and MON bit is clear;
VALID then clears on that edge; C, EXTERN, WP, EXT and the hit capture address and
data keep the last capture (meaningful only with VALID). A DBGRQ halt and a trigger-only fire capture
nothing.

Auxiliary register port
=======================

Companion blocks reach registers of their own through AUX_ADDR (0x0F) and
AUX_DATA (0x17), without growing the 5-bit map. An access to AUX_DATA is one
``clk_i`` cycle on the port, the cycle in which the register file performs the
access (the arbitrated access of `Host arbitration`_)::

   clk_i        _/~~\__/~~\__/~~\__
   access         | AUX_DATA |           (ha_acc_valid, address 0x17)
   aux_valid_o  __/~~~~~~~~~~\______
   aux_write_o  ==X  write   X======
   aux_addr_o   ==X  INDEX   X INDEX+1  (with AUTOINC)
   aux_wdata_o  ==X  data    X======
   aux_rdata_i  ==X  sampled X           (read: into the JTAG or SPI response)
                           ^ access edge

* ``aux_valid_o``, ``aux_write_o`` and ``aux_wdata_o`` are decodes of the
  arbitrated access (which comes from the JTAG channel's and the SPI port's flops
  through the arbiter): valid = access & address = AUX_DATA. They are not flops;
  the SDC budget of `Top-level ports`_ covers them. ``aux_wdata_o`` and
  ``aux_write_o`` carry every arbitrated access whatever its address, so they
  change without valid during accesses to other registers, and are 0 between
  accesses; a companion uses them only with valid.
* ``aux_addr_o`` is the INDEX flop of AUX_ADDR.
* ``aux_rdata_i`` is sampled on the access edge as the read data (zero wait
  states), so a companion answers from flops and may pop on the access edge
  (it sees valid and not write at that edge). It is ignored on a write.
* With AUTOINC = 1, INDEX steps by one, modulo 256, on the access edge, after the
  access used the old INDEX.
* One host access is one ``aux_valid_o`` cycle: JTAG and SPI stay one access per
  scan or frame, and the 4-clock landing budget stands (an AUX_DATA write reaches
  the port within it).

Crossings
=========

Budget: a write reaches the comparators within **4 system clocks**, counted from
the TCK falling edge in Update-DR (JTAG) or the CS_n rising edge (SPI) to the
system edge after which the new value is in the register; edge 1 is the first
system edge after that event. DBGRQ to DBGACK has the same budget. Leaving system
reset, the channel's TCK half may be out of reset before the system half (the two
reset synchronizers release on their own clocks): a scan that captures READY=1
then is executed once the system half is out of reset, and its budget counts from
the later of its Update-DR fall and that release.

============================ ============== =============== ===============================
path                         kind           from            to
============================ ============== =============== ===============================
req (toggle)                 2-flop sync    TCK (falling)   system
payload (41 bits)            quasi-static   TCK (both)      system, read while req != ack
ack (toggle)                 2-flop sync    system          TCK (rising)
JTAG response (37 bits)      quasi-static   system          TCK, read at Capture-DR, READY=1
access window                2-flop sync    TCK (rising)    system
CS_n                         2-flop sync    pin             system
SPI frame, count             quasi-static   SCLK            system, read at the CS_n rise
SPI response (40 bits)       quasi-static   system          MISO, static while CS_n is low
SPI frame reset              async reset    system          SCLK flops, released, CS_n high
============================ ============== =============== ===============================

Only the synchronizer wrappers (``iw_sync``, ``iw_rst_sync``) hold synchronizer
flops. The SDC (``constraints/imp_watch.sdc``) puts the three clocks in
asynchronous groups that still time the paths given an exception
(``-allow_paths``), and bounds every payload and quasi-static path, every
synchronizer input and the SPI response to ``spi_miso_o`` by one system period on
the data path alone (``set_max_delay -ignore_clock_latency`` with no hold check,
OpenSTA's form of ``-datapath_only``). ``make sta`` fails on a crossing with no
bound. The frame reset's release is a false path: it happens only while CS_n is
high and SCLK idle. In simulation, the plusarg ``+iw_sync_jitter`` makes ``iw_sync`` add a
random extra cycle to each bit on each change, so that a multi-bit value crossing
through independent synchronizers would tear in the tests.

JTAG request channel
--------------------

Two-phase (toggle) handshake between ``iw_jchan_tck`` and ``iw_jchan_sys``: each
request is one change of req, each answer one change of ack, and the channel is
free as soon as the TCK side sees ack equal to req again. There is no return
phase, so the channel is free one ack synchronization after the access, whatever
the ratio of the clocks::

   TCK   busy = req != ack_sync; free = !busy
   TCK   rising edge, free: record <= debug shift register
   TCK   falling edge, free: {ovr, len, access} <= this edge's event decodes
   TCK   launch (falling edge, free): req <= !req
   sys   req_sync != ack -> perform the access on this edge, write response, ack <= req_sync
   TCK   ack_sync == req -> free again; READY = 1 from here

Timing: req changes at the Update-DR fall; the first synchronizer flop samples it
at edge 1 (or, if that edge is missed, at 2), the second at 2 (or 3), and the
access happens at edge 3 (or 4) directly from the synchronizer output, with no
further stage. The record is loaded on every rising TCK edge while the channel
is free, last on the edge that enters Update-DR, and frozen while it is busy. The
system side reads it only on the service edge, while req_sync differs from ack,
so it is never torn; a launch always carries the record shifted in by its own
scan. A record reloaded after ack is seen is never read: the system side reads
the payload again only after the next change of req.

Why READY = 1 means executed: a capture with READY = 1 finds the channel free,
and between Capture-DR and Update-DR of the debug chain nothing else launches (the
TAP's access window holds event-only requests, see below); ack only ever moves
toward req. So the Update-DR finds the channel free and launches. The
launch stays guarded by "free" all the same; with the TAP and the channel as
specified the guard never drops a scan that captured READY = 1.

The event bits are loaded on every falling edge while the channel is free, with
the same decodes that decide the launch on that edge, and frozen while it is
busy; they never hold the decodes of an earlier edge. The channel flops are reset
by the system reset only. TRST_n resets the TAP at any moment, but the record is
loaded by channel flops from the shift register on rising edges, and a launch
needs the TAP in Update-DR on the falling edge that follows: a TRST_n assertion
near a rising edge leaves the TAP in Test-Logic-Reset at the next falling edge, so
nothing is launched and the record is reloaded. One near the falling edge can make
req and the event flops resolve that edge's decodes differently: req may change
over ACCESS = 0 (an event-only request, perhaps with no event) or stay put while
ACCESS = 1 is loaded (reloaded on the next falling edge, never read). ACCESS = 1
reaches the system side only as the decode of the edge that launched it, which is
the Update-DR of a 38-bit scan that captured READY = 1, over the record loaded
from that scan half a TCK earlier. A request is executed whole or not at all, and
no access is made by a scan that did not launch one.

Payload: bits 37:0 the record, bit 38 ACCESS (perform the access), bit 39 LEN
(a JTAG length event), bit 40 OVERRUN (a JTAG overrun event). Error events that
occur while the channel is busy are held as pending bits in the TCK domain and
ride on the next request; if none follows, the TCK side launches an event-only
request (ACCESS = 0) on the first falling TCK edge with the channel free and the
TAP's access window (``tr_window``) closed, or on the Update-DR falling edge of a
scan that launches no access (dropped or of the wrong length). Holding events
while the window is open keeps an event-only request from occupying the channel
at the Update-DR of a scan that captured READY=1; the events then ride on that
scan's access. No event
is lost (the overrun event counts once per run of dropped scans, see `Debug chain
frame`_); an event may reach the status register late if TCK stops.

The system side writes the JTAG response ``{address, read data}`` on the access
edge (read data 0 after a write), and not for event-only requests.

With the system clock slower than TCK, requests take longer than a scan; the
Capture-DR READY bit tells the debugger, which repeats the scan.

SPI commit
----------

The system side synchronizes CS_n (reset value 1). On the edge after the
synchronized CS_n is first seen high, it reads the frame and count from the SCLK
flops, which can't change while CS_n is high, and either performs the access
(valid frame, not refused), or drops the frame. On that edge it writes the
response register; on the next it holds the frame reset for one clock. A valid
write lands at edge 3 or 4 after the CS_n rise.

Host arbitration
----------------

One register access per clock. A JTAG access always proceeds. The JTAG access
window, as seen in the system domain, is the synchronized ``tr_window`` OR a
request (any request, event-only ones included) that has reached the system side
and not yet been acked. An SPI frame whose CS_n-low period (as synchronized)
overlapped that window, or whose commit falls in it, is refused: no access, BUSY
in the next response, SPI_BUSY flag. Only a valid frame can be refused; a
malformed frame gets ERROR and SPI_FRAME alone, whatever the JTAG side does.

Bad input
=========

============================================================ =============================================
input                                                        result
============================================================ =============================================
debug-chain Update-DR after a count other than 38            no access; JTAG_LEN
select Update-DR after a count other than 4                  select unchanged; JTAG_LEN
38-bit scan whose capture showed READY=0                     no access; JTAG_OVERRUN
unimplemented chain number                                   one-bit chain, captures 0
unassigned opcode                                            BYPASS
EXTEST, SAMPLE/PRELOAD, CLAMP, HIGHZ with EXT_BSCAN = 0      BYPASS; port outputs stay 0
external boundary register Update-DR after any count         update decode given; no JTAG length event
TRST_n low or Test-Logic-Reset in EXTEST, CLAMP or HIGHZ     mode lines 0 (asynchronously, or at the
                                                             falling edge in Test-Logic-Reset)
reserved address                                             reads 0; write ignored
SPI frame cut short by CS_n, longer than 40 bits, or with a  dropped; ERROR in the next response;
leading 1                                                    SPI_FRAME
SPI frame overlapping a JTAG access window                   refused; BUSY in the next response; SPI_BUSY
mailbox write while H2C_FULL                                 dropped; H2C_OVERFLOW
mailbox read while C2H_FULL is clear                         reads 0; C2H_EMPTY_READ
TMS high for five TCK edges, any state                       Test-Logic-Reset
TRST_n low mid-shift                                         Test-Logic-Reset; frame abandoned; no access
rst_ni low in operation                                      system side and both channel halves reset; a
                                                             request in flight is dropped, never repeated;
                                                             a scan that captured READY=1 before the reset
                                                             is executed at its Update-DR if the channel
                                                             has left reset by then, else dropped without
                                                             a flag
CS_n high shorter than 6 system clocks                       the frames on either side may be lost: the
                                                             next one dropped (SPI_FRAME), or both joined
                                                             into one frame dropped with one SPI_FRAME
                                                             error
CS_n low shorter than 3 system clocks                        the frame may be unseen: its bits join the
                                                             next frame, which is dropped (SPI_FRAME)
control value bits 31:13, control mask bits 31:8, PASS bits  ignored; read 0
31:16, AUX_ADDR bits 30:8
RANGE or CHAIN value 1, mask 0 on watchpoint NUM_WP-1        never matches (its RANGE and CHAIN inputs are 0)
RANGE value 1, mask 0 with watchpoint n+1 disabled           never matches (a disabled match is 0)
ADDR_MODE 01, 10 or 11 with address mask all ones            01 always holds the address term; 10, 11 never
PASS write while counting, or on the edge of a decrement     the written count is loaded; the decrement is lost
counted match with PASS already 0                            fires; the count stays 0 (never wraps)
match while halted                                           ignored: no fire, no count, no ``trig_o``, no
                                                             chain-latch change
``ext_halt_i`` while halted                                  EXT set; no new halt start; no capture
``ext_halt_i`` held high                                     EXT stays set (its clear loses); halted until
                                                             it falls and EXT is cleared
AUX_DATA access with nothing on the port (``aux_rdata_i``    read returns ``aux_rdata_i`` as driven (0 when
tied 0)                                                      tied 0); a write only pulses the port
AUX_DATA access with AUTOINC and INDEX 0xFF                  INDEX wraps to 0x00
write of 0x17 or read of 0x0F, 0x17 with NUM_WP < 2          AUX_ADDR and AUX_DATA as always: global registers
============================================================ =============================================

Units and their interfaces
==========================

Module names carry the prefix ``iw_``; signal names carry the unit's prefix
(``tf_`` tap_fsm, ``tr_`` tap_regs, ``jc_`` channel, ``js_`` jchan_sys, ``ss_``
spi_shift, ``sp_`` spi_port, ``ha_`` host_arb, ``dr_`` dbg_regs, ``wp_`` wp_unit,
``bs_`` bus_sample, ``hc_`` halt_ctrl, ``mb_`` mailbox; ``aux_`` for the auxiliary port pins). Suffix ``_q`` marks a
flop, ``_d`` its next value, ``_s1`` the bus sample stage. Every unit includes
``imp_watch_defs.vh`` and resets with an active-low asynchronous reset.

iw_sync #(WIDTH = 1, RESET_VALUE = 0)
   ``clk_i``, ``rst_ni``, ``sync_d_i[WIDTH-1:0]``, ``sync_q_o[WIDTH-1:0]``.
   Two flops per bit, reset to RESET_VALUE. Plusarg ``+iw_sync_jitter`` in
   simulation: per bit, a random extra cycle on each change.

iw_rst_mux
   ``test_mode_i``, ``rst_ni``, ``rst_func_ni``, ``rst_no``: ``rst_no`` is
   ``rst_ni`` in scan test mode and ``rst_func_ni`` otherwise. The only place
   where a reset is bypassed.

iw_rst_sync
   ``clk_i``, ``rst_ni``, ``test_mode_i``, ``rst_no``. Asynchronous assert,
   release after two ``clk_i`` rising edges; ``rst_ni`` itself in scan test mode
   (through iw_rst_mux).

iw_tap_fsm
   in: ``tck_i``, ``trst_ni``, ``tms_i``. out: Moore decodes of the state flop
   ``tf_state_q[3:0]``: ``tf_reset_o``, ``tf_capture_dr_o``,
   ``tf_shift_dr_o``, ``tf_update_dr_o``, ``tf_capture_ir_o``, ``tf_shift_ir_o``,
   ``tf_update_ir_o``.

iw_tap_regs #(IDCODE_VALUE, EXT_BSCAN)
   in: ``tck_i``, ``trst_ni``, ``tdi_i``, the seven decodes of iw_tap_fsm (same
   names with ``_i``), ``jc_ready_i`` (READY as it stands), ``js_rsp_i[36:0]``
   (JTAG response, system flops), ``bscan_tdo_i``. out: ``tdo_o``, ``tdo_oe_o``,
   ``tr_bscan_select_o``, ``tr_bscan_reset_o``, ``tr_bscan_capture_dr_o``,
   ``tr_bscan_shift_dr_o``, ``tr_bscan_update_dr_o``, ``tr_bscan_tdi_o``,
   ``tr_bscan_extest_o``, ``tr_bscan_clamp_o``, ``tr_bscan_highz_o`` (the external
   port's signals of the same names without ``tr_``; all 0 with EXT_BSCAN = 0),
   ``tr_record_o[37:0]`` (debug chain shift register), ``tr_launch_o`` (in
   Update-DR of the debug chain with count 38 and READY captured 1),
   ``tr_overrun_o`` (in Update-DR of the debug chain with count 38 and READY
   captured 0), ``tr_len_err_o`` (in Update-DR of the debug chain or the select
   register with a wrong count), ``tr_window_o`` (flop). The three Update-DR
   outputs are decodes of rising-edge flops, stable across the falling edge.

iw_jchan_tck
   in: ``tck_i``, ``rst_ni`` (raw system reset, synchronized inside on TCK),
   ``test_mode_i``,
   ``tr_record_i[37:0]``, ``tr_launch_i``, ``tr_overrun_i``, ``tr_len_err_i``,
   ``tr_window_i``, ``jc_ack_i`` (from the system flop, synchronized inside).
   out: ``jc_req_o`` (falling-edge flop, toggles once per request),
   ``jc_payload_o[40:0]`` (bits 37:0 rising-edge flops, bits 40:38
   falling-edge flops, both loaded while the channel is free; no reset),
   ``jc_ready_o`` (``channel out of reset & (req == ack_sync)``). A launch that
   finds the channel busy (which the TAP never gives, see `JTAG request
   channel`_) is dropped under the overrun rule of `Debug chain frame`_.

iw_jchan_sys
   in: ``clk_i``, ``rst_ni``, ``jc_req_i``, ``jc_payload_i[40:0]``,
   ``tr_window_i`` (both raw, synchronized inside), ``dr_rdata_i[31:0]``. out:
   ``jc_ack_o`` (flop, toggles once per request served), ``js_rsp_o[36:0]`` (flop), ``js_acc_valid_o``,
   ``js_acc_write_o``, ``js_acc_addr_o[4:0]``, ``js_acc_wdata_o[31:0]`` (the
   access, valid for one clock), ``js_active_o`` (JTAG access window),
   ``js_len_err_o``, ``js_overrun_o`` (one-clock event pulses).

iw_spi_shift
   in: ``spi_sclk_i``, ``spi_cs_ni``, ``spi_mosi_i``, ``spi_frame_rst_ni``
   (from the system flop), ``sp_rsp_i[39:0]``. out: ``spi_miso_o``,
   ``spi_miso_oe_o``, ``ss_frame_o[39:0]`` (shift register, no reset),
   ``ss_count_o[5:0]`` (rising edges, saturating at 41).

iw_spi_port
   in: ``clk_i``, ``rst_ni``, ``test_mode_i``, ``spi_cs_ni`` (raw,
   synchronized inside), ``ss_frame_i[39:0]``, ``ss_count_i[5:0]``,
   ``ha_spi_grant_i`` (a valid frame not granted was refused: the arbiter answers
   every valid frame), ``dr_rdata_i[31:0]``. out: ``spi_frame_rst_no`` (flop, or
   ``rst_ni`` in scan test mode),
   ``sp_rsp_o[39:0]`` (flop), ``sp_req_o`` (a valid frame is committed this
   clock), ``sp_write_o``, ``sp_addr_o[4:0]``, ``sp_wdata_o[31:0]``,
   ``sp_frame_active_o`` (synchronized CS_n low), ``sp_frame_err_o`` (pulse).

iw_host_arb
   in: ``clk_i``, ``rst_ni``, the ``js_acc_*`` access, ``js_active_i``,
   ``sp_req_i``, ``sp_write_i``, ``sp_addr_i``, ``sp_wdata_i``,
   ``sp_frame_active_i``. out: ``ha_acc_valid_o``, ``ha_acc_write_o``,
   ``ha_acc_addr_o[4:0]``, ``ha_acc_wdata_o[31:0]``, ``ha_spi_grant_o``,
   ``ha_spi_refuse_o`` (also the SPI_BUSY event). Combinational grant, one flop
   of overlap memory.

iw_dbg_regs #(NUM_WP, ADDR_W, DATA_W, CTRL_W, EXT_BSCAN)
   in: ``clk_i``, ``rst_ni``, the ``ha_acc_*`` access; events ``js_len_err_i``,
   ``js_overrun_i``, ``sp_frame_err_i``, ``ha_spi_refuse_i``; halt state
   ``hc_wp_cause_i[NUM_WP-1:0]``, ``hc_req_cause_i``, ``hc_ext_cause_i``,
   ``hc_mon_event_i[NUM_WP-1:0]``, ``hc_halted_i``, ``hc_dbgack_i``,
   ``hc_intdis_i``, ``hc_capture_i`` (a capture event on this edge),
   ``hc_release_i`` (no cause or MON bit after this edge),
   ``hc_hit_i[NUM_WP-1:0]`` (fires recorded as WPn or MONn), ``hc_ext_hit_i``
   (EXT capture event); sampled bus ``bs_addr_s1_i``, ``bs_data_s1_i``,
   ``bs_ctrl_s1_i``, ``bs_extern_s1_i``; watchpoint read data
   ``wp_rdata_i[NUM_WP*32-1:0]``; mailbox state ``mb_h2c_full_i``,
   ``mb_c2h_full_i``, ``mb_h2c_overflow_i``, ``mb_c2h_empty_read_i``,
   ``mb_c2h_data_i[31:0]``; ``aux_rdata_i[31:0]``. out: ``dr_rdata_o[31:0]``
   (combinational read of the addressed register), ``dr_ctrl_q_o[5:0]``,
   ``dr_ctrl_d_o[5:0]``, ``dr_wp_cause_clr_o[NUM_WP-1:0]``,
   ``dr_req_cause_clr_o``, ``dr_ext_cause_clr_o``, ``dr_mon_clr_o[NUM_WP-1:0]``
   (W1C strobes), ``dr_wp_wr_en_o[NUM_WP-1:0]`` (indices 0 to 6),
   ``dr_wp_sel_o[2:0]``, ``dr_wp_wdata_o[31:0]``, ``dr_mb_push_o``,
   ``dr_mb_pop_o``, ``dr_mb_wdata_o[31:0]``, ``dr_mb_flag_clr_o[1:0]`` (bit 0
   H2C_OVERFLOW, bit 1 C2H_EMPTY_READ); ``dr_aux_valid_o``, ``dr_aux_write_o``,
   ``dr_aux_wdata_o[31:0]`` (decodes of the access), ``dr_aux_addr_o[7:0]``
   (the INDEX flop). Holds AUX_ADDR; EXT_BSCAN only sets identification bit 16.

iw_wp_unit #(ADDR_W, DATA_W, CTRL_W)
   in: ``clk_i``, ``rst_ni``, ``dr_wp_wr_en_i``, ``dr_wp_sel_i[2:0]``,
   ``dr_wp_wdata_i[31:0]``, ``dr_disable_i``, ``bs_valid_s1_i``,
   ``bs_addr_s1_i``, ``bs_data_s1_i``, ``bs_ctrl_s1_i``, ``bs_extern_s1_i``
   (this watchpoint's pin), ``hc_halted_i`` (the halted flop), ``hc_halt_rise_i``
   (halted rises on this edge), ``wp_range_i`` (match of watchpoint n+1, 0 for
   the highest), ``wp_chain_i`` (chain latch of watchpoint n+1, 0 for the
   highest), ``wp_dep_fire_i`` (fire of watchpoint n-1, 0 for watchpoint 0).
   out: ``wp_rdata_o[31:0]`` (register ``dr_wp_sel_i``, zero-extended),
   ``wp_hit_s1_o`` (match_n, combinational), ``wp_fire_s1_o`` (fire_n,
   combinational), ``wp_chain_o`` (the chain latch, flop; unused on
   watchpoint 0, where synthesis removes it), ``wp_action_o[1:0]`` (the ACTION
   flops). Holds the value/mask registers, ADDR_MODE, ACTION, the PASS count and
   its ZERO flop.

iw_bus_sample #(NUM_WP, ADDR_W, DATA_W, CTRL_W)
   in: ``clk_i``, ``rst_ni``, ``bus_valid_i``, ``bus_addr_i``, ``bus_data_i``,
   ``bus_ctrl_i``, ``bus_extern_i``, ``ext_halt_i``. out: ``bs_valid_s1_o`` and
   ``bs_ext_halt_s1_o`` (reset 0), ``bs_addr_s1_o``, ``bs_data_s1_o``,
   ``bs_ctrl_s1_o``, ``bs_extern_s1_o`` (data flops, no reset: they matter only
   with valid or a capture, and are loaded on every edge).

iw_halt_ctrl #(NUM_WP)
   in: ``clk_i``, ``rst_ni``, ``wp_fire_s1_i[NUM_WP-1:0]``,
   ``wp_action_i[2*NUM_WP-1:0]`` (ACTION of watchpoint n at bits 2n+1:2n),
   ``bs_ext_halt_s1_i``, ``dr_ctrl_q_i[5:0]`` (MON_EN), ``dr_ctrl_d_i[5:0]``
   (DBGRQ, DBGACK, INTDIS as after this edge), ``dr_wp_cause_clr_i``,
   ``dr_req_cause_clr_i``, ``dr_ext_cause_clr_i``, ``dr_mon_clr_i``. out:
   ``break_o``, ``freeze_o``, ``dbgack_o``, ``intdis_o``, ``monitor_irq_o``,
   ``trig_o[NUM_WP-1:0]``, ``hc_wp_cause_o``, ``hc_req_cause_o``,
   ``hc_ext_cause_o``, ``hc_mon_event_o``, ``hc_halted_o`` (all flops),
   ``hc_halt_rise_o``, ``hc_capture_o``, ``hc_release_o``, ``hc_hit_o``,
   ``hc_ext_hit_o`` (combinational, about this edge). Fires are gated by
   not-halted again here, so that the unit keeps the protocol on its own.

iw_mailbox
   in: ``clk_i``, ``rst_ni``, ``dr_mb_push_i``, ``dr_mb_pop_i``,
   ``dr_mb_wdata_i[31:0]``, ``dr_mb_flag_clr_i[1:0]``, ``mbox_h2c_ready_i``,
   ``mbox_c2h_data_i[31:0]``, ``mbox_c2h_valid_i``. out: ``mbox_h2c_data_o``,
   ``mbox_h2c_valid_o``, ``mbox_c2h_ready_o`` (flops), ``mb_h2c_full_o``,
   ``mb_c2h_full_o``, ``mb_h2c_overflow_o``, ``mb_c2h_empty_read_o``,
   ``mb_c2h_data_o[31:0]`` (0 while C2H_FULL is clear). A host write is taken
   only when H2C_FULL is clear before the edge; the chip takes the word on an
   edge with valid and ready; a chip word is taken on an edge with
   ``mbox_c2h_valid_i`` and ``mbox_c2h_ready_o``; ``mbox_c2h_ready_o`` is
   NOT C2H_FULL as after the edge, and 0 in reset, so that a chip leaving reset
   earlier waits until the mailbox can store its word.

Verification plan
=================

C++ testbenches on Verilator 5.052, random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``), bound
SystemVerilog checkers on (``--assert``), a picosecond scheduler for the three
clocks with a random phase per seed, and a cycle watchdog in every test. Seeds and
run arguments are in ``tests/cases``. Expected values come from a C++ reference
model of the register file, the watchpoint rule and the halt protocol, written
from this specification.

============================== ==================================================================
cover point                    reached when
============================== ==================================================================
tap_every_arc                  every one of the 32 TAP state transitions taken
tap_tms_reset_from_each        five TMS-high edges from each of the 16 states
trst_mid_shift                 TRST_n asserted in Shift-IR and Shift-DR of each register
opcode_all_16                  every 4-bit opcode loaded and its register length checked
dbg_count_{0,1,37,38,39,64}    debug-chain Update-DR after each count
sel_count_{3,4,5}              select Update-DR after each count
capture_ready_{0,1}            debug-chain capture with READY 0 and 1
spi_len_{0,1,38,39,40,41}      SPI frame of each length
spi_lead_one                   SPI frame with a leading 1
spi_csh_min                    CS_n high for exactly 6 system clocks
spi_busy                       SPI frame refused by a JTAG access window
write_hit_same_edge            a watchpoint write lands on the edge that samples a matching cycle
mix_would_hit                  a rewrite whose old/new bit mix would hit, bus running
break_latency_1                every halt with break_o one clock after the sampling edge
landing_le_4                   every write landing within 4 clocks (worst printed)
dbgrq_ack_le_4                 DBGRQ to DBGACK within 4 clocks
monitor_event                  a monitor-mode hit, freeze and IRQ, and their release
capture_held                   a second event while the capture is held
mbox_{overflow,empty_read}     each mailbox flag
rst_mid_traffic                rst_ni asserted with JTAG and SPI requests in flight
scan_test_reset                scan-mode rst_ni pulse, no clock edge: from random state, in traffic
clock_ratio_{10,1,0.25}        system clock 10x, 1x and 0.25x TCK
addr_mode_{eq,ge,lt,ne}        a fire in each address mode, and a miss on each side of the bound
addr_mode_masked               a magnitude compare whose result depends on clearing masked bits
range_pair                     a true range lo <= A < hi from two watchpoints, hits inside and
                               misses on both edges
range_exclude                  RANGE value 0, mask 0: a fire only outside the partner's match
range_partner_disabled         RANGE value 1 with watchpoint n+1 disabled never fires
chain_sequence                 "B only after A": B before A does not fire, B after A fires once
chain_clear_{ctrl,halt,dep}    the latch cleared by a control write, a halt start and the
                               dependent's fire
chain_same_edge                a set meeting a control write or halt start (clear wins), and a set
                               meeting the dependent's fire (set wins)
chain_three                    a three-step sequence over watchpoints 2, 1, 0 at NUM_WP 3
pass_count_{0,1,many}          fire on the first, second and (PASS+1)th counted match
pass_write_same_edge           a PASS write landing on the edge of a decrement (write wins) and on
                               the edge that samples a matching cycle
pass_readback                  PASS read while counting shows what remains
pass_halted                    matches while halted do not count
action_{00,01,10,11}           a fire of each action, with MON_EN 0 and 1
trig_pulse                     ``trig_o[n]`` one clock at N+1 for each fire, every action
ext_halt                       an ``ext_halt_i`` halt with break_o at N+1 and EXT in the capture
ext_while_halted               EXT set while halted by a watchpoint and by REQ
ext_clear_loses                an EXT clear while ``ext_halt_i`` is still high
ext_with_disable_mon           ``ext_halt_i`` halts with DISABLE = 1 and with MON_EN = 1
aux_{read,write}               AUX_DATA reads and writes from JTAG and SPI, data at the port
aux_autoinc_wrap               AUTOINC across INDEX 0xFF to 0x00
aux_pop_on_edge                a companion model that pops on the access edge, words in order
ident_v2                       identification reads version 0x02, NUM_WP and EXT_BSCAN
============================== ==================================================================
