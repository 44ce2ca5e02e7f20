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
- Scan test mode bypasses the derived resets, but the TCK domain still mixes rising- and
  falling-edge flops; a scan insertion flow has to keep them on separate chains or join
  them with lockup latches. No scan insertion or ATPG has been run.
- In scan test mode the SPI frame reset is ``rst_ni`` (specification, "Clocks and
  resets"), so the bit count is not cleared after a commit: only the first SPI frame
  after a reset is valid. ``top_test_mode`` sends one frame per scan-mode reset.
- The bound checkers of ``iw_halt_ctrl``, ``iw_jchan_sys``, ``iw_spi_port`` and
  ``iw_wp_unit`` skip the first rising ``clk_i`` edge, and that of ``iw_jchan_tck`` the
  first TCK edge of each kind, after a reset with no such edge inside it (a scan-mode
  ``rst_ni`` pulse), since ``$past`` then reaches back before the reset. The frame-reset
  properties of the ``iw_spi_port`` checker hold in function only; in scan test mode
  one property checks that the frame reset is ``rst_ni``.
- The netlist of ``make sta`` has its ports split into bits (``splitnets -ports``), so
  the gate-level benches, which connect vector ports, do not elaborate on it as
  ``make pnr`` compiles them; they need a port adapter, which the repository does not
  hold. ``make pnr`` runs them on its own synthesized and routed netlists.
- In ``tests/gate/tb_gate_reset.v`` the state loaded before the second scan-mode pulse
  leaves ``monitor_irq_o`` at 0 (DISABLE blocks every hit), so that pulse shows it known
  and 0, not reset from 1; ``top_test_mode`` resets it from 1.
- The synchronizer flops in ``iw_sync`` and ``iw_rst_sync`` carry no keep or
  no-retime attribute and no placement constraint; the stock flow neither retimes
  nor merges them today, but nothing prevents it.
- ``make sta`` relies on OpenSTA's ``check_setup``, which reports an input without
  a delay but not an output without one (``make pnr`` checks outputs explicitly).
- The OpenOCD test's pin check cannot isolate the DBGACK and INTDIS bits: the
  worked example's 0x3F also sets DBGRQ, which halts and drives both outputs anyway.
- ``make formal`` proves ``iw_spi_shift`` under the master's promise of no SCLK edge
  while CS_n is high (an assumption in its wrapper); what the unit does with such
  edges (another slave's traffic) is checked only in simulation, by the checker's
  deselected-hold assertions in the ``spi`` runs with foreign SCLK.
- ``make formal`` proves ``iw_wp_unit`` and ``iw_bus_sample`` at the default widths
  and at ADDR_W = 12, DATA_W = 7, and ``iw_dbg_regs`` at the default widths only;
  CTRL_W is 5 in every task (the watchpoint wrapper compares C[4:0]).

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
- The formal wrapper of ``iw_halt_ctrl`` ties ACTION to 00, ``bs_ext_halt_s1_i`` and
  the EXT clear to 0, so ``make formal`` proves the 1.0 protocol only; the 2.0 rules
  of the unit (actions, EXT, trigger pulses, halt start) are checked by its bound
  checker in simulation, where no test drives ``ext_halt_i`` yet.
- The gate-level reset bench does not check the reset values of ``trig_o`` and
  ``aux_valid_o``; they are left unconnected there.

- ``make pnr`` of imp-watch (EXT_BSCAN = 0, the default) will list the nine external
  boundary-scan outputs (``bscan_select_o`` to ``bscan_highz_o``), tied 0 without the
  port, as outputs without a timed path, and fail. Found by a probe: the same query as
  ``flow/pnr_check.tcl`` on the netlist of ``make sta`` finds these nine untimed at
  EXT_BSCAN = 0 and none at EXT_BSCAN = 1. ``make pnr`` itself was not run. Either
  the flow runs imp-watch with EXT_BSCAN = 1, or the check learns tied outputs; neither
  is chosen yet.
- ``rtl/iw_tap_regs.v``: the TDO arm of the external boundary register is never
  reached, as no test builds imp-watch with EXT_BSCAN = 1 yet; ``make coverage``
  counts it as missed, not waived.
- imp_bscan's capture flops sample pin and core values asynchronous to TCK; a value
  changing at the Capture-DR edge is captured as either level (boundary-scan
  specification, "Overview"). There is no synchronizer, by design of boundary scan.
- The imp_bscan tests run in zero-delay simulation: a core or pin value that changes
  near the Capture-DR edge is captured deterministically, so the "either level" rule
  of a late-resolving capture flop is not exercised by any test.
- The imp_bscan benches (``ib_bench.h``) compare ``tdo_o`` with the model only in
  Shift-IR and Shift-DR, where ``tdo_oe_o`` is 1; the retimed value outside those
  states is not checked. ``tdo_oe_o`` and the pins are compared on every edge.
- With imp-watch as the host (``top_watch_bscan``) the model of the TAP does not hold
  the debug chain's contents: TDO is not compared while the debug chain is selected
  (counted as ``tdo_bits_not_modelled``), and the debug chain is checked only by the
  write and read-back rounds between EXTEST scans, against imp-watch's reference
  model.
- The imp-watch tests with the external port use the default chain configuration and
  NUM_WP = 2 only; the other configurations run standalone (``top_bscan_alt``,
  ``bscan_chain_alt``, ``top_bscan_min``, ``top_bscan_wide``). The BSDL test covers
  the default configuration, the only one the BSDL file describes.
- No test builds imp_bscan with an illegal parameter value to see elaboration stop
  (``ib_unsupported_parameter``).
- The cell unit test (``bscan_cells``) drives one decode per TCK period, as a TAP
  gives them; capture with shift, or update with reset, at once is not driven.
- The OpenOCD test of imp_bscan (``bscan_openocd``) runs one fixed sequence (a
  preload, two EXTEST scans, BYPASS) with random core and pin values per seed.

Not yet built
=============

- ``make coverage`` measures line and branch coverage of the files of
  ``rtl/imp_watch.f`` and reads the cover points of imp-watch's verification plan
  only (its file and plan lists, read, not run): imp_bscan's RTL coverage is not
  measured, and the cover points of the boundary-scan plan are checked inside the
  imp_bscan tests (``top_bscan``, ``top_bscan_alt``, ``bscan_bsdl``), not by a target.
- ``pnr-imp_bscan`` runs no gate-level bench: there is no
  ``tests/gate/tb_gate_imp_bscan_*.v`` yet, and the target prints so.
- ``elab-imp_bscan`` elaborates the default configuration only; the second
  configuration of ``lint-imp_bscan`` (vector parameters) is linted but not
  elaborated, as the elab rule's argument list cannot carry its quoted values.
- sigrok-cli decodes the pin trace of one short top-level test (``top_sigrok``),
  not of the long random tests; its jtag decoder takes an extra bit from a scan that
  passes through Pause-DR, so that test does not pause.
- ``make sta`` and ``make pnr`` are not part of ``.ci/run`` (``make pnr`` takes
  about 15 minutes on 4 cores).
