=============================================
imp_trace: bus trace buffer specification
=============================================

.. contents::
   :local:
   :depth: 1

Overview
========

imp_trace records the control sequencer's bus cycles around each halt. It sees
the same bus pins as imp-watch, keeps the qualified cycles ``{A, D, C,
timestamp delta, gap marker}`` in a one-port RAM of DEPTH entries, and splits
the RAM into 1, 2, 4 ... SEG_MAX segments. Each segment holds a pre-trigger
window (a circular history) and a programmable number of post-trigger entries;
each trigger closes one segment and capture goes on in the next, so the cycles
around the last halts are kept with no host in the loop. A host reads closed
segments over a register port of the shape of imp-watch's auxiliary register
port while capture goes on in the others.

The block is usable alone. With imp-watch, its register port hangs on
imp-watch's auxiliary port (AUX_ADDR / AUX_DATA) and its trigger inputs take
imp-watch's ``break_o`` and ``trig_o`` pins.

::

   bus_* --> [ bus sample s1 ] --> [ capture: qualifier, timestamp, ] --> [ RAM arbiter ] --> one-port RAM
                                   [ segment FSM, segment table      ]    [ writes win,  ]    DEPTH x ENTRY_W
   trig_* -> [ sync, edge, select ] ------------^                         [ reads take   ] <--+
                                                                          [ free cycles  ] ---> read window
   reg_* --> [ registers ] --> commands, qualifier, trigger select,      [ in/out flops ]
         <-- reg_rdata_o       read pointer, window, status, table

Parameters
==========

============= ======= =====================================================================
parameter     default legal values
============= ======= =====================================================================
DEPTH         2048    power of 2, 16 to 32768, and at least 2 x SEG_MAX
SEG_MAX       8       power of 2, 1 to 16 (largest segment count)
TS_W          8       1 to 16 (timestamp delta width)
============= ======= =====================================================================

Derived: ``ENTRY_W = 70 + TS_W`` (78 at the default), ``AW = log2(DEPTH)``.
With the defaults the RAM is 2048 x 78 bits: two 2048 x 39 one-port macros side
by side in the implementation flow (see `RAM`_).

Top-level ports
===============

Every input is sampled on rising ``clk_i``; ``trig_pin_i`` is asynchronous and
goes through a two-flop synchronizer. ``reg_rdata_o`` is the one output: a
combinational read of flops, selected by ``reg_addr_i`` alone in the same clock
(see `Register port`_). Parameters outside their legal values fail elaboration.

================ ===== ===== ===================================================================
port             dir   width meaning
================ ===== ===== ===================================================================
clk_i            in    1     system clock, 500 MHz
rst_ni           in    1     reset, active low, asynchronous; released through a reset
                             synchronizer
test_mode_i      in    1     scan test mode, static; tie 0 in function
bus_valid_i      in    1     a bus cycle is present this clock
bus_addr_i       in    32    bus address A
bus_data_i       in    32    bus data D
bus_ctrl_i       in    5     bus control C (imp-watch's layout: [0] nRW, [2:1] MAS, [3] nOPC,
                             [4] nTRANS); stored as is
trig_break_i     in    1     trigger source BREAK: imp-watch's ``break_o`` (a level)
trig_wp_i        in    3     trigger sources WP0..WP2: imp-watch's ``trig_o`` pulses (tie
                             unused bits to 0)
trig_pin_i       in    1     trigger source PIN: a chip pin, asynchronous
reg_valid_i      in    1     a register access this clock
reg_write_i      in    1     1 write, 0 read
reg_addr_i       in    8     register address
reg_wdata_i      in    32    write data
reg_rdata_o      out   32    read data of the register at ``reg_addr_i``, whatever the access
================ ===== ===== ===================================================================

Clocks and resets
=================

One clock, ``clk_i`` (2000 ps). ``rst_ni`` asserts asynchronously and is
released on ``clk_i`` through the project's reset synchronizer (two flops,
``iw_rst_sync``); in scan test mode (``test_mode_i`` = 1) the synchronizer's
output is ``rst_ni`` itself (``iw_rst_mux``), and the SDC holds ``test_mode_i``
at 0 for functional timing.

Every flop holding control state or a software-visible value is reset: the
registers, the capture state, the segment table, the read pointer and window,
the RAM arbiter's request flops. Not reset: the bus sample stage's A, D and C
flops (used only with the sampled valid, which is reset), the RAM input data
and address flops (used only with their enable), the RAM output flop (used only
with the window's HELD flag) and the RAM contents. After reset no segment is
closed, so no RAM content is readable until it has been written again.

Bus sample and capture pipeline
===============================

::

   edge N                edge N+1                          edge N+2
     | s1: bus valid,      | capture step for slot N:        | RAM writes the
     | A, D, C and the     | command, trigger, qualifier,    | entry of slot N
     | trigger sources     | store decision; RAM input flops |
     | registered          | loaded with the entry           |

The bus cycle present at the pins before edge N is *slot N*. It is sampled at
N, decided on by the capture step at N+1 (which loads the RAM input flops) and
written into the RAM at N+2. Every qualified valid slot sampled while capturing
is stored; no slot is ever dropped, at any rate up to one per clock, whatever
the readout is doing.

Every event has a slot it acts on:

================================== ===================================================
event                              acts on
================================== ===================================================
BREAK or WP source high at edge T  trigger of slot T (rising edge: low at T-1)
(sampled at T)
PIN rising                         trigger of slot P+1, where P is the edge at which
                                   the synchronizer's first flop first sees it high
                                   (one clock more when that flop resolves late)
register write landing at edge E   qualifier and trigger select: slot E and later.
                                   CONTROL commands (ARM, STOP, REARM, TRIG): act in
                                   the capture step of slot E, before slot E
================================== ===================================================

Trigger
=======

Five sources, each with its own rising-edge detector: BREAK (``trig_break_i``),
WP0..WP2 (``trig_wp_i``), PIN (``trig_pin_i`` after its synchronizer) and the
software trigger (CONTROL.TRIG). A source's edge is its value at edge T being 1
and its value at T-1 being 0; the detectors run whatever the state, so a level
already high at ARM gives no trigger until it has fallen and risen again, and
pulses on consecutive clocks make one edge; after reset every source's previous
value counts as 0. Slot T has a trigger when any
source enabled in TRIG_SEL has an edge at T, or a CONTROL write with TRIG (and
no ARM, STOP or REARM) landed at T.

With imp-watch: a cycle that halts is sampled by both blocks at edge N;
``break_o`` rises at N+1 and is sampled here at N+2. The halting cycle is
therefore slot N, the second-to-last pre-trigger entry when slot N+1 also
qualifies; ``trig_o`` pulses of a fire behave the same.

Segments
========

CONFIG.SEG_LOG2 = k gives ``S = 2^k`` segments of ``L = DEPTH / S`` entries;
segment s occupies RAM addresses ``s*L`` to ``s*L + L - 1``. Inside the open
segment entries are written at a write offset that counts 0, 1, ... L-1, 0 ...
(circular): pre-trigger entries circulate, so the most recent ones survive.

CONFIG (SEG_LOG2, RING), PRE and POST are copied into working copies by an
accepted ARM, in its capture step (`Capture step`_ gives the edge), and are used
from then on; writing them during capture changes only what the registers read
back, never the run in progress. REARM keeps the copies of the last ARM.

An ARM is accepted when ``SEG_LOG2 <= log2(SEG_MAX)``, ``PRE + POST <= L`` and
not (RING = 1 and SEG_LOG2 = 0). Otherwise it is refused: STATUS.CFG_ERR is set
and nothing else changes (a run in progress goes on).

States (STATUS.STATE):

======== ==== ==================================================================
state    code meaning
======== ==== ==================================================================
IDLE     0    after reset; nothing captured
PRE      1    capturing into the open segment, waiting for a trigger
POST     2    capturing, counting post-trigger entries
STOPPED  3    stopped by STOP; REARM continues in the next segment
FULL     4    RING = 0 and every segment is closed; REARM is refused
======== ==== ==================================================================

Capture step
------------

The step for slot N runs at edge N+1, in this order, on the state left by the
step of slot N-1. ``cur`` is the open segment, ``off`` the write offset,
``pre_cnt`` and ``post_cnt`` its counts, ``dist`` (a TS_W-bit value and a gap
flag) the clocks since the previous stored entry. PRE, POST, S, L and RING are
the working copies.

::

   1. command (the CONTROL write that landed at edge N, if any; one per write,
      priority ARM, STOP, REARM, TRIG):
      ARM    if accepted (configuration registers as they stand after edge N):
             clear the whole table; copy the configuration into the working
             copies; open(0); state = PRE; dist = (0, gap 0).
             else: CFG_ERR = 1.
      STOP   only in PRE or POST:
             PRE:  close(cur, TRIGGERED = 0, TRIG_OFF = off, PRE_VALID = pre_cnt,
                   POST_DONE = 0)
             POST: close(cur, TRIGGERED = 1, TRIG_OFF and PRE_VALID as recorded
                   at the trigger, POST_DONE = post_cnt)
             state = STOPPED.  In any other state: no effect.
      REARM  only in STOPPED: advance(); dist = (0, gap 0).  Otherwise no effect.
      TRIG   a trigger of slot N (step 2).
   2. trigger of slot N:
      state POST or FULL: MISSED = 1, nothing else.
      state PRE:  trig_off = off; pre_valid = pre_cnt;
                  POST = 0: close(cur, 1, trig_off, pre_valid, 0); advance()
                  else:     state = POST; post_cnt = 0
      state IDLE or STOPPED: ignored.
   3. store, when state is PRE or POST and slot N is valid and qualified:
      RAM[cur*L + off] = {A, D, C, delta = dist.value, gap = dist.gap}
      off = (off + 1) mod L
      PRE:  pre_cnt = min(pre_cnt + 1, PRE)
      POST: post_cnt = post_cnt + 1;
            post_cnt = POST: close(cur, 1, trig_off, pre_valid, POST); advance()
   4. dist = (1, gap 0) when slot N was stored, else dist + 1 saturating:
      (MAX, 0) + 1 = (MAX, 1), (MAX, 1) + 1 = (MAX, 1), MAX = 2^TS_W - 1.

   The working copies change in this step of an accepted ARM (at edge N+1,
   the edge that clears the table) and on no other edge: the table, the open
   segment and the geometry (S, L) their records belong to change together,
   and every use of S or L before edge N+1 (the readout's address included)
   takes the previous copies; items 2 to 4 of the ARM's own step use the new
   ones.

   open(s):    cur = s; table[s] = all zero (CLOSED = 0); off = 0;
               pre_cnt = 0; post_cnt = 0
   close(s, triggered, trig_off, pre_valid, post_done):
               table[s] = {CLOSED = 1, TRIGGERED, TRIG_OFF, PRE_VALID, POST_DONE}
   advance():  RING = 1:          open((cur + 1) mod S); state = PRE
               RING = 0, cur+1<S: open(cur + 1); state = PRE
               RING = 0, else:    state = FULL

Consequences, stated for the tests:

* A segment holds ``LEN = PRE_VALID + POST_DONE`` valid entries. Entry i (0 is
  the oldest) is at RAM address ``s*L + ((TRIG_OFF - PRE_VALID + i) mod L)``;
  entries ``i < PRE_VALID`` are pre-trigger, the rest post-trigger, and entry
  ``PRE_VALID`` is the first post-trigger entry (the trigger position). Because
  ``PRE + POST <= L`` the post entries never overwrite a counted pre entry.
* With POST = 0 the trigger closes the segment at once, and slot N itself (when
  stored) is the first entry of the next segment.
* The slot after the one that closes a segment goes to the next segment: no
  slot is lost at a segment boundary.
* RING = 0 keeps the first S triggers; RING = 1 keeps the last S-1 (the
  segment reopened next is the oldest closed one, and the open one is being
  filled).
* delta of an entry is the number of clocks between the sample edges of the
  previous stored entry and of this one, whether or not the previous one is
  still held; for the first entry after ARM or REARM it is counted from the
  command's landing edge (delta 0 for slot N = that edge). ``gap = 1`` means
  the distance exceeded MAX; delta then reads MAX. An exact MAX reads
  ``delta = MAX, gap = 0``.

Qualifier
---------

QUAL_CTRL.ALL = 1: every valid slot qualifies. ALL = 0: a valid slot
qualifies when every bit of A matches QUAL_ADDR / QUAL_ADDR_MASK and every bit
of C matches QUAL_CTRL.C_VALUE / C_MASK, where a bit matches when it equals the
value bit or its mask bit is 1 (imp-watch's watchpoint rule). D is never
compared. The registers as they stand after edge N qualify slot N.

Register port
=============

One access per clock on ``reg_valid_i``; a write lands on the rising edge that
ends its cycle (the *access edge*). A read returns the register as it stands
before the access edge: ``reg_rdata_o`` is a combinational mux of flops selected
by ``reg_addr_i`` alone, sampled by the host on the access edge (zero wait
states). It shows the addressed register on every clock, with or without an
access: ``reg_valid_i`` and ``reg_write_i`` do not gate it, so the read data
does not wait for the host's access decodes, and the host uses it only on a
read. The path from ``reg_addr_i`` to ``reg_rdata_o`` is therefore
combinational, and the constraints (``constraints/imp_trace.sdc``) follow the
host's budget for the read path through both blocks in one period (imp-watch
specification, "Top-level ports"): ``reg_addr_i``, the host's INDEX flop, is in
by 400 ps (20% of the period) after the clock edge (input delay 400 ps); the
address-to-read-data mux has 600 ps (30%), so ``reg_rdata_o`` is out by 1000 ps
(output delay 1000 ps, the host's 50% from its pin to its response flops); a
flop's path to ``reg_rdata_o`` has those 1000 ps, which after the clock tree hold
imp_trace's clock insertion delay. ``reg_valid_i``, ``reg_write_i`` and
``reg_wdata_i`` are the host's decodes of its access, in by 1200 ps (input delay
1200 ps), and reach only flops, on the access edge, in the remaining 800 ps.
Every input of the block also has a minimum input delay of 35 ps for its hold
check (the far flop's clock-to-output at the fast corner, an ASAP7 DFFHQNx1, and
a short wire), and ``reg_rdata_o`` a minimum output delay of -30 ps (a far
flop's hold time of 30 ps). A read's side effect (the data window's pop) happens
only on the access edge of a read (``reg_valid_i = 1``, ``reg_write_i = 0``);
``reg_rdata_o`` showing RD_DATA without one pops nothing. Reserved addresses and
bits read 0 and ignore writes; writes to read-only registers are ignored.
W1C: writing 1 clears a bit, an event on the same edge wins.

Effects of an access landing at edge E:

=============================== ===========================================================
access                          effect
=============================== ===========================================================
write QUAL_*, TRIG_SEL          reads back from access edge E+1; acts on slot E and later
write CONFIG, PRE, POST         reads back from E+1; copied by the next accepted ARM
write CONTROL                   acts in the step of slot E (edge E+1); STATUS, the table
                                and the window show it from access edge E+2
write STATUS (W1C)              cleared after E; reads 0 from E+1 (unless an event at E)
write RD_PTR                    pointer and window reset at E; see `Readout`_
read RD_DATA                    pop at E; see `Readout`_
=============================== ===========================================================

A segment closed in the step at edge N+1 reads CLOSED = 1 in the table (and in
STATUS) from access edge N+2.

Register map
============

============ ============== =============================================================
address      register       access
============ ============== =============================================================
0x00         CONTROL        write only (reads 0): command strobes
0x01         CONFIG         RW, used at ARM
0x02         STATUS         RO, bits 4:3 W1C
0x03         PRE            RW, bits 15:0, used at ARM
0x04         POST           RW, bits 15:0, used at ARM
0x05         TRIG_SEL       RW
0x06         QUAL_CTRL      RW
0x07         QUAL_ADDR      RW, bits 31:0, qualifier address value
0x08         QUAL_ADDR_MASK RW, bits 31:0, qualifier address mask (1 = ignore the bit)
0x0F         ID             RO
0x10         RD_PTR         RW
0x11         RD_DATA        RO, a read pops
0x40 + 2s    SEG_INFO0(s)   RO, s < 16; reads 0 for s >= SEG_MAX
0x41 + 2s    SEG_INFO1(s)   RO, s < 16; reads 0 for s >= SEG_MAX
others       reserved       read 0
============ ============== =============================================================

0x00 CONTROL (write 1 to act; several bits in one write: only the first of
ARM, STOP, REARM, TRIG acts):

===== ======= ==================================================================
bit   name    action (see `Capture step`_)
===== ======= ==================================================================
0     ARM     check and copy the configuration, clear the table, capture into
              segment 0 (also while capturing: the run restarts)
1     STOP    close the open segment, state STOPPED
2     REARM   from STOPPED: continue in the next segment, table kept
3     TRIG    software trigger of slot E
===== ======= ==================================================================

0x01 CONFIG (reset 0): bits 3:0 SEG_LOG2, bit 8 RING (1: closing a segment
reopens the oldest; 0: capture stops when every segment is closed).

0x02 STATUS (reset 0x0000_0040: RD_END, as no segment is closed):

======= ========= =================================================================
bits    name      meaning
======= ========= =================================================================
2:0     STATE     IDLE 0, PRE 1, POST 2, STOPPED 3, FULL 4
3       CFG_ERR   sticky, W1C: an ARM was refused
4       MISSED    sticky, W1C: a trigger came in POST or FULL and was dropped
5       RD_READY  the window holds an entry (RD_DATA word 0's READY)
6       RD_END    the read pointer has no entry (RD_DATA word 0's END)
11:8    CUR_SEG   the open segment (the last one used in STOPPED and FULL)
15:12   0
31:16   CLOSED    bit 16+s: segment s closed (bits at or above SEG_MAX read 0)
======= ========= =================================================================

0x03 PRE, 0x04 POST (reset 0): pre-trigger window and post-trigger count in
entries, bits 15:0.

0x05 TRIG_SEL (reset 0): bit 0 BREAK, bits 3:1 WP0..WP2, bit 4 PIN. The
software trigger needs no enable.

0x06 QUAL_CTRL (reset 0x0000_0001): bit 0 ALL, bits 12:8 C_VALUE, bits 20:16
C_MASK (1 = ignore the bit).

0x07 QUAL_ADDR, 0x08 QUAL_ADDR_MASK: reset 0.

0x0F ID: bits 7:0 version 0x01, bits 12:8 log2(DEPTH), bits 18:16
log2(SEG_MAX), bits 28:24 TS_W, others 0.

0x10 RD_PTR (reset 0): bits 15:0 INDEX (entry index from the oldest entry of
the segment), bits 27:24 SEG. A write loads both; a read returns them (INDEX
counts up with each pop).

0x11 RD_DATA: the data window, three words per entry (see `Readout`_):

====== =================================================================================
word   bits
====== =================================================================================
0      31 READY, 30 END, 29 GAP, (8+TS_W-1):8 DELTA, 4:0 C; others 0. With
       READY = 0 every field but END reads 0.
1      A[31:0]
2      D[31:0]
====== =================================================================================

SEG_INFO0(s) (reset 0, cleared at ARM and when segment s is opened): bit 31
CLOSED, bit 30 TRIGGERED (0: closed by STOP before any trigger), bits 15:0
TRIG_OFF (write offset at the trigger, or at the STOP when TRIGGERED = 0).

SEG_INFO1(s): bits 31:16 PRE_VALID, bits 15:0 POST_DONE (POST unless a STOP
closed the segment during its post count).

Readout
=======

The window holds at most one entry (flag HELD), a word index W (0, 1, 2) and a
flag STALE (the pointer's segment lost the content RD_PTR was written for; no
register bit of its own). END is "STALE, or the read pointer's segment is not
closed, or INDEX >= LEN of that segment". READY is HELD and not END. STALE is
kept for SEG below SEG_MAX only: a pointer to a higher segment reads END = 1 in
any case.

=================== =====================================================================
access (edge E)     result
=================== =====================================================================
write RD_PTR        SEG and INDEX loaded; HELD = 0; W = 0; STALE = 0
read, W = 0         returns word 0. READY = 1: W = 1. READY = 0: nothing changes
read, W = 1         returns A of the held entry; W = 2
read, W = 2         returns D of the held entry; W = 0; HELD = 0; INDEX = INDEX + 1;
                    STALE unchanged
=================== =====================================================================

A capture step at edge X that changes the table entry of the pointer's segment
(ARM's clear, an open, a close) clears HELD at edge X+1 and drops a fetch in
flight on that edge; an entry whose word 0 was read before that still returns its
own A and D in words 1 and 2. READY and END follow the table one clock late: such
a change shows in READY and END from access edge X+2, one access after the table
itself shows it. An entry fetched is never one written after its segment was
reopened. A fetch reads the address that `Capture step`_'s consequences give for
entry INDEX of segment SEG, with the table and the working L as they stand just
before the edge at which the read enters the RAM input flops.

STALE: a capture step at edge X that clears segment SEG or reopens it sets
STALE at edge X+1, unless an RD_PTR write lands at X or at X+1 (a pointer
written on the step's own edge or later is not made stale by that step).
ARM's clear of the table (an accepted ARM) clears every segment, whatever SEG;
a reopen is an open (advance() or REARM) of a segment that is closed, which
only RING = 1 does. Only an RD_PTR write clears STALE, on its access edge; a
word-2 pop leaves it as it is (INDEX still steps), and reset clears it.

While STALE is set, END = 1, READY = 0 and nothing is fetched, also once the
segment has closed again with new content: the host writes RD_PTR again.
STALE shows in END and READY from access edge X+2, one clock late like the
table change of that step (which also cleared HELD at X+1), and END then
reads 1 at every access until the next RD_PTR write lands, the
access after a word-2 pop included. After an ARM written at access edge E
(stepped at E+1), a pointer written at E-1 or earlier (or not written since
reset) reads END = 1 from access edge E+3 on; one written at E+1 or later is
not stale.

Prefetch: whenever HELD = 0, END = 0 and W = 0 the window fetches entry INDEX
of segment SEG. The one RAM port goes to the capture's write whenever the
capture step stores a slot; a read takes only a clock with no write, so a read
never delays a write. After a pointer change at access edge E (an RD_PTR write
or a word-2 pop):

* access edge E+1: READY = 0, END = 0 (not yet evaluated); after a word-2
  pop with STALE set after edge E, END = 1;
* from E+2: END is valid;
* the read enters the RAM input flops on the first edge F >= E+2 at which no
  write enters them, whose previous edge did not change the table entry of
  segment SEG, and before which STALE is 0 (a STALE pointer has no F); the
  RAM reads at F+1, HELD is set at F+2;
* READY reads 1 from access edge F+3: E+5 at the earliest, when no slot is
  stored from edge E+2 on.

When END clears because the segment closed in the step at edge X, the first
possible F is X+2.

While the capture stores a slot on every clock (qualifier ALL and the bus valid
on every clock) no read can be served and READY stays 0 with END = 0: the host
polls. A pointer to the open segment, to a segment never closed or past LEN
reads END = 1 and fetches nothing; when that segment closes (its END clears),
the fetch starts by itself, as long as the segment was not cleared or
reopened since RD_PTR was written (STALE = 0). After such a clear or reopen
the pointer keeps END = 1 and fetches nothing until RD_PTR is written again,
whatever the segment holds by then, so one pointer never reads from two
capture windows. A host reads a segment by writing RD_PTR = (s, 0), then, LEN
times: read RD_DATA until READY = 1 (or END = 1: no entry), then read RD_DATA
twice more.

RAM
===

One port, no write mask, ``DEPTH x ENTRY_W``, behind the wrapper
``it_ram_1p``: chip enable, write enable, address, write data, read data; a
read returns the addressed word on the edge after it is presented, a write
stores it on that edge. The inputs are driven by flops (the arbiter's) and the
output goes into a flop (the window's), so the RAM's own timing is isolated.
Entry bit layout in the RAM (internal): ``{A, D, C, delta, gap}`` with gap at
bit 0.

In simulation and lint the wrapper is the project's own behavioural model. With
the define ``IT_RAM_FAKERAM7``, set only by the implementation flow, the
wrapper maps DEPTH = 2048, ENTRY_W = 78 to two ASAP7 ``fakeram7_2048x39``
macros side by side (bits 38:0 and 77:39); any other shape with the define
fails elaboration. No unit knows about the macros.

Errors and corners
==================

========================================== ==========================================================
case                                       result
========================================== ==========================================================
trigger before the pre-trigger window      accepted; the segment records PRE_VALID = the number
has filled                                 stored so far (< PRE)
trigger during a post-trigger count        dropped, MISSED = 1; the segment closes as counted
trigger in the slot whose store completes  the slot is handled in POST: dropped, MISSED = 1
the post count
trigger while FULL                         dropped, MISSED = 1
trigger while IDLE or STOPPED              ignored, no flag
source already high at ARM                 no trigger until it falls and rises
all segments full, RING = 0                state FULL, nothing more stored; REARM refused (no
                                           effect); ARM starts over
all segments full, RING = 1                the oldest closed segment is reopened (cleared) and
                                           overwritten
ARM with SEG_LOG2 > log2(SEG_MAX), with    refused: CFG_ERR = 1, state, table and run unchanged
PRE + POST > L, or RING with one segment
ARM while capturing (PRE or POST)          accepted: the run restarts, table cleared, the open
                                           segment's data dropped
REARM while capturing, IDLE or FULL        no effect
STOP in IDLE, STOPPED, FULL                no effect
STOP in PRE                                segment closed with TRIGGERED = 0, its PRE_VALID
                                           newest entries kept
STOP in POST                               segment closed with POST_DONE < POST
configuration written during capture       reads back at once, used from the next ARM
read of the open segment, of a segment     END = 1, no fetch, no side effect
not closed, of SEG >= S
read past a segment's end (INDEX >= LEN)   END = 1, no fetch, no side effect
read with no free RAM cycle yet            READY = 0, END = 0, no side effect; host retries
read segment reopened (RING) or table      HELD cleared, STALE = 1: END = 1, nothing fetched,
cleared (ARM) after RD_PTR was written     also once the segment has closed again, until RD_PTR
(during readout or before it)              is written again; a word-2 pop keeps STALE; a partly
                                           read entry completes from the window
timestamp saturation                       delta = 2^TS_W - 1 with GAP = 1
exactly 2^TS_W - 1 clocks                  delta = 2^TS_W - 1 with GAP = 0
reset in operation                         every register, the table, the state (IDLE) and the
                                           window back to reset values; a RAM access in flight is
                                           dropped; RAM contents kept but unreadable (no segment
                                           closed)
reserved address, reserved bit             reads 0, write ignored
several CONTROL bits in one write          only the first of ARM, STOP, REARM, TRIG acts
========================================== ==========================================================

Units
=====

Module names carry the prefix ``it_`` (top ``imp_trace``), signal names the
unit's prefix; suffixes as in imp-watch (``_q`` flop, ``_d`` next value,
``_s1`` sample stage). Each unit includes ``imp_trace_defs.vh``.

imp_trace #(DEPTH, SEG_MAX, TS_W)
   the ports of `Top-level ports`_: reset synchronizer (``iw_rst_sync``), the
   units below and the RAM. Parameters outside their legal values stop
   elaboration.

it_bus_sample
   in: ``clk_i``, ``rst_ni``, ``bus_valid_i``, ``bus_addr_i``, ``bus_data_i``,
   ``bus_ctrl_i``. out: ``bs_valid_s1_o`` (reset 0), ``bs_addr_s1_o``,
   ``bs_data_s1_o``, ``bs_ctrl_s1_o`` (no reset).

it_trig
   in: ``clk_i``, ``rst_ni``, ``trig_break_i``, ``trig_wp_i[2:0]``,
   ``trig_pin_i`` (through ``iw_sync``), ``rg_trig_sel_i[4:0]``. out:
   ``tg_rise_o[4:0]`` (each source's edge at this slot), ``tg_trigger_o`` (an
   enabled one).

it_regs #(DEPTH, SEG_MAX, TS_W)
   the register port; the capture state, events and table; the window. out: the
   configuration, qualifier and trigger select registers; ``rg_arm_wr_o`` (an
   ARM written on this edge, not a flop: on that edge the capture registers the
   acceptance check and the configuration its step will work with, so that the
   step runs from flops; no other access lands on that edge, so both are the
   registers as they stand in the step, and the working copies still change
   only in the step, as `Capture step`_ gives), ``rg_cmd_stop_o``,
   ``rg_cmd_rearm_o``, ``rg_cmd_trig_o`` (flops, one clock, for the step of the
   slot sampled on the access edge), ``rg_ptr_wr_o``, ``rg_ptr_seg_o``,
   ``rg_ptr_index_o``, ``rg_pop_o`` (on the access edge).

it_capture #(DEPTH, SEG_MAX, TS_W, AW, ENTRY_W)
   the capture step. out: ``cp_wr_o``, ``cp_wr_addr_o``, ``cp_wr_data_o`` (the
   step's store, into the RAM input flops on this edge), ``cp_state_o``,
   ``cp_cur_seg_o``, ``cp_cfg_err_o``, ``cp_missed_o`` (events of this edge),
   ``cp_wk_seg_log2_o`` (the working copy, changed in an ARM's step), the table
   ``cp_tb_*_o`` (fields 0 while a segment is not closed), ``cp_tb_touch_o``
   (flop: the previous step changed that entry) and ``cp_tb_clear_o`` (flop:
   the previous step cleared that entry by an accepted ARM or reopened it).

it_readout #(SEG_MAX, TS_W, AW, ENTRY_W)
   the read pointer, STALE, END, the entry's address (a flop), the window
   (HELD, W, the RAM output flop). out: ``ro_rd_req_o``, ``ro_rd_addr_o``,
   ``ro_ready_o``, ``ro_end_o``, ``ro_word_o`` (the word a read of RD_DATA
   returns), the pointer.

it_ram_arb #(AW, ENTRY_W)
   the RAM input flops ``ar_ce_q_o``, ``ar_we_q_o``, ``ar_addr_q_o``,
   ``ar_wdata_q_o``; ``ar_rd_grant_o`` = fetch request and no write this step.

it_ram_1p #(DEPTH, WIDTH, AW)
   ``clk_i``, ``ce_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``: see
   `RAM`_.

Verification plan
=================

C++ testbenches on Verilator 5.052 with random initial state, assertions on and
a cycle watchdog, in the style of the imp-watch tests. Expected values come
from a C++ reference model written from this specification: the capture step,
the table, the readout and its timing bounds. The model predicts every stored
entry and every table field; the test reads each closed segment through the
register port and compares entry by entry. Bus traffic is random (valid on
every clock, bursts, long idle gaps beyond MAX), qualifier and trigger settings
random per seed; the register driver issues back-to-back accesses as well as
sparse ones.

Bound checkers (verif/checkers, their own file list), run in every test:

* no RAM read and write presented on the same clock; a read only on a clock
  with no write, and on every such clock with a fetch waiting; every write of a
  step at the RAM inputs on the next clock, whole;
* the open segment, its offset and counts, the read segment and every RAM
  address in range (address inside segment ``cur`` for writes, inside segment
  SEG for reads), and every closed segment's record inside the geometry, on
  every clock; every step working with the configuration `Capture step`_ gives
  it, and the working copies changed only in an accepted ARM's step;
* readout handshake: READY implies HELD, and the segment closed with INDEX < LEN
  on the clock before; a word-0 read with READY = 0 changes nothing; the word
  sequence 0, 1, 2 with INDEX + 1; one fetch at a time; HELD is set only by a
  fetch issued for the current pointer; STALE set by a clear or reopen of
  segment SEG (not on or after an RD_PTR write's edge), cleared only by an
  RD_PTR write, and while it is set END = 1, READY = 0 and no fetch; the
  capture's clear flags set for every segment after an accepted ARM and
  otherwise only for a segment closed before the step;
* every fetch at the address of `Capture step`_'s formula for the pointer, and
  every entry entering the window equal to the word last written at that
  address (a shadow of the RAM's writes in the checker);
* no slot dropped: while capturing, every valid qualified slot is written in
  the step that decides on it (the one exception being the slot whose trigger
  fills the last segment), and nothing is written outside capture.

================================ ============================================================
cover point                      reached when
================================ ============================================================
seg_log2_{0,1,2,3}               a run with each segment count (SEG_MAX = 8)
ring_wrap                        RING: a closed segment reopened
stop_mode_full                   RING = 0: state FULL reached
trig_src_{break,wp0,wp1,wp2}     a trigger from each source
trig_src_{pin,sw}                a trigger from PIN and from CONTROL.TRIG
trig_level_at_arm                BREAK high at ARM, no trigger until it rises again
trig_pre_unfilled                trigger with pre_cnt < PRE
trig_in_post                     trigger in POST (MISSED)
trig_on_last_post                trigger on the slot that completes POST
trig_in_full                     trigger in FULL (MISSED)
post_zero, pre_zero              runs with POST = 0 and with PRE = 0
pre_post_eq_len                  PRE + POST = L
cfg_err_{seg,sum,ring1}          each refused ARM
arm_in_capture                   ARM in PRE and in POST
rearm_after_stop                 REARM from STOPPED
rearm_ignored                    REARM in PRE, POST, IDLE and FULL
stop_in_{pre,post}               STOP in each capturing state
back_to_back_close               segments closed on consecutive steps (POST = 1)
every_clock_capture              slots stored on every clock for over L clocks
ts_{saturate,exact_max}          GAP = 1, and delta = MAX with GAP = 0
qual_{all,addr_mask,ctrl_mask}   each qualifier setting storing and rejecting slots
read_{open,past_end}             END for the open segment and past LEN
read_starved                     READY = 0 for over 100 clocks with capture on every clock
read_during_capture              a closed segment read whole while capture goes on
read_reopened                    the read segment reopened in RING during readout
ready_latency_5                  READY at E+5 with no writes
w1c_event_same_edge              CFG_ERR or MISSED event on the edge of its W1C write
rst_mid_{capture,prefetch}       rst_ni asserted in POST and with a read in flight
================================ ============================================================
