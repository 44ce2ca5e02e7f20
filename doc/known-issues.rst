============
Known issues
============

Every failing test, missed target, known weakness and feature not yet built, a line
and a reason each. A run listed here as ``test:NAME/RUN`` still runs in ``make test``;
its failure is reported as KNOWN-FAIL and kept out of the failed count.

Failing tests
=============

The imp_trace runs below fail for one reason: the design's bound assertions
``a_fetch_address`` (``imp_trace_chk``) and ``a_fetch_in_segment``
(``it_readout_chk``) stop the run on the edge where an ARM that changes the segment
count takes its step while the readout window issues a fetch for a segment outside the
new geometry. Every register access before that edge matched the model; with those two
checker files left out of the build the same runs pass (checked once, not part of
``make test``).

- ``test:trace_regs/s2``: ARM with a new segment count on a fetch edge:
  the two assertions fail.
- ``test:trace_regs/rst``: ARM with a new segment count on a fetch edge:
  the two assertions fail.
- ``test:trace_regs/long``: ARM with a new segment count on a fetch edge:
  the two assertions fail.
- ``test:trace_regs_min/s2``: ARM with a new segment count on a fetch edge:
  the two assertions fail.
- ``test:trace_top/arm_during_fetch_fewer_segs``: ARM with a new segment count on a
  fetch edge: the two assertions fail.

Missed targets
==============

None measured as missed. The figures and the targets that measured them are in the
README.

Known weaknesses
================

- imp_trace readout starves while the capture stores a slot on every clock (its
  specification, "Readout"): the one RAM port goes to the writes, READY stays 0 and
  the host can only poll. Segments closed during such a run are read after it.
- imp_trace: the RAM wrapper maps only the 2048 x 78 shape to the ASAP7 macros;
  any other DEPTH or TS_W with ``IT_RAM_FAKERAM7`` stops elaboration instead of
  falling back to another macro or to flops.
- imp_trace's specification gives the ARM's copy of the configuration two edges:
  "Capture step" copies it in the step that clears the table, "Units" (``it_regs``,
  ``rg_arm_wr_o``) on the access edge, a clock before that step. The failing runs
  above come only when the ARM changes the segment count. Found from those runs.
- imp_trace PIN trigger under ``+iw_sync_jitter`` (``trace_regs/pin_jitter``,
  ``trace_regs_def/pin_jitter``): PIN changes only in quiet windows, so those runs
  check that the trigger lands inside the window, not its slot; the runs without the
  plusarg check the slot.
- imp_trace model and tests do not cover a segment reopened and closed again within
  two clocks while a fetch for it is in flight; the top test's read during capture
  keeps its trigger rate low in RING so that a read ends before its segment is
  reopened, and a read cut by a reopen stops its entry compare (``MEASURE
  segment_reads_cut_by_reopen``), the access compare going on.
- imp_trace: the behavioural RAM model's read data on a write clock is unchanged;
  the macros' behaviour there is not modelled. The design never reads on a write
  clock (checked by ``it_ram_arb_chk``), so no result depends on it.

- TRST_n asserted within the setup window of an Update-DR falling edge can let
  ``req`` and the pending-event flops of the request channel resolve differently:
  one JTAG length or overrun event may be lost or raised spuriously. The record
  itself is loaded half a TCK earlier by flops that TRST_n does not reset, so an
  access is executed whole or not at all. Found by design review, not by a test.
- The JTAG overrun event counts once per run of dropped scans (specification,
  "Debug chain frame"): if software clears JTAG_OVERRUN over SPI in the middle of
  such a run, the later drops of that run do not set it again.
- No scan test mode: the derived asynchronous resets (system, TCK channel, SPI frame
  reset) are not controllable from a pin, and the TCK domain mixes rising- and
  falling-edge flops. A scan insertion flow would need a reset bypass.
- The synchronizer flops in ``iw_sync`` and ``iw_rst_sync`` carry no keep or
  no-retime attribute and no placement constraint; the stock flow neither retimes
  nor merges them today, but nothing prevents it.
- ``make sta`` relies on OpenSTA's ``check_setup``, which reports an input without
  a delay but not an output without one (``make pnr`` checks outputs explicitly).
- The OpenOCD test's pin check cannot isolate the DBGACK and INTDIS bits: the
  worked example's 0x3F also sets DBGRQ, which halts and drives both outputs anyway.
- ``rtl/iw_spi_port.v``: the arm for a valid commit answered by neither grant nor
  refuse is never reached; the arbiter always answers (checked by the arbiter's
  ``a_request_answered``). It is counted as missed by ``make coverage``, not waived.

- Mutant m30 of ``verif/mutants.tsv`` (the arbiter's idle write-data default) is
  proved equivalent at the top-level pins by eqy for the default parameters only;
  at the arbiter's own ports the idle value differs, and the specification leaves it
  open.

Not yet built
=============

- imp_trace is tested in ``make test`` against a C++ reference model
  (``tests/common/it_model.cpp``) by ``trace_ram`` and ``trace_ram_small``
  (``it_ram_1p``), ``trace_readout`` and ``trace_readout_small`` (``it_readout``),
  ``trace_trig`` (``it_trig`` and ``it_bus_sample``), ``trace_ram_arb``
  (``it_ram_arb``), ``trace_regs``,
  ``trace_regs_min``, ``trace_regs_def``, ``trace_regs_seg1`` and
  ``trace_regs_seg16`` (``imp_trace`` at five parameter sets) and ``trace_top``.
  ``it_capture`` and ``it_regs`` have no test at their own ports:
  they are checked only through ``imp_trace``'s register port, every access
  compared with the model on its edge.
- No system test puts imp_watch and imp_trace in one testbench (the auxiliary
  register port, ``break_o`` and ``trig_o`` into the trace buffer's triggers).
- ``make coverage`` measures line and branch coverage of the files of
  ``rtl/imp_watch.f`` only; imp_trace's RTL coverage is not measured.
- imp_trace has no gate-level bench (``tests/gate/tb_gate_trace_*.v``), so
  ``pnr-imp_trace-gate``, and with it ``pnr-imp_trace``, fails by design until one
  is written (the macro's simulation model for it is
  ``verif/models/fakeram7_2048x39.v``).

- sigrok-cli decodes the pin trace of one short top-level test (``top_sigrok``),
  not of the long random tests; its jtag decoder takes an extra bit from a scan that
  passes through Pause-DR, so that test does not pause.
- ``make formal`` has no tasks for ``iw_spi_shift``, ``iw_dbg_regs``,
  ``iw_wp_unit``, ``iw_bus_sample`` and ``iw_mailbox``; ``iw_halt_ctrl`` is proved at
  NUM_WP=2 only.
- ``make coverage``, ``make formal``, ``make mutants``, ``make sta`` and
  ``make pnr`` are not part of ``.ci/run``.
