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

- Mutant m30 of ``verif/mutants.tsv`` (the arbiter's idle write-data default) was
  proved equivalent at the top-level pins by eqy for the default parameters only;
  at the arbiter's own ports the idle value differs. In 2.0 the arbitrated write data
  reaches ``aux_wdata_o`` without a valid gate (with the gate, ``make sta`` on an
  uncommitted variant reported -105.2 ps at ``aux_wdata_o[0]`` before placement), so
  m30 is no longer equivalent at the pins and ``make mutants`` reports it SURVIVED.
  The specification now fixes ``aux_wdata_o`` and ``aux_write_o`` at 0 between
  accesses; the top-level harness and the system-side test check that before every
  edge, but the row still names ``host_arb/seed1`` and "equivalent (eqy)".
- ``make mutants`` on the 2.0 RTL, run before the 2.0 reference model: 30 rows, 19
  KILLED, 10 INVALID, 1 SURVIVED (m30, above). The INVALID rows (m04, m10, m13, m14,
  m15, m16, m18, m21, m24, m25) named runs that then failed against the 1.0 model, so
  the unmutated copy did not pass them; those runs pass with the 2.0 model, and
  ``make mutants`` has not been run again since.

- ``aux_valid_o``, ``aux_write_o`` and ``aux_wdata_o`` are decodes of the arbitrated
  access (specification, "Auxiliary register port"), not flops; ``aux_valid_o`` ends
  the worst pre-placement ``clk_i`` path of ``make sta`` (through the SPI commit and
  the arbiter). ``make pnr`` has not been run on the 2.0 RTL.
- The formal wrapper of ``iw_halt_ctrl`` ties ACTION to 00, ``bs_ext_halt_s1_i`` and
  the EXT clear to 0, so ``make formal`` proves the 1.0 protocol only; the 2.0 rules
  of the unit (actions, EXT, trigger pulses, halt start) are checked in simulation
  only: by its bound checker and against the reference model in the ``halt_ctrl``
  unit test and the top-level tests, which drive ``ext_halt_i``.
- The gate-level reset bench does not check the reset values of ``trig_o`` and
  ``aux_valid_o``; they are left unconnected there.
- Through the pins a host write's landing edge is not chosen by the test (the
  crossings give 1 to 4 clocks): the top-level cases that write PASS, a control
  value or a chain source's control value in the cycle of a match
  (``top_wp2_directed`` pass, fields and chain) take the outcome of each race from
  the model at the observed landing edge, check every output on every clock, and
  count the races that met the edge they aim at. The landings on exactly N and N+1
  are driven in the system-side test (``sysside`` land2), at the register file's
  access port.
- ``tests/unit/wp_unit`` neither writes nor reads select index 7 of
  ``iw_wp_unit``: the specification gives the unit no register there (index 7 is
  global).
- The stand-in companion on the auxiliary port (``iw::AuxCompanion``) is one C++
  class, used both on the pins and inside the model; ``top_aux`` types its expected
  words per case from the class's definition, and the harness checks that the two
  copies agree on every clock. A companion that needs wait states is outside what the
  port allows and is not modelled.
- The random 2.0 tests reach their cover checks (every ACTION and ADDR_MODE fired,
  RANGE with value 0 and 1, CHAIN, PASS decrements, ``ext_halt_i``) by biased
  stimulus on their fixed seeds; an earlier, less biased version of the stimulus
  missed the RANGE value 1 and CHAIN checks on some seeds (no output mismatch in
  those runs).

Not yet built
=============

- The external boundary-scan port is not built: EXT_BSCAN only sets identification
  bit 16.

- sigrok-cli decodes the pin trace of one short top-level test (``top_sigrok``),
  not of the long random tests; its jtag decoder takes an extra bit from a scan that
  passes through Pause-DR, so that test does not pause.
- ``make formal`` has no tasks for ``iw_spi_shift``, ``iw_dbg_regs``,
  ``iw_wp_unit``, ``iw_bus_sample`` and ``iw_mailbox``; ``iw_halt_ctrl`` is proved at
  NUM_WP=2 only.
- ``make coverage``, ``make formal``, ``make mutants``, ``make sta`` and
  ``make pnr`` are not part of ``.ci/run``.
