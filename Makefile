# imp-watch build: lint, test and elab (the CI set), each failing on any finding.
SHELL     := /bin/bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_watch.f)
CHK_FILES := $(shell sed -n 's/^\(verif\/.*\.sv\)$$/\1/p' verif/checkers.f)
FMT_FILES := $(RTL_FILES) $(CHK_FILES) $(wildcard tests/*/*/*.sv)

# Testbench build: random initial state, assertions on, no host-specific tuning.
TB_VFLAGS := --cc --exe --build --assert --no-timing -Wno-fatal --x-assign unique \
             --x-initial unique -Irtl -Wno-lint -Wno-style -Wno-UNOPTFLAT --Mdir
TB_CFLAGS := -O1 -std=c++17 -I$(CURDIR)/tests/common

.PHONY: all lint test elab clean
all: lint test elab

# Each test folder's test.mk appends its name to TESTS and sets NAME_TOP, NAME_VSRC,
# NAME_CSRC and optionally NAME_VFLAGS; its runs are the lines of tests/cases/NAME.runs.
TESTS :=
include $(sort $(wildcard tests/*/*/test.mk))

define TEST_template
$(BUILD)/tests/$(1)/Vtb: $$($(1)_VSRC) $$($(1)_CSRC) $$(wildcard tests/common/*) rtl/imp_watch_defs.vh
	@mkdir -p $(BUILD)/tests/$(1)
	$(VERILATOR) $(TB_VFLAGS) $(BUILD)/tests/$(1) -o Vtb --top-module $$($(1)_TOP) \
	  $$($(1)_VFLAGS) -CFLAGS "$(TB_CFLAGS)" $$($(1)_VSRC) $$(abspath $$($(1)_CSRC)) \
	  > $(BUILD)/tests/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/tests/$(1)/build.log; exit 1; }
endef
$(foreach t,$(TESTS),$(eval $(call TEST_template,$(t))))

TEST_BINS := $(foreach t,$(TESTS),$(BUILD)/tests/$(t)/Vtb)

# A test that fails to build still counts as failed: run-cases reports it.
test:
	@$(MAKE) -k -j$(JOBS) $(TEST_BINS) || true
	@scripts/run-cases $(BUILD) $(TESTS)

# Verilator -Wall and slang (Verilog-2005 for the RTL, SystemVerilog with the bound
# checkers) for every legal NUM_WP, without and with the external boundary-scan port;
# any warning fails. Then Verible's format check.
# Waiver: slang's useless-cast is off because a cast of an ADDR_W- or DATA_W-wide value
# to 32 bits is useless only at the default widths and needed at every other width.
SLANG_WARN := -Wextra -Wno-useless-cast -Werror
lint:
	@for e in 0 1; do for n in 1 2 3; do \
	  echo "lint: verilator -Wall NUM_WP=$$n EXT_BSCAN=$$e"; \
	  $(VERILATOR) --lint-only --quiet -Wall -f rtl/imp_watch.f -GNUM_WP=$$n -GEXT_BSCAN=$$e \
	    --top-module imp_watch || exit 1; \
	  echo "lint: slang RTL NUM_WP=$$n EXT_BSCAN=$$e"; \
	  $(SLANG) -q --std 1364-2005 $(SLANG_WARN) -f rtl/imp_watch.f -G NUM_WP=$$n -G EXT_BSCAN=$$e \
	    --top imp_watch || exit 1; \
	  echo "lint: slang RTL and checkers NUM_WP=$$n EXT_BSCAN=$$e"; \
	  $(SLANG) -q $(SLANG_WARN) -f rtl/imp_watch.f -G NUM_WP=$$n -G EXT_BSCAN=$$e --top imp_watch \
	    $(CHK_FILES) || exit 1; \
	done; done
	@echo "lint: verible format check"
	@status=0; for f in $(FMT_FILES); do \
	  verible-verilog-format --flagfile .verible-format.flags --verify $$f > /dev/null 2>&1 || \
	    { echo "lint: $$f needs verible-verilog-format"; status=1; }; \
	done; exit $$status

# ELAB_template: target, top module, file list, configurations (LABEL:NAME=VALUE,... each).
define ELAB_template
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD)/$(1)
	@rm -f $(BUILD)/$(1)/*.rpt
	@ELAB_BUILD=$(BUILD)/$(1) ELAB_TOP=$(2) ELAB_FILELIST=$(3) ELAB_CONFIGS="$(4)" TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD)/$(1)/yosys.log -c scripts/elab.tcl || \
	  { tail -20 $(BUILD)/$(1)/yosys.log; exit 1; }
	@scripts/check-elab $(BUILD)/$(1) $(2) $(4)
endef
# A comma inside a template argument, where a bare one would split the arguments.
comma := ,
$(eval $(call ELAB_template,elab,imp_watch,rtl/imp_watch.f,wp1:NUM_WP=1 wp2:NUM_WP=2 wp3:NUM_WP=3 \
  wp1_ext:NUM_WP=1$(comma)EXT_BSCAN=1 wp2_ext:NUM_WP=2$(comma)EXT_BSCAN=1 \
  wp3_ext:NUM_WP=3$(comma)EXT_BSCAN=1))

# ---- coverage ---------------------------------------------------------------------
# Every test in TESTS built again with line and branch coverage in $(BUILD)/cov/NAME,
# every run of tests/cases/NAME.runs writing its own data file, merged and reported
# per RTL file against 90% of lines and of branches, with the verification plan's
# cover points read from the run logs (scripts/coverage). The testbenches write no
# coverage data themselves, so each coverage build binds into the test's top a module
# whose final block writes the file named by +verilator+coverage+file+.
COV_VFLAGS := --coverage-line

define COV_template
$(BUILD)/cov/$(1)/Vtb: $$($(1)_VSRC) $$($(1)_CSRC) $$(wildcard tests/common/*) rtl/imp_watch_defs.vh \
  $$(wildcard $$(sort $$(dir $$($(1)_VSRC) $$($(1)_CSRC)))*.h)
	@mkdir -p $(BUILD)/cov/$(1)
	@scripts/coverage bind $$($(1)_TOP) > $(BUILD)/cov/$(1)/iw_cov_dump.sv
	$(VERILATOR) $(TB_VFLAGS) $(BUILD)/cov/$(1) -o Vtb --top-module $$($(1)_TOP) $(COV_VFLAGS) \
	  $$($(1)_VFLAGS) -CFLAGS "$(TB_CFLAGS)" $$($(1)_VSRC) $(BUILD)/cov/$(1)/iw_cov_dump.sv \
	  $$(abspath $$($(1)_CSRC)) > $(BUILD)/cov/$(1)/build.log 2>&1 || \
	  { tail -40 $(BUILD)/cov/$(1)/build.log; exit 1; }
endef
$(foreach t,$(TESTS),$(eval $(call COV_template,$(t))))

# A test that fails to build still counts: scripts/coverage fails its runs.
.PHONY: coverage
coverage:
	@$(MAKE) -k -j$(JOBS) $(foreach t,$(TESTS),$(BUILD)/cov/$(t)/Vtb) || true
	@scripts/coverage run -j $(JOBS) $(BUILD)/cov $(TESTS)
# ---- end of coverage ---------------------------------------------------------------

clean:
	rm -rf $(BUILD)

# Pre-placement static timing at the ASAP7 slow corner (not part of `all` or CI); the
# rules are in flow/sta.mk, one target per block.
include flow/sta.mk

# ---- formal --------------------------------------------------------------------------
# SymbiYosys proofs of the units' key control properties: verif/formal/iw_UNIT.sby holds
# a prove task (unbounded) and a cover task per unit (iw_dbg_regs and iw_halt_ctrl one
# of each per NUM_WP 1, 2 and 3, iw_wp_unit and iw_bus_sample per set of widths,
# iw_jchan_tck one of each with ack free and with the TAP and system half modelled),
# iw_tap_regs also a reach task.
# verif/formal/run-formal fails unless every proof is PROVED and every cover or reach
# target is reached; work folders and logs are in $(BUILD)/formal.
FORMAL_UNITS := tap_fsm tap_regs jchan_tck jchan_sys host_arb halt_ctrl spi_port spi_shift \
                dbg_regs wp_unit mailbox bus_sample

.PHONY: formal
formal:
	@verif/formal/run-formal $(BUILD)/formal $(JOBS) $(FORMAL_UNITS)
# ---- end of formal -------------------------------------------------------------------

# ---- mutants -------------------------------------------------------------------------
# The deliberate test faults of verif/mutants.tsv (not part of `all` or CI): each row is
# applied to its own copy of the repository in $(BUILD)/mutants/ID, its test built there
# and its run run; an unmutated copy runs every named run too. scripts/mutants fails on
# an INVALID row (build error, time-out, crash, a table that no longer matches the RTL)
# and on a survivor without a new check, an eqy proof of equivalence or a waiver (at
# most two). Rows run in parallel: JOBS when given, else 4.
MUTANTS_JOBS := $(if $(filter command line environment,$(origin JOBS)),$(JOBS),4)

.PHONY: mutants
mutants:
	@scripts/mutants run $(BUILD) $(MUTANTS_JOBS)
# ---- end of mutants ------------------------------------------------------------------

# Place and route (outside CI): the stock OpenROAD flow and its checks.
include flow/pnr.mk

# Companion blocks: each mk/BLOCK.mk adds its block's lint and elab rules as
# prerequisites of lint and elab, and its own sta and pnr targets. Included last, so
# that the elab, sta and pnr templates above are defined when a block calls them.
include $(sort $(wildcard mk/*.mk))
