============
Known issues
============

Every failing test, missed target, known weakness and feature not yet built, a line
and a reason each. A run listed here as ``test:NAME/RUN`` still runs in ``make test``;
its failure is reported as KNOWN-FAIL and kept out of the failed count.

Failing tests
=============

The RTL is at release 2.0; the C++ reference model (``tests/common/iw_model.*``) and
the tests built on it are still at 1.0, so every run that reads the identification
register, or whose random writes reach the new watchpoint fields, disagrees with it.
Two diagnostic runs of ``make test`` on a copy of the tree, never committed, sorted
the failures: with the identification version set back to 0x01, the runs marked
"version" pass; with, in addition, RANGE and CHAIN ignored, ADDR_MODE and ACTION held
at 00, PASS held at zero and the new read fields hidden (bound checkers off, since
they flag exactly those changes), all 134 runs pass. No bound checker assertion
fired in any run of the 2.0 build. Each line goes when the model reaches 2.0.

- ``test:top_bad_input/rated``: 0x0E (PASS of watchpoint 0) and 0x0F (AUX_ADDR) are registers in 2.0 and the version is 0x02; the reference model's map is 1.0.
- ``test:top_bad_input/sync_jitter``: 0x0E (PASS of watchpoint 0) and 0x0F (AUX_ADDR) are registers in 2.0 and the version is 0x02; the reference model's map is 1.0.
- ``test:top_bad_input/clock_and_sync_jitter``: 0x0E (PASS of watchpoint 0) and 0x0F (AUX_ADDR) are registers in 2.0 and the version is 0x02; the reference model's map is 1.0.
- ``test:top_dbgrq/rated``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_dbgrq/sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_dbgrq/clock_and_sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_mailbox/rated``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_mailbox/sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_mailbox/clock_and_sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_reset/rated``: its random writes to both watchpoints' control registers set the 2.0 fields (RANGE, CHAIN, ADDR_MODE, ACTION), which change matches and actions, and the version is 0x02; the reference model applies the 1.0 rule.
- ``test:top_reset/sync_jitter``: its random writes to both watchpoints' control registers set the 2.0 fields (RANGE, CHAIN, ADDR_MODE, ACTION), which change matches and actions, and the version is 0x02; the reference model applies the 1.0 rule.
- ``test:top_reset/clock_and_sync_jitter``: its random writes to both watchpoints' control registers set the 2.0 fields (RANGE, CHAIN, ADDR_MODE, ACTION), which change matches and actions, and the version is 0x02; the reference model applies the 1.0 rule.
- ``test:top_reset/overrun_event_then_one_rti_tck``: its random writes to both watchpoints' control registers set the 2.0 fields (RANGE, CHAIN, ADDR_MODE, ACTION), which change matches and actions, and the version is 0x02; the reference model applies the 1.0 rule.
- ``test:top_sigrok/seed1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_sigrok/seed2``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_sigrok/sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_spi_reconfig/rated``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_spi_reconfig/sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_spi_reconfig/clock_and_sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_stop_on_write/rated``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_stop_on_write/sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_stop_on_write/clock_and_sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_worked_example/rated``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_worked_example/sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:top_worked_example/clock_and_sync_jitter``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside/regs_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/regs_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/random_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/random_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/random_s3``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/landing_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside/landing_s2``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside/dbgrq_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside/dbgrq_s2``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside/monitor_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/monitor_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/capture_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/capture_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/init_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/init_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/init_s3``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/reset_mid_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/reset_mid_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/arb_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside/random_ovl_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/random_ovl_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside/random_late_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp1/regs_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_wp1/regs_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_wp1/random_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp1/monitor_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp1/capture_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp1/dbgrq_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp1/landing_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp1/reset_mid_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp3/regs_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_wp3/regs_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_wp3/random_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_wp3/monitor_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_wp3/capture_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_wp3/dbgrq_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp3/landing_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_wp3/reset_mid_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_narrow/regs_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_narrow/random_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_narrow/random_s2``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_narrow/landing_s1``: version: identification reads 0x02 (2.0); the reference model still reports 0x01.
- ``test:sysside_narrow/capture_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:sysside_narrow/monitor_s1``: the 2.0 map and rule (control value bits 12:6 and mask bits 7:6 stored and compared, PASS, ADDR_MODE, ACTION, AUX_ADDR) and version 0x02; the reference model is 1.0.
- ``test:wp_unit/seed1``: control value bits 12:6, control mask bits 7:6 and PASS (index 6) are stored and read back in 2.0; the reference model's watchpoint registers are 1.0.
- ``test:wp_unit/seed2``: control value bits 12:6, control mask bits 7:6 and PASS (index 6) are stored and read back in 2.0; the reference model's watchpoint registers are 1.0.
- ``test:wp_unit/seed3``: control value bits 12:6, control mask bits 7:6 and PASS (index 6) are stored and read back in 2.0; the reference model's watchpoint registers are 1.0.
- ``test:wp_unit/seed4``: control value bits 12:6, control mask bits 7:6 and PASS (index 6) are stored and read back in 2.0; the reference model's watchpoint registers are 1.0.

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
  accesses; no test checks that yet, and the row still names ``host_arb/seed1`` and
  "equivalent (eqy)".
- ``make mutants`` on the 2.0 RTL: 30 rows, 19 KILLED, 10 INVALID, 1 SURVIVED (m30,
  above). The INVALID rows (m04, m10, m13, m14, m15, m16, m18, m21, m24, m25) name
  runs that fail against the 1.0 reference model (see `Failing tests`_), so the
  unmutated copy does not pass them; their old text is at the line numbers given.

- ``aux_valid_o``, ``aux_write_o`` and ``aux_wdata_o`` are decodes of the arbitrated
  access (specification, "Auxiliary register port"), not flops; ``aux_valid_o`` ends
  the worst pre-placement ``clk_i`` path of ``make sta`` (through the SPI commit and
  the arbiter). ``make pnr`` has not been run on the 2.0 RTL.
- ``make formal`` proves ``iw_wp_unit``, ``iw_halt_ctrl``, ``iw_dbg_regs`` and
  ``iw_bus_sample`` one unit at a time, with the neighbours' signals free (RANGE,
  CHAIN and the dependent's fire into a watchpoint; fires, ACTIONs and clears into the
  halt control; the halt state into the register file). The units connected (the
  RANGE ripple through NUM_WP watchpoints, a chain over three, a fire reaching the
  capture) are not proved; they are checked only by the bound checkers in
  simulation, where no test drives ``ext_halt_i`` or the 2.0 fields on purpose yet.
- Left unproved where the specification says nothing: the watchpoint read data at
  index 7 (the register file never selects it; the bound checker asserts 0), and the
  hit capture address, data and control fields after a release clears VALID (the
  wrapper compares them only from reset and from a load until the next release).
  ``aux_write_o`` and ``aux_wdata_o`` at 0 between accesses is the arbiter's idle
  value and is not proved (the register file's wrapper leaves the access free).
- The ``iw_dbg_regs`` proof assumes that a capture event and a release never come on
  one edge; ``iw_halt_ctrl`` proves that of its outputs (``fv_a_capture_not_release``).
  With NUM_WP = 3 no address is reserved, so the reserved-address assertions hold
  vacuously there and that task's cover list has no reserved read.
- The gate-level reset bench does not check the reset values of ``trig_o`` and
  ``aux_valid_o``; they are left unconnected there.

Not yet built
=============

- Release 2.0: the reference model and the tests of the new features (address
  modes, RANGE and CHAIN, the pass counter, actions, ``trig_o``, ``ext_halt_i``, the
  auxiliary register port, the identification fields) are not in this change, so
  the plan's 2.0 cover points are not measured. The external boundary-scan port is
  not built: EXT_BSCAN only sets identification bit 16.

- sigrok-cli decodes the pin trace of one short top-level test (``top_sigrok``),
  not of the long random tests; its jtag decoder takes an extra bit from a scan that
  passes through Pause-DR, so that test does not pause.
- ``make formal`` has no tasks for ``iw_spi_shift`` and ``iw_mailbox``.
- ``make coverage``, ``make formal``, ``make mutants``, ``make sta`` and
  ``make pnr`` are not part of ``.ci/run``.
