# imp-watch

A debug bridge in Verilog-2005. It gives a JTAG probe and a host FPGA's SPI link the
same access to a small register file and to hardware watchpoints (two by default,
one to three by parameter). A watchpoint that matches a cycle of the control
sequencer's bus raises `break_o` (halt the sequencer) and `freeze_o` (freeze the
sample snapshot buffer) one system clock after the edge that sampled the cycle.

- JTAG: an IEEE 1149.1 subset: the sixteen-state TAP, TRST_n, BYPASS, IDCODE,
  SCAN_N and INTEST; a scan-chain select register; a 38-bit debug chain
  `{write, address[4:0], data[31:0]}`. Unassigned opcodes act as BYPASS.
- SPI: mode-0 slave, 40-bit frames `0, 0, write, address[4:0], data[31:0]`, MSB
  first; MISO returns the previous frame's response.
- Register file: debug control and status, halt cause, hit capture, a one-word
  mailbox each way with a chip-side valid/ready handshake, the watchpoint
  registers, identification.

The specification is [doc/spec.rst](doc/spec.rst); open problems and features not
yet built are in [doc/known-issues.rst](doc/known-issues.rst).

## Companion block: imp_trace, the bus trace buffer

`imp_trace` records the sequencer's bus cycles around each halt: qualified cycles
`{A, D, C, timestamp delta, gap}` go into a one-port RAM of DEPTH entries (2048 by
default: two ASAP7 `fakeram7_2048x39` macros in the implementation flow) split into 1
to SEG_MAX segments; each trigger (imp-watch's `break_o` rise, its `trig_o` pulses, a
pin or software) closes one segment with its pre- and post-trigger entries, and
capture goes on in the next. A host reads closed segments over a register port of
the shape of imp-watch's auxiliary port while capture continues. It is usable alone.
Its specification is [doc/trace.rst](doc/trace.rst); its file list `rtl/imp_trace.f`,
its checkers `verif/imp_trace_checkers.f`, its rules `mk/imp_trace.mk`, its flow
settings `flow/imp_trace/`, its constraints `constraints/imp_trace.sdc`.

`make lint` and `make elab` include `lint-imp_trace` and `elab-imp_trace` (four
parameter sets each). Outside CI: `make sta-imp_trace` (as `make sta`, with the RAM
macros' Liberty view) and `make pnr-imp_trace` (as `make pnr`). `make test` runs its
tests against a C++ reference model written from the specification
(`tests/common/it_model.cpp`): the RAM wrapper against a one-port RAM model
(`trace_ram`), the readout unit with the table and RAM emulated around it
(`trace_readout`), the trigger sources and bus sample stage (`trace_trig`), the RAM
arbiter (`trace_ram_arb`), imp_trace with register traffic on every clock at five
parameter sets (`trace_regs*`), and imp_trace through its register port with every
closed segment read back, each corner of the specification's table and a read during
capture (`trace_top`). The runs that fail are listed in doc/known-issues.rst.

## Layout

| path | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl/imp_watch.f` is the file list, `rtl/imp_watch_defs.vh` the shared constants; the boundary-scan companion imp_bscan (`ib_` units) has `rtl/imp_bscan.f` and `rtl/imp_bscan_defs.vh`, its specification `doc/bscan.rst` and its BSDL `doc/imp_bscan.bsd` |
| `verif/checkers/` | SystemVerilog assertion checkers, bound to the units; `verif/checkers.f` lists them |
| `tests/unit/`, `tests/top/` | C++ testbenches on Verilator, one folder per test with its `test.mk` |
| `tests/common/` | scheduler, drivers, the OpenOCD remote_bitbang server (`iw_bitbang.h`), the unit benches' clock and reset loop (`iw_unit_clock.h`) and the C++ reference model shared by the tests; `tests/gate/` holds the gate-level benches of `make pnr` and `make pnr-imp_bscan`, with `gate_bscan_pins.vh` the imp_bscan benches' pins and netlist instance |
| `tests/cases/` | the named runs of each test (seeds and arguments), and the test inputs |
| `scripts/` | the run tally and the elaboration check |
| `.ci/run` | the CI entry |

## Build and test

The test command is

    make lint test elab coverage formal mutants

- `lint`: Verilator `-Wall --lint-only` and slang (`-Wextra`, Verilog-2005 for the
  RTL, then with the checkers) for NUM_WP 1, 2 and 3, each with EXT_BSCAN 0 and 1;
  Verible's format check on every RTL, checker and testbench SystemVerilog file. The
  boundary-scan block imp_bscan adds the same for its two tops (`mk/imp_bscan.mk`).
  Any warning fails.
- `test`: builds every test (Verilator 5.052, `--assert`, random initial state) and
  runs each line of `tests/cases/NAME.runs`; a run passes only when it exits 0 and
  prints `PASS`. Measured figures are printed as `MEASURE` lines. Ends with
  `N passed, N failed`.
- `elab`: Yosys (`read_slang`) reads and flattens the whole design for NUM_WP 1, 2
  and 3, each with EXT_BSCAN 0 and 1, and imp_bscan's two tops, and fails on any
  latch, combinational loop, undriven or multiply driven net, or a missing report.
- `coverage`, `formal`, `mutants`: see below.

`.ci/run` installs what these use from Debian's packages (after `apt-get update`),
checks that the tools are on PATH, runs the six targets with an empty HOME in
`build/ci/` and ends with the combined `N passed, N failed`: every test run counts
once, every other target once.

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with abc
and yices, eqy, OpenOCD 0.12 (the worked example, `top_openocd`, runs over its
remote_bitbang adapter, as do imp_bscan's EXTEST sequence, `bscan_openocd`, and
EXTEST with debug-chain scans through imp-watch's TAP, `watch_bscan_openocd`), sigrok-cli from Debian's packages (its jtag and spi decoders read a pin
trace that `top_sigrok` dumps), GNU make, g++ and Python 3.

## The other checks

Each fails on any finding or on a report it can't read. `make coverage`, `make
formal` and `make mutants` are part of the test command; `make sta` and `make pnr`
run outside `.ci/run`.

| target | what it does |
|---|---|
| `make formal` | SymbiYosys (`abc pdr`, unbounded) proves the key control properties of every unit but the synchronizer and reset wrappers: the TAP controller and registers, both halves of the request channel, the host arbiter, the SPI shifter and port, the mailbox, and the release 2.0 rules of the watchpoint unit (match by every address mode with RANGE and CHAIN free, fire, pass counter, chain latch; default and narrow widths), the halt control (actions, `trig_o`, EXT, halt start, output relations, capture decodes; NUM_WP 1, 2 and 3), the register file (map, strobes, W1C and sticky rules, PASS, AUX_ADDR and AUX_DATA, identification; NUM_WP 1, 2 and 3, EXT_BSCAN 1, narrow widths) and the bus sample stage; each unit with its neighbours' signals free; every unit also has cover tasks (`verif/formal/`). The SPI shifter's proof assumes no SCLK edge while CS_n is high (the master's promise); its checker sees such edges in simulation |
| `make coverage` | rebuilds every test with Verilator line coverage, runs every case, merges the data and reports line and branch coverage per RTL file against 90%, and the verification plan's cover points from the run logs (`scripts/coverage`, exclusions with reasons in `verif/coverage-waivers.txt`) |
| `make mutants` | the 30 deliberate one-line faults of `verif/mutants.tsv` (drawn once with `shuf` across the units, half in control logic), each applied to its own copy of the tree and run against its named test; an unmutated copy runs every named run; fails on a build error, a time-out, a table that no longer matches the RTL, or a survivor without a new check, an eqy proof of equivalence or a waiver (at most two) |
| `make sta` | Yosys maps the design to the ASAP7 cells of the stock OpenROAD flow (`FLOW_HOME`); OpenSTA checks it against `constraints/imp_watch.sdc` at the slow corner, before placement (data pins only: resets are unbuffered there) |
| `make pnr` | the stock OpenROAD flow to detailed routing with `flow/config.mk`, then routing, router DRC and setup/hold slack at the WC and BC corners, and, in Icarus on the synthesized and routed netlists, a reset-from-X check (scan test mode, with `rst_ni` pulsed with no clock edge, and function) and the worked example over the JTAG and SPI pins (`tests/gate/`) |
| `make sta-imp_bscan` | the same for the boundary-scan block imp_bscan (default configuration) against `constraints/imp_bscan.sdc` |
| `make pnr-imp_bscan` | the stock OpenROAD flow for imp_bscan with `flow/imp_bscan/config.mk`, the same routing, DRC and slack checks, and, in Icarus on the synthesized and routed netlists, a reset-from-X check (`trst_ni` from a power-on reset ANDed with TRST_n; with TCK running and stopped) and an EXTEST sequence over the JTAG pins (IDCODE, SAMPLE/PRELOAD, EXTEST, CLAMP, HIGHZ, the safe values of a reset by TMS and of `trst_ni` alone) against a TAP model written from the specification (`tests/gate/`) |

## Release 1.0

Release 1.0 is the block as described here with scan test mode (`test_mode_i`), the
identification register at version 0x01, tagged `v1.0`. Every check below was run on
that tree (NUM_WP = 2 for the implementation checks, 1 to 3 elsewhere).

| check | target | result for release 1.0 |
|---|---|---|
| `make lint` | no warning | pass |
| `make test` | every run passes | 260 of 260 runs |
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

Each figure names the target that measured it; targets are the specification's.

| figure | target | measured | by |
|---|---|---|---|
| break_o after the edge that samples a matching cycle | 1 clock | 1 on every halt | `make test` (sysside, top_stop_on_write: 10,000 bus cycles per run) |
| JTAG write landing after the Update-DR falling TCK edge | 4 clocks | worst 4 | `make test` (jchan, top tests) |
| SPI write landing after the CS_n rise | 4 clocks | worst 4 | `make test` (spi, top tests) |
| DBGRQ to DBGACK | 4 clocks | worst 4 | `make test` (top_dbgrq) |
| worst setup slack, clk_i 2000 ps, slow corner, before placement | >= 0 | +382.0 ps | `make sta` |
| RTL line / branch coverage | 90% / 90% | 100.0% (461/461) / 100.0% (228/228); 38 of 38 cover points | `make coverage` |
| key control properties | proved | 12 units proved unbounded (18 prove tasks), every cover reached (18 cover tasks, 1 reach task) | `make formal` |
| imp_bscan worst setup slack, tck_i 20000 ps, slow corner, before placement | >= 0 | +123.9 ps (functional pin path, 200 ps bound) | `make sta-imp_bscan` |
| imp_bscan place and route, ASAP7, default configuration | all nets routed, 0 DRC, no negative slack | 502 nets routed, 0 router DRC violations; setup +75.0 ps (WC) / +143.4 ps (BC), hold +79.2 ps (WC) / +36.3 ps (BC); the reset bench (from X, power-on reset and TRST_n) and the EXTEST bench pass on the synthesized and routed netlists | `make pnr-imp_bscan` |
| drawn one-line faults caught | 30, at most 2 waived | 29 killed, 1 proved equivalent, 0 waived | `make mutants` |
| imp_trace READY after a pointer change with no slot stored | E+5 at the earliest (specification, "Readout") | no entry READY before E+5, E+5 reached, in every trace_top run | `make test` (trace_top) |
| imp_trace slots dropped while a closed segment is read during capture | 0 | 0: each of 95 reads (24 of whole segments, 5,516 entries) holds consecutive slots | `make test` (trace_top read_during_capture, read_during_capture_ring) |
| imp_trace worst setup slack, clk_i 2000 ps, slow corner, before placement | >= 0 | +250.0 ps | `make sta-imp_trace` |
| imp_trace place and route, ASAP7, defaults (two fakeram7_2048x39) | all nets routed, 0 DRC, no negative slack | 7060 nets routed, 0 router DRC violations; setup +254.9 ps (WC) / +667.4 ps (BC), hold +80.2 ps (WC) / +18.6 ps (BC); no gate-level bench yet, so `pnr-imp_trace-gate` fails | `make pnr-imp_trace` (its check step, `pnr-imp_trace-check`) |
| place and route, ASAP7, NUM_WP=2 | all nets routed, 0 DRC, no negative slack | 4718 nets routed, 0 router DRC violations; setup +811.1 ps (WC) / +1018.7 ps (BC), hold +62.3 ps (WC) / +28.6 ps (BC); both gate-level benches pass on the synthesized and routed netlists | `make pnr` |

Verilator counts procedural statements as lines; continuous assignments carry no
line point. The coverage run excludes two places, each with its reason, in
`verif/coverage-waivers.txt`.

