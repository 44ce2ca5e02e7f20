============
Known issues
============

Every failing test, missed target, known weakness and feature not yet built, a line
and a reason each. A run listed here as ``test:NAME/RUN`` still runs in ``make test``;
its failure is reported as KNOWN-FAIL and kept out of the failed count.

Failing tests
=============

None.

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

- imp_trace (the bus trace buffer, "imp_trace: bus trace buffer specification") has
  no unit, top or system tests and no C++ reference model in this tree yet; its RTL
  has been run only through ``lint-imp_trace``, ``elab-imp_trace``,
  ``sta-imp_trace``, ``pnr-imp_trace-check`` and the bound checkers of
  ``verif/imp_trace_checkers.f``, which nothing in ``make test`` exercises yet.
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
