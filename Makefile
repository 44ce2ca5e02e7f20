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
# checkers) for every legal NUM_WP; any warning fails. Then Verible's format check.
# Waiver: slang's useless-cast is off because a cast of an ADDR_W- or DATA_W-wide value
# to 32 bits is useless only at the default widths and needed at every other width.
SLANG_WARN := -Wextra -Wno-useless-cast -Werror
lint:
	@for n in 1 2 3; do \
	  echo "lint: verilator -Wall NUM_WP=$$n"; \
	  $(VERILATOR) --lint-only --quiet -Wall -f rtl/imp_watch.f -GNUM_WP=$$n --top-module imp_watch || exit 1; \
	  echo "lint: slang RTL NUM_WP=$$n"; \
	  $(SLANG) -q --std 1364-2005 $(SLANG_WARN) -f rtl/imp_watch.f -G NUM_WP=$$n --top imp_watch || exit 1; \
	  echo "lint: slang RTL and checkers NUM_WP=$$n"; \
	  $(SLANG) -q $(SLANG_WARN) -f rtl/imp_watch.f -G NUM_WP=$$n --top imp_watch $(CHK_FILES) || exit 1; \
	done
	@echo "lint: verible format check"
	@status=0; for f in $(FMT_FILES); do \
	  verible-verilog-format --flagfile .verible-format.flags --verify $$f > /dev/null 2>&1 || \
	    { echo "lint: $$f needs verible-verilog-format"; status=1; }; \
	done; exit $$status

elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/*.rpt
	@ELAB_BUILD=$(BUILD)/elab TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl || \
	  { tail -20 $(BUILD)/elab/yosys.log; exit 1; }
	@scripts/check-elab $(BUILD)/elab

clean:
	rm -rf $(BUILD)
