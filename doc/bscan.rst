============================================
imp_bscan: boundary-scan block specification
============================================

.. contents::
   :local:
   :depth: 1

Overview
========

imp_bscan is an IEEE 1149.1 boundary-scan register for a chip's pins: observe-only
input cells, output cells and output-enable control cells with an update stage on
falling TCK, and bidirectional pins. It comes in two tops built from the same units:

``imp_bscan``
   standalone: its own TAP controller (``iw_tap_fsm``), a 4-bit instruction
   register with EXTEST, SAMPLE/PRELOAD, CLAMP, HIGHZ, IDCODE and BYPASS, and the
   boundary register. Usable with no imp-watch at all.

``imp_bscan_chain``
   the boundary register and its pin muxes without a TAP. It hangs on imp-watch's
   external boundary-scan port (specification of imp-watch, "External
   boundary-scan port") and takes its decodes and mode lines from imp-watch's TAP.

::

               imp_bscan
   tck tms trst_n  +---------+  +--------------------+
   --------------->| tap_fsm |->| ib_tap_regs        |
                   +---------+  | IR, mode flops,    |
   tdi --------------+--------->| BYPASS, IDCODE,    |---> tdo, tdo_oe
                     |          | TDO retime         |
                     |          +----+---------^-----+
                     |   decodes and |         | boundary register bit 0
                     |   mode lines  v         |
                     |          +--------------+-------------------------+
                     +--------->| imp_bscan_chain                        |
                                |  cells along the chain, update stage,  |
   core_out, core_out_en ------>|  pin muxes                             |---> pad_out, pad_out_en
   core_in <--------------------|                                        |<--- pad_in
   core_bidir_out, _en -------->|                                        |<--> pad_bidir_{in,out,en}
   core_bidir_in <--------------|                                        |
                                +----------------------------------------+

The scheme is IEEE 1149.1's. "JTAG Debugging Principles", section 2.1, describes
the boundary-scan register (cells beside the pins, transparent in function,
isolating the pins in test), and section 2.4 lists its core's pin chain as scan
chain 0. This block is its own design; its opcodes are those imp-watch gives its
external boundary-scan port.

Everything here is in the TCK domain. The core's signals reach the chain
asynchronously to TCK: SAMPLE/PRELOAD captures a core or pin value that changes
near the Capture-DR rising edge as either its old or its new level (the capture
flop may resolve late); a test holds the values it wants to read steady.

Parameters
==========

A cell index names each cell independently of its place in the chain:

==================================== ===================================================
cell index                           cell
==================================== ===================================================
0 .. NUM_IN-1                        input cell i (``pad_in_i[i]``)
NUM_IN + k                           output cell k (``pad_out_o[k]``)
NUM_IN + NUM_OUT + g                 output-enable control cell g
NUM_IN + NUM_OUT + NUM_OUT_EN + 2b   bidirectional data cell b (``pad_bidir_*[b]``)
NUM_IN + NUM_OUT + NUM_OUT_EN + 2b+1 bidirectional control cell b
==================================== ===================================================

The chain length is ``L = NUM_IN + NUM_OUT + NUM_OUT_EN + 2*NUM_BIDIR``. A chain
position ``p`` (0 to L-1) is a cell's place in the boundary register: position 0 is
nearest TDO (shifted out first), position L-1 nearest TDI. Position ``p`` is also the
cell number of the BSDL description.

============= ============= ============================ ==========================================
parameter     type          default                      legal values
============= ============= ============================ ==========================================
NUM_IN        integer       4                            1 to 64
NUM_OUT       integer       4                            1 to 64
NUM_OUT_EN    integer       1                            1 to NUM_OUT
NUM_BIDIR     integer       2                            1 to 64
OUT_EN_MAP    [8*NUM_OUT-1  0 (every output on enable    field k (bits 8k+7:8k) = the enable cell
              :0]           cell 0)                      g of output k, below NUM_OUT_EN; every
                                                         g in 0 .. NUM_OUT_EN-1 used at least once
CHAIN_ORDER   [8*L-1:0]     see `Default configuration`_ field p (bits 8p+7:8p) = the cell index
                                                         at chain position p; a permutation of
                                                         0 .. L-1
SAFE_VALUE    [L-1:0]       see `Default configuration`_ bit p = safe value of the cell at
                                                         position p; ignored (BSDL ``X``) for
                                                         input cells
IDCODE_VALUE  [31:0]        32'h1B5C0A3D                 any value with bit 0 set (IEEE 1149.1);
                                                         ``imp_bscan`` only
============= ============= ============================ ==========================================

L is at most 256 (8-bit fields). Any illegal value stops elaboration on a module
that does not exist (``ib_unsupported_parameter``), as imp-watch does.

Default configuration
---------------------

4 inputs, 4 outputs sharing one enable cell, 2 bidirectional pins each with its own
control cell: L = 13. The default order is a pin ring, not the cell-index order, so
that a test of the order sees a permutation:

======== ========== =================================== ====== =================================
position cell index cell                                safe   captures (Capture-DR)
======== ========== =================================== ====== =================================
0 (TDO)  8          output-enable control 0             0      ``core_out_en_i[0]``
1        4          output 0                            1      ``core_out_i[0]``
2        5          output 1                            0      ``core_out_i[1]``
3        6          output 2                            1      ``core_out_i[2]``
4        7          output 3                            0      ``core_out_i[3]``
5        12         bidirectional control 1             0      ``core_bidir_en_i[1]``
6        11         bidirectional data 1                1      ``pad_bidir_in_i[1]``
7        10         bidirectional control 0             0      ``core_bidir_en_i[0]``
8        9          bidirectional data 0                0      ``pad_bidir_in_i[0]``
9        3          input 3                             ``X``  ``pad_in_i[3]``
10       2          input 2                             ``X``  ``pad_in_i[2]``
11       1          input 1                             ``X``  ``pad_in_i[1]``
12 (TDI) 0          input 0                             ``X``  ``pad_in_i[0]``
======== ========== =================================== ====== =================================

As parameter values::

   CHAIN_ORDER = {8'd0, 8'd1, 8'd2, 8'd3, 8'd9, 8'd10, 8'd11, 8'd12,
                  8'd7, 8'd6, 8'd5, 8'd4, 8'd8}     // position 12 first
   SAFE_VALUE  = 13'h004A                          // positions 1, 3 and 6 safe 1
   OUT_EN_MAP  = 32'h0000_0000                     // outputs 0..3 on enable cell 0

With every safe value loaded the four outputs and both bidirectional pins are
disabled (their control cells are safe 0), and the data cells hold 1, 0, 1, 0 and
0, 1, so a test can tell a safe load from a zero load. The BSDL file
``doc/imp_bscan.bsd`` describes this configuration.

Ports
=====

``imp_bscan``
-------------

================== ===== ============ ==============================================================
port               dir   width        meaning
================== ===== ============ ==============================================================
tck_i              in    1            JTAG test clock, up to 50 MHz, may stop high or low
tms_i              in    1            JTAG mode select, sampled on rising TCK
tdi_i              in    1            JTAG data in, sampled on rising TCK
trst_ni            in    1            JTAG reset, active low, asynchronous
tdo_o              out   1            JTAG data out, a flop on falling TCK
tdo_oe_o           out   1            1 in Shift-IR and Shift-DR, a flop on falling TCK
pad_in_i           in    NUM_IN       input pins, from the pads' input buffers
core_in_o          out   NUM_IN       to the core: ``pad_in_i``, in every instruction
core_out_i         in    NUM_OUT      output data from the core
core_out_en_i      in    NUM_OUT_EN   output enables from the core, 1 = drive; enable g serves
                                      every output k with OUT_EN_MAP field k = g
pad_out_o          out   NUM_OUT      output pin data, to the pads
pad_out_en_o       out   NUM_OUT      output pin enables, 1 = drive, one per pad
core_bidir_out_i   in    NUM_BIDIR    bidirectional pin data from the core
core_bidir_en_i    in    NUM_BIDIR    bidirectional pin enables from the core, 1 = drive
core_bidir_in_o    out   NUM_BIDIR    to the core: ``pad_bidir_in_i``, in every instruction
pad_bidir_in_i     in    NUM_BIDIR    bidirectional pins as seen by the pads' input buffers
pad_bidir_out_o    out   NUM_BIDIR    bidirectional pin data, to the pads
pad_bidir_en_o     out   NUM_BIDIR    bidirectional pin enables, 1 = drive
================== ===== ============ ==============================================================

The pad cells themselves (the three-state drivers and input buffers) are outside
the block; a bidirectional pad feeds its input buffer back on ``pad_bidir_in_i``,
so while a pin is driven ``pad_bidir_in_i`` reads the driven level.

``imp_bscan_chain``
-------------------

Parameters NUM_IN, NUM_OUT, NUM_OUT_EN, NUM_BIDIR, OUT_EN_MAP, CHAIN_ORDER and
SAFE_VALUE as above (no IDCODE). The pin ports are those of ``imp_bscan``; the JTAG
side is imp-watch's external port seen from the chain:

================== ===== ===== ==================================================================
port               dir   width meaning
================== ===== ===== ==================================================================
tck_i              in    1     JTAG test clock (the same pin as imp-watch's)
trst_ni            in    1     JTAG reset (the same pin as imp-watch's)
bscan_reset_i      in    1     TAP in Test-Logic-Reset
bscan_capture_dr_i in    1     Capture-DR with this register selected
bscan_shift_dr_i   in    1     Shift-DR with this register selected
bscan_update_dr_i  in    1     Update-DR with this register selected
bscan_tdi_i        in    1     TDI
bscan_tdo_o        out   1     bit 0 of the shift stage (position 0), a rising-TCK flop; the
                               TAP retimes it on falling TCK
bscan_extest_i     in    1     mode line: pins from the update stage
bscan_clamp_i      in    1     mode line: pins from the update stage, register not selected
bscan_highz_i      in    1     mode line: every pin enable 0
pin ports          ..    ..    as ``imp_bscan``
================== ===== ===== ==================================================================

The chain never decides anything from the instruction itself: it captures, shifts
and updates when told, and muxes the pins by the three mode lines. At most one mode
line is 1 at a time (they decode one IR value).

Cells
=====

Every cell has a capture/shift flop (the shift stage) on rising TCK. Output cells,
output-enable control cells and both cells of a bidirectional pin also have an
update flop on falling TCK. Input cells have none: they are observe-only, so the
input path from pad to core has no mux and no added delay, and the core always sees
the live pins.

===================== ========= ======================== ======================= =====================
cell                  BSDL      captures (Capture-DR)    update flop drives      in function
===================== ========= ======================== ======================= =====================
input i               BC_4      ``pad_in_i[i]``          (none)                  pin to core, always
output k              BC_1      ``core_out_i[k]``        ``pad_out_o[k]``        core to pin
output-enable g       BC_1      ``core_out_en_i[g]``     ``pad_out_en_o[k]``     core to pin
                      CONTROL                            for every k on g
bidirectional data b  BC_7      ``pad_bidir_in_i[b]``    ``pad_bidir_out_o[b]``  core to pin, pin to
                      BIDIR     (the pin)                                        core
bidirectional         BC_1      ``core_bidir_en_i[b]``   ``pad_bidir_en_o[b]``   core to pin
control b             CONTROL
===================== ========= ======================== ======================= =====================

An output or control cell captures the core's value in every instruction (EXTEST
included, as a BC_1 does); to read back what an output pin carries, use a
bidirectional pin. A bidirectional data cell captures the pin, which is the
driven level while the pin is enabled and the board's level while it is not.

Shift stage, on rising TCK:

* Capture-DR (``bscan_capture_dr``): every cell loads its capture value.
* Shift-DR (``bscan_shift_dr``): position p loads position p+1; position L-1 loads
  TDI. Position 0 is the register's serial output.
* otherwise: holds (Pause-DR included).
* ``trst_ni`` low: 0, asynchronously.

Update stage, on falling TCK:

* Update-DR (``bscan_update_dr``): every update flop loads its cell's shift stage,
  whatever the number of Shift-DR edges since Capture-DR (IEEE 1149.1 has no
  length check; a scan of 0 shifts loads the captured values).
* Test-Logic-Reset (``bscan_reset``): every update flop loads its safe value.
* otherwise: holds.
* ``trst_ni`` low: safe value, asynchronously.

The update stage changes on nothing else: not in Capture-DR or Shift-DR, and not
when the instruction changes.

Pin muxes
---------

Each pin output is a mux of the core's value and the update stage, selected by the
mode lines; the mode lines are flops (below), so a pin changes only on a falling
TCK edge of Update-IR, Update-DR or Test-Logic-Reset, or on ``trst_ni``.

=========================== ====================== ====================== ==================
mode                        ``pad_out_o[k]``,      ``pad_out_en_o[k]``,   ``core_in_o``,
                            ``pad_bidir_out_o[b]`` ``pad_bidir_en_o[b]``  ``core_bidir_in_o``
=========================== ====================== ====================== ==================
function (no mode line)     core data              core enable            pins
EXTEST                      update stage           update stage           pins
CLAMP                       update stage           update stage           pins
HIGHZ                       update stage           0                      pins
=========================== ====================== ====================== ==================

"Core enable" of output k is ``core_out_en_i[g]`` and "update stage" of its enable
is the update flop of control cell g, with g = OUT_EN_MAP field k.

Instructions
============

IR: 4 bits, shifted LSB first, Capture-IR loads 0b0001. The IR and the three mode
flops load on the falling TCK edge in Update-IR (the IR from its shift register, the
mode flops from the decode of the same value), are set to IDCODE and all-zero modes
on the falling edge in Test-Logic-Reset, and asynchronously by ``trst_ni``.

========== ============== ============================== ======== ==============================
opcode     name           between TDI and TDO            mode     update stage on Update-DR
========== ============== ============================== ======== ==============================
0b0000     EXTEST         boundary register, L bits      EXTEST   loads
0b0011     SAMPLE/PRELOAD boundary register, L bits      function loads
0b0101     CLAMP          BYPASS                         CLAMP    holds
0b0111     HIGHZ          BYPASS                         HIGHZ    holds
0b1110     IDCODE         IDCODE register, 32 bits,      function holds
                          captures IDCODE_VALUE
0b1111     BYPASS         BYPASS, 1 bit, captures 0      function holds
any other  BYPASS         BYPASS, 1 bit, captures 0      function holds
========== ============== ============================== ======== ==============================

* SAMPLE/PRELOAD: Capture-DR takes the pins and core values as the table of
  `Cells`_ says; Update-DR loads the update stage; the pins stay in function.
  SAMPLE and PRELOAD share the opcode.
* EXTEST: the pins are driven from the update stage from the Update-IR that loads
  EXTEST; Capture-DR takes the input pins (and the core's output values); each
  Update-DR drives the new values at its falling edge. The core inputs keep seeing
  the pins.
* CLAMP: the pins are held from the update stage (usually loaded by PRELOAD) while
  BYPASS is on the scan path, so other chips can be tested through a one-bit
  register.
* HIGHZ: every pin enable is 0 and BYPASS is on the scan path.

A mode is valid from the falling edge of the Update-IR that loads it to the falling
edge of the next Update-IR, or of Test-Logic-Reset, or to ``trst_ni``; the last two
return the pins to function. An IR scan in progress (Capture-IR to Exit2-IR) does
not change the mode. An Update-IR that loads the same opcode again keeps the mode
with no glitch.

The IDCODE register and BYPASS shift and capture as imp-watch's (its specification,
"Data registers and their lengths"). TDO is the IR's bit 0 in Shift-IR, else bit 0 of
the selected register, retimed into a flop on falling TCK; ``tdo_oe_o`` is 1 in
Shift-IR and Shift-DR. Both reset to 0 on ``trst_ni``.

The opcodes are constants of ``rtl/imp_bscan_defs.vh`` (``IB_IR_*``).

Timing
======

EXTEST loaded by an Update-IR, then one DR scan of the boundary register (L = 13).
Eight characters per TCK period; the state changes at each rising edge and the
falling-edge flops load at mid-period:

::

   TCK     /~~~\___/~~~\___/~~~\___/~~~\___/~~~\___/~~~\___ ..     /~~~\___/~~~\___/~~~\___/~~~\___
   state   |Ex1-IR |Upd-IR |Sel-DR |Cap-DR |Sh-DR  |Sh-DR  |..     |Sh-DR  |Ex1-DR |Upd-DR |RTI
   extest  ____________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   cap_dr  ________________________/~~~~~~~\_______________________________________________________
   sh_dr   ________________________________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\_______________________
   upd_dr  ________________________________________________________________________/~~~~~~~\_______
   tdo_oe  ____________________________________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\___________________
   tdo     xxxxxxxxxxxxxxxxxxxxxxxxxxxxxxxxxxxx|pos0   |pos1   | ..    |pos12  |xxxxxxxxxxxxxxxxxxx
   pins     core       |update stage, old values                                       |new
                       (a)                 (b) (c)                                     (d)

(a) falling edge in Update-IR: IR = EXTEST, the ``extest`` flop rises, the pins switch
from the core to the update stage. (b) rising edge leaving Capture-DR: the shift
stage loads the capture values. (c) falling edge in the first Shift-DR period: TDO
shows position 0; the host samples it on the next rising edge, which also shifts.
Thirteen rising edges in Shift-DR (the last one leaves for Exit1-DR) move the whole
register: TDI enters position 12, position 0 leaves. (d) falling edge in Update-DR:
the update stage loads the shift stage and the pins take the new values.

The decodes ``cap_dr``, ``sh_dr`` and ``upd_dr`` are Moore decodes of the TAP state
(changing just after a rising edge) qualified by the IR (changing only at a falling
edge in Update-IR or Test-Logic-Reset): steady across every edge that uses them.

Resets
======

============================== ================================ ==============================
event                          shift stages, BYPASS, IDCODE     IR, mode flops, update stage
============================== ================================ ==============================
``trst_ni`` low                0 (IDCODE shift: IDCODE_VALUE),  IDCODE, no mode, safe values,
                               asynchronously                   asynchronously
falling TCK in Test-Logic-     unchanged                        IDCODE, no mode, safe values
Reset
============================== ================================ ==============================

The TAP enters Test-Logic-Reset on a rising edge (five rising edges with TMS high
from any state); the pins return to function on the falling edge that follows. As
imp-watch's TAP, there is no power-on detector: drive ``trst_ni`` from the chip's
power-on reset ANDed with the TRST_n pin, or from power-on reset alone on a
four-pin port. Until the first ``trst_ni`` pulse the IR and the update stage are
unknown and the pins may be in a test mode.

Units
=====

Module names carry the prefix ``ib_`` (the two tops excepted), signal names the
prefix ``ib_`` and the usual stage suffixes. Every unit includes
``imp_bscan_defs.vh``; the TAP controller is imp-watch's ``iw_tap_fsm`` with
``imp_watch_defs.vh``.

iw_tap_fsm
   imp-watch's TAP controller, unchanged.

ib_tap_regs #(IDCODE_VALUE)
   in: ``tck_i``, ``trst_ni``, ``tdi_i``, the seven decodes of iw_tap_fsm,
   ``ib_chain_tdo_i`` (boundary register bit 0). out: ``tdo_o``, ``tdo_oe_o``,
   ``ib_capture_dr_o``, ``ib_shift_dr_o``, ``ib_update_dr_o`` (the decodes
   qualified by "boundary register selected", i.e. IR = EXTEST or
   SAMPLE/PRELOAD), ``ib_extest_o``, ``ib_clamp_o``, ``ib_highz_o`` (falling-edge
   flops). IR, BYPASS, IDCODE and the TDO retime flops.

imp_bscan_chain
   the boundary register (`Ports`_). One cell module per position, chosen by
   CHAIN_ORDER; the pin muxes.

ib_cell_obs
   observe-only cell: ``tck_i``, ``trst_ni``, ``ib_capture_dr_i``,
   ``ib_shift_dr_i``, ``ib_capture_i`` (parallel input), ``ib_scan_i`` (from the
   next position towards TDI), ``ib_scan_o`` (the shift flop).

ib_cell_upd #(SAFE)
   cell with an update stage: the ports of ib_cell_obs and ``ib_reset_i``,
   ``ib_update_dr_i``, ``ib_update_o`` (the update flop, reset to SAFE).

Checkers
--------

Bound SystemVerilog checkers in ``verif/checkers/``, listed in
``verif/imp_bscan_checkers.f``:

* the pins equal the core values (data and enables, with OUT_EN_MAP) whenever no
  mode line is 1, and the core inputs equal the pins always;
* in EXTEST and CLAMP the pins equal the update stage; in HIGHZ every enable is 0;
* the update stage changes only at a falling edge in Update-DR (register
  selected) or Test-Logic-Reset, or on ``trst_ni``;
* at most one mode line is 1; mode lines change only at a falling edge in
  Update-IR or Test-Logic-Reset, or on ``trst_ni``;
* the shift stage of every cell with an update stage captures, shifts and holds as
  `Cells`_ says;
* the checks on mode lines wait for the first Test-Logic-Reset, Update-IR or
  ``trst_ni`` when the block starts without a ``trst_ni`` pulse (`Resets`_).

Bad input and corners
=====================

============================================== ===================================================
input                                          result
============================================== ===================================================
``trst_ni`` low in the middle of an EXTEST     IR IDCODE, no mode, update stage safe, shift stage
shift                                          0, all at once; pins back to function; no Update-DR
TMS high for five edges from Shift-DR of an    the path passes Update-DR (Exit1-DR, Update-DR,
EXTEST scan                                    Select-DR, Select-IR, Test-Logic-Reset): the
                                               partly shifted register is loaded into the update
                                               stage and driven for three TCK periods, then the
                                               falling edge in Test-Logic-Reset loads the safe
                                               values and returns the pins to function
TMS high for five edges from Run-Test/Idle in  pins driven from the update stage until the
EXTEST or CLAMP                                falling edge in Test-Logic-Reset, then function
unassigned opcode                              BYPASS; pins in function
Update-DR after any count (0, 1, L-1, L, L+1,  update stage loads the shift stage as it stands;
longer)                                        no length check, no error
Update-DR in CLAMP, HIGHZ, IDCODE or BYPASS    update stage unchanged
IR scan of a length other than 4               the IR loads the last four bits shifted, as any
                                               Update-IR
IR scan left in Pause-IR in EXTEST             EXTEST holds until the Update-IR
EXTEST to CLAMP (PRELOAD, EXTEST, CLAMP)       pins unchanged across the Update-IR; BYPASS on the
                                               path
CLAMP or HIGHZ to SAMPLE/PRELOAD or BYPASS     pins back to function at the Update-IR
core values changing near Capture-DR           either level captured; no other effect
TCK stopped high or low in any state           every flop holds; pins unchanged
============================================== ===================================================

Verification plan
=================

C++ testbenches on Verilator 5.052 with random initial state and the bound checkers
on, as imp-watch's. Expected values come from a C++ model of the TAP, the IR and the
boundary register written from this specification (not from the RTL). The pins and
core values are driven at random between scans, with a random TCK phase against
their changes kept away from the Capture-DR edge except in the cover point that
targets it. The default configuration is tested in full; at least one more
configuration (another CHAIN_ORDER and SAFE_VALUE, NUM_OUT_EN above 1 with a
non-zero OUT_EN_MAP) runs the same tests.

================================ ==============================================================
cover point                      reached when
================================ ==============================================================
opcode_all_16                    every 4-bit opcode loaded and its register length measured
mode_pairs                       every ordered pair of the six instructions loaded back to back
sample_capture                   SAMPLE/PRELOAD captures every cell at 0 and at 1 with the pins
                                 in function
preload_extest                   PRELOAD, then EXTEST drives the preloaded values at Update-IR
extest_walk                      walking 1 and walking 0 through the update stage of every cell
extest_capture_inputs            EXTEST capture of every input and bidirectional pin at 0 and 1
clamp_hold                       CLAMP after PRELOAD: pins held, BYPASS length 1, Update-DR
                                 without effect
highz_all_off                    HIGHZ with every update-stage enable 1: every enable 0
update_count_{0,1,L-1,L,L+1,2L}  Update-DR of the boundary register after each count
pause_dr_mid_shift               Pause-DR in the middle of a boundary scan, then finished
trst_mid_extest_shift            TRST_n in Shift-DR of an EXTEST scan
tms_reset_from_each_mode         five TMS-high edges from Shift-DR and from Run-Test/Idle in
                                 each of EXTEST, CLAMP and HIGHZ
shared_enable                    an enable cell that serves several outputs, at 0 and 1
bidir_readback                   EXTEST drives a bidirectional pin and captures it back
bsdl_match                       the BSDL file's length, cell order, cell types and safe values
                                 against the RTL's behaviour (length and capture position of
                                 every pin measured by scans)
================================ ==============================================================

With imp-watch (EXT_BSCAN = 1 and ``imp_bscan_chain`` on its port), the same
EXTEST, SAMPLE/PRELOAD, CLAMP and HIGHZ sequences run through imp-watch's TAP, and
with EXT_BSCAN = 0 the four opcodes measure as BYPASS.

OpenOCD 0.12 drives two tests over its remote_bitbang adapter: ``bscan_openocd``
runs a SAMPLE/PRELOAD, EXTEST, CLAMP and HIGHZ sequence on imp_bscan alone, and
``watch_bscan_openocd`` runs one through imp-watch's TAP (EXT_BSCAN = 1,
``imp_bscan_chain`` on its port) with a debug-chain write and read-back (SCAN_N,
select 2, INTEST, 38-bit scans) between the EXTEST scans in the same session. CLAMP
and HIGHZ each follow an EXTEST scan and take a one-bit scan. Both compare the pins
with the model at every TCK edge, and after each update with the pin-mux table (the
update stage's pattern in CLAMP, every enable 0 in HIGHZ, function or the update
stage again after the next instruction); the captures OpenOCD prints are compared
with the model (BYPASS's 0 in CLAMP and HIGHZ; for the debug chain, imp-watch's
reference model). Both pass only when OpenOCD exits cleanly; a missing ``openocd``
fails them.
