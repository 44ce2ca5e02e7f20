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
- ``make formal`` proves ``iw_spi_shift`` under the master's promise of no SCLK edge
  while CS_n is high (an assumption in its wrapper); what the unit does with such
  edges (another slave's traffic) is checked only in simulation, by the checker's
  deselected-hold assertions in the ``spi`` runs with foreign SCLK.
- ``make formal`` proves ``iw_wp_unit`` and ``iw_bus_sample`` at the default widths
  and at ADDR_W = 12, DATA_W = 7, and ``iw_dbg_regs`` at the default widths only;
  CTRL_W is 5 in every task (the watchpoint wrapper compares C[4:0]).

- Mutant m30 of ``verif/mutants.tsv`` (the arbiter's idle write-data default) is
  proved equivalent at the top-level pins by eqy for the default parameters only;
  at the arbiter's own ports the idle value differs, and the specification leaves it
  open.

Not yet built
=============

- sigrok-cli decodes the pin trace of one short top-level test (``top_sigrok``),
  not of the long random tests; its jtag decoder takes an extra bit from a scan that
  passes through Pause-DR, so that test does not pause.
- ``make coverage``, ``make formal``, ``make mutants``, ``make sta`` and
  ``make pnr`` are not part of ``.ci/run``.
