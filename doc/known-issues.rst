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
- imp_trace PIN trigger under ``+iw_sync_jitter`` (``trace_regs/pin_jitter``,
  ``trace_regs_def/pin_jitter``): PIN changes only in quiet windows, so those runs
  check that the trigger lands inside the window and that the read data follow one of
  its two allowed landings for the whole window, not its slot; the runs without the
  plusarg check the slot.
- imp_trace's read during capture (``trace_top`` ``read_during_capture_ring``) keeps its
  trigger rate low in RING so that a read ends before its segment is reopened, and a read
  cut by a reopen stops its entry compare (``MEASURE segment_reads_cut_by_reopen``), the
  access compare going on. Reopens and closes within two clocks of each other, some with
  a fetch in flight, are driven by ``trace_top/reopen_sweep`` and the ``trace_readout``
  reopen runs, against the model's STALE rule.
- imp_trace: the behavioural RAM model's read data on a write clock is unchanged;
  the macros' behaviour there is not modelled. The design never reads on a write
  clock (checked by ``it_ram_arb_chk``), so no result depends on it.

- TRST_n asserted within the setup window of a TCK falling edge with the request
  channel free can let ``req`` and the channel's event flops resolve that edge's decodes
  differently: one JTAG length or overrun event may be lost or raised spuriously, and an
  event-only request may carry no event. No access is made by it: the event flops are
  loaded on every free falling edge, so ACCESS = 1 reaches the system side only as the
  decode of the edge that launched it, over the record of that scan (specification,
  "JTAG request channel"). Found by design review; a zero-delay simulation cannot show
  the race. ``jchan/directed_event_bits`` and ``jchan/directed_event_bits_slow24`` check
  the rule that bounds it (the event bits follow every free falling edge).
- ``top_test_mode`` takes ``obs_jc_req_o`` high as "a JTAG request launched, not yet
  served" (four-phase); with the two-phase channel req is high for every other request
  only. The top-level harness (``tests/top/harness/tb_top.sv``) also reads the channel's
  internal names (``jc_req_q``, ``jc_ack_sync``, ``jc_pend_ovr_q``, ``jc_pend_len_q``,
  ``jc_ovr_raised_q``, ``jc_rst_n``) for its observation ports.
- With the two-phase channel a rogue launch (a debug-chain Update-DR launching after
  its capture showed READY=0, which the TAP never gives) can find the channel free on
  its falling edge while the record flops were still frozen on the rising edge before:
  a channel guarded by "free" alone then sends the previous record again. The
  specification promises the record only for scans that captured READY=1; the unit
  test counts these launches and checks the record of the others.
- Only the ``clk_i`` ports have minimum delays (``-min``) for hold; the TCK, SCLK and
  boundary-scan ports keep one delay each (a quarter, a fifth or a tenth of their
  period), which also stands as the minimum, so their hold checks pass by the size of
  those delays rather than by a minimum of the far flop.
- The joined read path of the auxiliary port (``aux_addr_o`` to a companion's read mux
  to ``aux_rdata_i``) has one budget in both blocks' constraints: ``aux_addr_o`` out by
  400 ps after the clock, the companion's mux 600 ps, imp-watch's read mux into its
  response flops 1000 ps. The 400 ps include the clock tree's insertion delay, which
  ``make sta`` (ideal clocks) does not see; ``make pnr`` times it with the propagated
  clock. A first split that gave ``aux_addr_o`` 200 ps failed ``make pnr`` by -92.1 ps
  at the slow corner: the INDEX flop's clock insertion delay alone was 123 ps.
- The mailbox tests of ``mbox_c2h_ready_o`` around reset (``top_mailbox`` reset_offer
  runs, ``mailbox/s6_resets``) run in zero-delay simulation: ``rst_ni`` rising at a clock
  edge, where the reset synchronizer may take one more edge, is not exercised; the
  "taken on edge 4 after the rise" check relies on the release after exactly two edges.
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
  and at narrow widths, and ``iw_dbg_regs`` at the default widths (NUM_WP 1, 2, 3,
  and 2 with EXT_BSCAN = 1) and at narrow widths with NUM_WP 3; CTRL_W is 5 in every
  task (the watchpoint wrapper compares C[4:0]).

- ``aux_valid_o``, ``aux_write_o`` and ``aux_wdata_o`` are decodes of the arbitrated
  access (specification, "Auxiliary register port"), not flops; ``aux_valid_o`` ends
  the worst pre-placement ``clk_i`` path of ``make sta`` (through the SPI commit and
  the arbiter), and of ``make pnr`` at both corners.
- ``make formal`` proves ``iw_wp_unit``, ``iw_halt_ctrl``, ``iw_dbg_regs`` and
  ``iw_bus_sample`` one unit at a time, with the neighbours' signals free (RANGE,
  CHAIN and the dependent's fire into a watchpoint; fires, ACTIONs and clears into the
  halt control; the halt state into the register file). The units connected (the
  RANGE ripple through NUM_WP watchpoints, a chain over three, a fire reaching the
  capture) are not proved; they are checked only by the bound checkers in
  simulation, and against the reference model in the 2.0 top-level tests.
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
- The gate-level worked example (``tests/gate/tb_gate_worked_example.v``) checks
  ``aux_write_o``, ``aux_addr_o`` and ``aux_wdata_o`` in the ``aux_valid_o`` cycles of
  its three AUX_DATA accesses and ``aux_addr_o`` after them; their values during the
  accesses to other registers (which the specification leaves to the arbitrated access)
  are not checked at gate level, nor is ``break_o``'s edge after the halting fire (only
  that it is 1 afterwards). Every ``aux_addr_o`` and ``aux_wdata_o`` bit is 1 in one
  checked value and 0 at reset.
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
- The imp_bscan gate-level benches (``tests/gate/tb_gate_imp_bscan_*.v``, run by
  ``make pnr-imp_bscan``) simulate the netlists in Icarus without timing: the cell
  models' path delays are 0 and Icarus does not run their timing checks, so they check
  function and reset, not timing (``make pnr-imp_bscan`` checks slack). They cover the
  default configuration only, compare ``tdo_o`` in the scans' shifted bits only, and
  compare the outputs a settling time after each TCK edge and each input change, not in
  between. The reset bench does not check the outputs before the first ``trst_ni``
  pulse, where the specification leaves them unknown ("Resets").
- Found by a probe, not by a target: with the ``trst_ni`` connection of one flop of the
  synthesized imp_bscan netlist tied inactive at a time (84 flops), the two gate-level
  benches fail for 20 (TAP Test-Logic-Reset bit, IR, mode flops, update stage, TDO and
  ``tdo_oe_o`` flops) and pass for 64: the shift stages of the boundary register, IR,
  BYPASS and IDCODE (each reloaded by its Capture state before it is shifted out) and
  the TAP controller's other state bits (no bench asserts ``trst_ni`` in each state and
  leaves with TMS low). The probe edited copies of the netlist and is not kept.
- No test builds imp_bscan with an illegal parameter value to see elaboration stop
  (``ib_unsupported_parameter``).
- The cell unit test (``bscan_cells``) drives one decode per TCK period, as a TAP
  gives them; capture with shift, or update with reset, at once is not driven.
- The OpenOCD test of imp_bscan (``bscan_openocd``) runs one fixed sequence (a
  preload, an EXTEST scan, CLAMP and HIGHZ with a one-bit scan each, EXTEST again and a
  second scan, BYPASS) with random core and pin values per seed. CLAMP and HIGHZ follow
  the pattern 0x12C5, whose bidirectional 1 enable is already off, so on that pin HIGHZ
  looks the same as CLAMP; ``watch_bscan_openocd`` runs them with every enable on.
- The OpenOCD test of imp-watch with ``imp_bscan_chain`` on its external port
  (``watch_bscan_openocd``) runs one fixed sequence (a preload, an EXTEST scan, CLAMP
  and HIGHZ with a one-bit scan each, a debug-chain write and three reads, EXTEST again
  and a second scan, BYPASS) with random core and pin values per seed, the default
  chain configuration and NUM_WP = 2. TDO is not compared bit by bit while the debug
  chain is selected (``tdo_bits_not_modelled``); the debug chain is checked by the
  captures OpenOCD prints, against imp-watch's reference model.
- In both OpenOCD tests the one-bit scans of CLAMP and HIGHZ show OpenOCD only the
  captured bit. The length of the path (one bit) is checked only by the lockstep TDO
  comparison with the model, not by a longer scan from the script. Neither script
  leaves CLAMP or HIGHZ through Test-Logic-Reset or ``trst_ni``, and neither runs
  CLAMP without a PRELOAD or EXTEST before it.
- Found by reasoning from the default configuration's pin ring, not by a target: the
  patterns of ``bscan_openocd``'s script do not give every output a level different
  from its neighbour: outputs 2 and 3 are equal in 0x0D3B and 0x12C5, and outputs 0
  and 1 in 0x01F6. The script's comment says so and its patterns are unchanged;
  ``watch_bscan_openocd`` uses patterns that alternate (0x0AEB, 0x15B5, 0x0A4A).

Not yet built
=============

- ``make coverage`` measures line and branch coverage of the files of
  ``rtl/imp_watch.f`` and reads the cover points of imp-watch's verification plan
  only (its file and plan lists, read, not run): imp_bscan's and imp_trace's RTL
  coverage is not measured, and the cover points of the boundary-scan plan are checked inside the
  imp_bscan tests (``top_bscan``, ``top_bscan_alt``, ``bscan_bsdl``), not by a target.
- ``elab-imp_bscan`` elaborates the default configuration only; the second
  configuration of ``lint-imp_bscan`` (vector parameters) is linted but not
  elaborated, as the elab rule's argument list cannot carry its quoted values.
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
- The system test ``top_trace_sys`` (imp_watch with imp_trace on the auxiliary port,
  through the pins) does not exercise the PIN and software triggers, REARM, a refused
  ARM, a W1C of STATUS, reset in operation, or the readout of a segment reopened in
  RING mode. imp_trace's own tests drive the trigger sources, the commands and reset in
  operation at its register port (``trace_trig``, ``trace_top``).
- ``top_trace_sys`` never meets a RD_DATA poll with READY = 0: its hosts' accesses are
  hundreds of clocks apart (a JTAG or SPI frame each), so the prefetch always finishes
  between two reads, even in its read during capture with the bus valid on 95% of the
  clocks (its MEASURE line ``rd_data_not_ready`` is 0 on every run). Readout
  starvation is left to tests at imp_trace's own register port.
- ``top_trace_sys`` checks the entries it reads against it_model's list of what it
  stored and against the test's own log of qualified bus slots (consecutive slots,
  the trigger between the last pre and first post entry, the halting cycle at
  PRE_VALID - 1 or - 2); delta and gap are checked against it_model only.
- The imp_trace gate-level benches (``tests/gate/tb_gate_trace_*.v``, run by
  ``make pnr-imp_trace``) simulate the netlists in Icarus without timing (cell path
  delays 0, no timing checks), so they check function and reset, not timing; the RAM
  is the project's own model of ``fakeram7_2048x39`` (``verif/models/``), written from
  the macro's Liberty pins, not a model from the macro's generator. They cover the
  default parameters only. Their expected values come from the capture bench's own
  model of "Capture step", "Trigger", "Qualifier" and "Register map", which is
  checked against the bench's schedule in a few places (trigger slots, the post
  entries' distances) but is not the C++ reference model of the verification plan.
- The imp_trace capture bench drives one fixed schedule: BREAK and PIN triggers, a
  disabled WP0 pulse, triggers in POST and in FULL (MISSED), a refused ARM, ARM from
  FULL and STOP in PRE. Not driven at gate level: RING (reopening, and a reopen
  during readout), REARM, the WP and software triggers as enabled sources, POST = 0,
  PRE + POST = L, W1C writes of STATUS, back-to-back closes, capture on every clock
  (starved reads) and a level already high at ARM. PIN changes away from clk_i's
  edges, so its synchronizer's late-resolving case is not exercised; READY's latency
  is polled, not compared with its bounds ("Readout").
- The imp_trace reset bench reads one register per clock with the clock running (the
  whole map in reset and three times after each release, with random bus cycles and
  trigger sources), and the whole map with the clock stopped in and after the
  scan-mode pulse; it checks that the first clock edge after that pulse takes a write,
  not each flop's reset separately. RAM contents are not reset by the specification
  and are not checked. The reset in operation falls three clocks after an RD_PTR
  write, where "Readout" puts the fetch at the RAM; the pins do not show that the fetch
  was in flight.

- sigrok-cli decodes the pin trace of one short top-level test (``top_sigrok``),
  not of the long random tests; its jtag decoder takes an extra bit from a scan that
  passes through Pause-DR, so that test does not pause.
- ``make sta`` and ``make pnr`` are not part of ``.ci/run`` (``make pnr`` takes
  about 15 minutes on 4 cores).
