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

## Layout

| path | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl/imp_watch.f` is the file list, `rtl/imp_watch_defs.vh` the shared constants |
| `verif/checkers/` | SystemVerilog assertion checkers, bound to the units; `verif/checkers.f` lists them |
| `tests/unit/`, `tests/top/` | C++ testbenches on Verilator, one folder per test with its `test.mk` |
| `tests/common/` | scheduler, drivers and the C++ reference model shared by the tests |
| `tests/cases/` | the named runs of each test (seeds and arguments), and the test inputs |
| `scripts/` | the run tally and the elaboration check |
| `.ci/run` | the CI entry |

## Build and test

The test command is

    make lint test elab

- `lint`: Verilator `-Wall --lint-only` and slang (`-Wextra`, Verilog-2005 for the
  RTL, then with the checkers) for NUM_WP 1, 2 and 3; Verible's format check on every
  RTL, checker and testbench SystemVerilog file. Any warning fails.
- `test`: builds every test (Verilator 5.052, `--assert`, random initial state) and
  runs each line of `tests/cases/NAME.runs`; a run passes only when it exits 0 and
  prints `PASS`. Measured figures are printed as `MEASURE` lines. Ends with
  `N passed, N failed`.
- `elab`: Yosys (`read_slang`) reads and flattens the whole design for NUM_WP 1, 2
  and 3 and fails on any latch, combinational loop, undriven or multiply driven net,
  or a missing report.

`.ci/run` installs what these use from Debian's packages (after `apt-get update`),
checks that the tools are on PATH, runs the three targets with an empty HOME in
`build/ci/` and ends with the combined `N passed, N failed`.

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, GNU make and g++.
