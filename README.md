# imp-watch

A debug bridge in Verilog-2005. It gives a JTAG probe and a host FPGA's SPI link the
same access to a small register file and to hardware watchpoints (two by default,
one to three by parameter). A watchpoint that fires on a cycle of the control
sequencer's bus raises `break_o` (halt the sequencer) and `freeze_o` (freeze the
sample snapshot buffer) one system clock after the edge that sampled the cycle.

- JTAG: an IEEE 1149.1 subset: the sixteen-state TAP, TRST_n, BYPASS, IDCODE,
  SCAN_N and INTEST; a scan-chain select register; a 38-bit debug chain
  `{write, address[4:0], data[31:0]}`. Unassigned opcodes act as BYPASS. With the
  parameter EXT_BSCAN = 1, EXTEST, SAMPLE/PRELOAD, CLAMP and HIGHZ drive an external
  boundary-scan port for a boundary register outside the block.
- SPI: mode-0 slave, 40-bit frames `0, 0, write, address[4:0], data[31:0]`, MSB
  first; MISO returns the previous frame's response.
- Register file: debug control and status, halt cause, hit capture, a one-word
  mailbox each way with a chip-side valid/ready handshake, the watchpoint
  registers, an auxiliary register port (AUX_ADDR, AUX_DATA) for companion blocks,
  identification (version 0x02).
- Watchpoints: value/mask compare of address, data and control, or a magnitude
  address compare (>=, <, !=) with masked bits cleared; RANGE (pair with the next
  watchpoint's match of the same cycle) and CHAIN (only after the next watchpoint
  fired); a 16-bit pass counter; an action each (halt, monitor event, trigger only,
  halt whatever the monitor mode); a `trig_o` pulse per fire and an `ext_halt_i`
  input that halts with cause EXT.
- Scan test mode: `test_mode_i` replaces every reset the block makes itself with
  `rst_ni`.

The specification is [doc/spec.rst](doc/spec.rst); open problems and features not
yet built are in [doc/known-issues.rst](doc/known-issues.rst).

## Companion blocks

Each has its own top, file list, specification, checkers and tests, is usable
alone, and reaches imp-watch only through its auxiliary register port, its trigger
pins and its boundary-scan port.

- **imp_bscan**, IEEE 1149.1 boundary scan for the chip's pins
  ([doc/bscan.rst](doc/bscan.rst), BSDL of the default configuration in
  `doc/imp_bscan.bsd`): input, output, output-enable and bidirectional cells in a
  parameterized order with safe values; EXTEST, SAMPLE/PRELOAD, CLAMP, HIGHZ,
  IDCODE and BYPASS. `imp_bscan` has its own TAP (imp-watch's `iw_tap_fsm`);
  `imp_bscan_chain` is the same register without a TAP, for imp-watch's external
  port. Files: `rtl/imp_bscan.f`, `verif/imp_bscan_checkers.f`, `mk/imp_bscan.mk`,
  `flow/imp_bscan/`, `constraints/imp_bscan.sdc`.
- **imp_trace**, the bus trace buffer ([doc/trace.rst](doc/trace.rst)): qualified bus
  cycles `{A, D, C, timestamp delta, gap}` go into a one-port RAM of DEPTH entries
  (2048 by default: two ASAP7 `fakeram7_2048x39` macros in the implementation flow,
  a behavioural model in simulation) split into 1 to SEG_MAX segments; each trigger
  (imp-watch's `break_o` rise, its `trig_o` pulses, a pin or software) closes one
  segment with its pre- and post-trigger entries and capture goes on in the next. A
  host reads closed segments over a register port of the auxiliary port's shape
  while capture continues. Files: `rtl/imp_trace.f`, `verif/imp_trace_checkers.f`,
  `mk/imp_trace.mk`, `flow/imp_trace/`, `constraints/imp_trace.sdc`.

`make lint`, `make elab` and `make test` include both blocks; `make coverage` and
`make mutants` measure imp-watch's own RTL (`rtl/imp_watch.f`), as the release plan
says. System tests put imp-watch and a companion in one testbench and drive it from
the pins: `top_watch_bscan` (the boundary register on imp-watch's external port) and
`top_trace_sys` (imp_trace on the auxiliary port, `break_o` and `trig_o` into its
triggers, segments read back over JTAG and SPI).

## Layout

| path | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl/imp_watch.f` is imp-watch's file list, `rtl/imp_watch_defs.vh` its shared constants; imp_bscan (`ib_` units) has `rtl/imp_bscan.f` and `rtl/imp_bscan_defs.vh`, imp_trace (`it_` units, the RAM wrapper `it_ram_1p`) `rtl/imp_trace.f` and `rtl/imp_trace_defs.vh` |
| `doc/` | the specifications (`spec.rst`, `bscan.rst`, `trace.rst`), imp_bscan's BSDL, the known-issues list |
| `mk/`, `flow/`, `constraints/` | each companion block's make rules; the flow settings, sta and pnr templates and checks; the SDC of each block |
| `verif/` | SystemVerilog assertion checkers bound to the units (`checkers.f`, `imp_bscan_checkers.f`, `imp_trace_checkers.f`), the formal tasks (`formal/`), the mutant table (`mutants.tsv`) and the project's own model of the RAM macro (`models/`) |
| `tests/unit/`, `tests/top/` | C++ testbenches on Verilator, one folder per test with its `test.mk` |
| `tests/common/` | scheduler, drivers, the OpenOCD remote_bitbang server (`iw_bitbang.h`), the unit benches' clock and reset loop (`iw_unit_clock.h`) and the C++ reference model shared by the tests; `tests/gate/` holds the gate-level benches of `make pnr`, `make pnr-imp_bscan` and `make pnr-imp_trace`, with `gate_bscan_pins.vh` the imp_bscan benches' pins and netlist instance |
| `tests/cases/` | the named runs of each test (seeds and arguments), and the test inputs |
| `scripts/` | the run tally and the elaboration check |
| `.ci/run` | the CI entry |

## Build and test

The test command is

    make lint test elab coverage formal mutants

- `lint`: Verilator `-Wall --lint-only` and slang (`-Wextra`, Verilog-2005 for the
  RTL, then with the checkers) for NUM_WP 1, 2 and 3, each with EXT_BSCAN 0 and 1;
  Verible's format check on every RTL, checker and testbench SystemVerilog file. The
  companion blocks add the same for their tops and parameter sets (`mk/imp_bscan.mk`,
  `mk/imp_trace.mk`). Any warning fails.
- `test`: builds every test (Verilator 5.052, `--assert`, random initial state) and
  runs each line of `tests/cases/NAME.runs`; a run passes only when it exits 0 and
  prints `PASS`. Measured figures are printed as `MEASURE` lines. Ends with
  `N passed, N failed`.
- `elab`: Yosys (`read_slang`) reads and flattens the whole design for NUM_WP 1, 2
  and 3, each with EXT_BSCAN 0 and 1, imp_bscan's two tops and imp_trace at four
  parameter sets, and fails on any latch, combinational loop, undriven or multiply
  driven net, or a missing report. Each top is also synthesized (`synth -flatten`,
  the FSM pass that both synthesis flows run): elab fails if Yosys recodes any state
  register, and for imp-watch and imp_bscan a `sat` proof on the synthesized design
  shows that five TCK edges with TMS high reach Test-Logic-Reset from every state.
- `coverage`, `formal`, `mutants`: see below.

`.ci/run` installs what these use from Debian's packages (after `apt-get update`),
checks that the tools are on PATH, runs the six targets with an empty HOME in
`build/ci/` and ends with the combined `N passed, N failed`: every test run counts
once, every other target once.

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with abc
and yices, eqy, OpenOCD 0.12 (the worked example, `top_openocd`, runs over its
remote_bitbang adapter, as do imp_bscan's SAMPLE/PRELOAD, EXTEST, CLAMP and HIGHZ
sequence, `bscan_openocd`, and the same with debug-chain scans through imp-watch's
TAP, `watch_bscan_openocd`),
sigrok-cli from Debian's packages (its jtag and spi decoders read a pin trace that
`top_sigrok` dumps), GNU make, g++ and Python 3.

## The other checks

Each fails on any finding or on a report it can't read. `make coverage`, `make
formal` and `make mutants` are part of the test command; `make sta` and `make pnr`
run outside `.ci/run`.

| target | what it does |
|---|---|
| `make formal` | SymbiYosys (`abc pdr`, unbounded) proves the key control properties of every unit but the synchronizer and reset wrappers: the TAP controller and registers, both halves of the request channel, the host arbiter, the SPI shifter and port, the mailbox, and the release 2.0 rules of the watchpoint unit (match by every address mode with RANGE and CHAIN free, fire, pass counter, chain latch; default and narrow widths), the halt control (actions, `trig_o`, EXT, halt start, output relations, capture decodes; NUM_WP 1, 2 and 3), the register file (map, strobes, W1C and sticky rules, PASS, AUX_ADDR and AUX_DATA, identification; NUM_WP 1, 2 and 3, EXT_BSCAN 1, narrow widths) and the bus sample stage; each unit with its neighbours' signals free; every unit also has cover tasks (`verif/formal/`). The SPI shifter's proof assumes no SCLK edge while CS_n is high (the master's promise); its checker sees such edges in simulation |
| `make coverage` | rebuilds every test with Verilator line coverage, runs every case, merges the data and reports line and branch coverage per RTL file against 90%, and the verification plan's cover points from the run logs (`scripts/coverage`, exclusions with reasons in `verif/coverage-waivers.txt`) |
| `make mutants` | the 30 deliberate one-line faults of `verif/mutants.tsv` (drawn once with `shuf` across the units, half in control logic), each applied to its own copy of the tree and run against its named test; an unmutated copy runs every named run; fails on a build error, a time-out, a table that no longer matches the RTL, or a survivor without a new check, an eqy proof of equivalence or a waiver (at most two) |
| `make sta` | Yosys maps imp-watch (NUM_WP = 2) to the ASAP7 cells of the stock OpenROAD flow (`FLOW_HOME`); OpenSTA checks it against `constraints/imp_watch.sdc` at the slow corner, before placement (data pins only: resets are unbuffered there) |
| `make pnr` | imp-watch (NUM_WP = 2, EXT_BSCAN = 0) in the stock OpenROAD flow to detailed routing with `flow/config.mk`, then routing, router DRC and setup/hold slack at the WC and BC corners (every output must end a timed path, but for outputs driven by a tie cell, whose list must be exactly the nine external boundary-scan port outputs at EXT_BSCAN = 0), a Yosys `sat` proof on the synthesized and routed netlists, with the cells' Liberty functions, that the four TAP state flops reach Test-Logic-Reset from every state with TMS high (`flow/tap_reset_check`), and, in Icarus on both netlists, a reset-from-X check (scan test mode, with `rst_ni` pulsed with no clock edge, and function; every control output, `trig_o` and the auxiliary port included, known and at its reset value) and the worked example over the JTAG and SPI pins with AUX_ADDR/AUX_DATA accesses and two watchpoint fires checked on `aux_*` and `trig_o` (`tests/gate/`) |
| `make sta-imp_bscan` | the same for the boundary-scan block imp_bscan (default configuration) against `constraints/imp_bscan.sdc` |
| `make pnr-imp_bscan` | the stock OpenROAD flow for imp_bscan with `flow/imp_bscan/config.mk`, the same routing, DRC and slack checks (no output may be tied), the same TAP proof on its netlists, and, in Icarus on the synthesized and routed netlists, a reset-from-X check (`trst_ni` from a power-on reset ANDed with TRST_n; with TCK running and stopped) and an EXTEST sequence over the JTAG pins (IDCODE, SAMPLE/PRELOAD, EXTEST, CLAMP, HIGHZ, the safe values of a reset by TMS and of `trst_ni` alone) against a TAP model written from the specification (`tests/gate/`) |
| `make sta-imp_trace` | the same for the trace buffer imp_trace (defaults), with the RAM macros' Liberty view, against `constraints/imp_trace.sdc` |
| `make pnr-imp_trace` | the stock OpenROAD flow for imp_trace with `flow/imp_trace/config.mk` (two `fakeram7_2048x39` macros), the same routing, DRC and slack checks (no output may be tied), and, in Icarus on the synthesized and routed netlists with the project's own model of the macro, a reset check from X (function reset, a scan-mode pulse of `rst_ni` with no clock edge, a reset in operation; every register read against its reset value) and a capture and readout sequence (two segments with a qualifier, BREAK and PIN triggers, idle gaps past the timestamp's range, a run stopped before its trigger, every entry read back against the bench's model of the capture step) (`tests/gate/`) |

## Release 1.0

Release 1.0 is the block as described here with scan test mode (`test_mode_i`), the
identification register at version 0x01, tagged `v1.0`. Every check below was run on
that tree (NUM_WP = 2 for the implementation checks, 1 to 3 elsewhere).

| check | target | result for release 1.0 |
|---|---|---|
| `make lint` | no warning | pass |
| `make test` | every run passes | 138 of 138 runs |
| `make elab` | no latch, loop, undriven or multiply driven net | pass, NUM_WP 1, 2, 3 |
| `make coverage` | 90% lines and branches per RTL file; every cover point | 100.0% lines (461/461), 100.0% branch arms (228/228); 38 of 38 cover points |
| `make formal` | every proof proved, every cover reached | 37 tasks: 18 unbounded proofs, 18 cover tasks, 1 reach task |
| `make mutants` | 30 faults, at most 2 waived | 29 killed, 1 proved equivalent by eqy, 0 waived |
| `.ci/run` | under 30 minutes here | 143 passed, 0 failed in 1425 s on this 8-core machine, shared with other builds (load average 13 to 22) |
| `make sta` | no negative slack at 2000 ps | clk_i worst setup +449.9 ps (slow corner, before placement) |
| `make pnr` | every net routed, 0 router DRC, no negative setup or hold slack at WC and BC | 4718 nets routed, 0 unrouted, 0 router DRC violations; setup +811.1 ps (WC) / +1018.7 ps (BC), hold +62.3 ps (WC) / +28.6 ps (BC); the reset bench (from X, scan test mode and function) and the worked example pass on the synthesized and the routed netlists |

The known-issues list of release 1.0 is `doc/known-issues.rst` at the tag; none of its
entries is a failing test or a missed target.

## Measured figures

Figures of the tree as it stands (imp-watch with the 2.0 watchpoint features,
identification version 0x02, and both companion blocks). Each names the target that
measured it; targets are the specification's.

| figure | target | measured | by |
|---|---|---|---|
| break_o after the edge that samples a cycle that fires (every action, RANGE, CHAIN, address modes, pass counter, ext_halt_i) | 1 clock | 1 on every halt | `make test` (sysside, top_stop_on_write, top_wp2_random at NUM_WP 1, 2, 3 and top_wp2_directed: 10,000 bus cycles per random run, every clock compared with the model) |
| JTAG write landing after the Update-DR falling TCK edge | 4 clocks | worst 4 | `make test` (jchan, top tests) |
| debug-chain scans that captured READY=1 and were not performed, system clock 1 (rated) to 24 times slower than TCK, one Run-Test/Idle TCK between scans | 0 | 0 in each of 11 runs (30 writes, a read-back and a status read each; worst landing 4) | `make test` (top_jtag_ratio) |
| SPI write landing after the CS_n rise | 4 clocks | worst 4 | `make test` (spi, top tests) |
| DBGRQ to DBGACK | 4 clocks | worst 4 | `make test` (top_dbgrq) |
| `make test` | every run passes | 297 of 297 runs | `.ci/run` |
| RTL line / branch coverage of imp-watch | 90% / 90% per file | 100.0% (536/536) / 100.0% (252/252), every file at 100%; 72 of 72 cover points | `make coverage` |
| key control properties | proved | 41 tasks: 21 unbounded proofs, 19 cover tasks with every cover reached, 1 reach task | `make formal` |
| drawn one-line faults caught | 30, at most 2 waived | 29 killed, 1 proved equivalent by eqy (m18), 0 waived | `make mutants` |
| `.ci/run` wall time | under 30 minutes here; well inside 120 minutes on 2 cores | 302 passed, 0 failed in 1249 s on this 8-core machine, on a clean clone of this tree (before this line was written); the 2-core figure (`JOBS=2`, 1690 s) is of an older tree, before imp_trace landed | `.ci/run` |
| imp-watch worst setup slack, clk_i 2000 ps, slow corner, before placement | >= 0 | +125.5 ps (SPI CS_n synchronizer through the commit and the arbiter to `aux_valid_o`) | `make sta` |
| imp-watch place and route, ASAP7, NUM_WP = 2, EXT_BSCAN = 0 | all nets routed, 0 DRC, no negative slack | 6362 nets routed, 0 router DRC violations; setup +48.0 ps (WC) / +230.9 ps (BC), both on `aux_addr_o`; hold +16.9 ps (WC) / +11.4 ps (BC), with minimum port delays; exactly the 9 boundary-scan port outputs tied off; TAP reset proof and both gate-level benches pass on the synthesized and routed netlists | `make pnr` |
| imp_bscan worst setup slack, tck_i 20000 ps, slow corner, before placement | >= 0 | +124.5 ps (functional pin path, 200 ps bound) | `make sta-imp_bscan` |
| imp_bscan place and route, ASAP7, default configuration | all nets routed, 0 DRC, no negative slack | 482 nets routed, 0 router DRC violations; setup +73.7 ps (WC) / +143.1 ps (BC), hold +80.2 ps (WC) / +36.3 ps (BC); no output tied; TAP reset proof, the reset bench (from X, power-on reset and TRST_n) and the EXTEST bench pass on the synthesized and routed netlists | `make pnr-imp_bscan` |
| imp_trace READY after a pointer change with no slot stored | E+5 at the earliest (its specification, "Readout") | no entry READY before E+5, E+5 reached, in each of the 18 trace_top runs that measure it (the two arm_during_fetch runs do not) | `make test` (trace_top) |
| imp_trace slots dropped while a closed segment is read during capture | 0 | 0: each of 95 reads (24 of whole segments, 5,516 entries) holds consecutive slots | `make test` (trace_top read_during_capture, read_during_capture_ring) |
| imp_trace segments read back through imp-watch over JTAG and SPI, against both models | every entry equal | 8 runs, 57 segment reads, 1,134 entries, all equal | `make test` (top_trace_sys) |
| imp_trace worst setup slack, clk_i 2000 ps, slow corner, before placement | >= 0 | +16.6 ps (`reg_addr_i` to `reg_rdata_o`, the 600 ps read mux budget) | `make sta-imp_trace` |
| imp_trace place and route, ASAP7, defaults (two fakeram7_2048x39) | all nets routed, 0 DRC, no negative slack | 9420 nets routed, 0 router DRC violations; setup +47.9 ps (WC, `reg_addr_i` to `reg_rdata_o`) / +340.4 ps (BC), hold +87.4 ps (WC) / +15.1 ps (BC), with minimum port delays; no output tied; the reset bench and the capture bench pass on the synthesized and routed netlists | `make pnr-imp_trace` |

Verilator counts procedural statements as lines; continuous assignments carry no
line point. The coverage run excludes two places, each with its reason, in
`verif/coverage-waivers.txt`.

