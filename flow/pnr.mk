# ---- pnr ---------------------------------------------------------------------------------
# Place and route in the stock OpenROAD flow in FLOW_HOME (not part of `all` or CI): a
# block's flow to the end in $(BUILD)/BLOCK-FOLDER/orfs, then flow/pnr_check.tcl on its
# final database (routing, router DRC, clocks, check_setup, setup and hold slack at WC and
# BC), and in Icarus on the synthesized and routed netlists the block's gate-level benches
# (tests/gate: a reset check from X and one top-level test). Fails on any finding.
PNR_CORES   ?= 2
PNR_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_SUMMARY := 'recovery/removal checks: on' 'clocks: ' 'check_setup findings: 0' \
               'outputs without a timed path: 0' 'outputs tied to a constant: ' \
               'tied outputs not expected: 0' 'expected tied outputs not tied: 0' \
               'nets routed: ' 'unrouted nets: 0' 'router DRC violations: 0' \
               'setup WC: ' 'hold WC: ' 'setup BC: ' 'hold BC: ' 'result: PASS'

# PNR_template: target, flow config, design name, clocks with periods in ps (NAME PERIOD
# ...), gate-level benches (files), other Verilog models for the benches (macros), build
# folder, TAP check (yes for a block with imp-watch's TAP controller, else empty), the
# outputs expected to be tied to a constant (names; empty for none).
# Targets: TARGET (all), TARGET-flow, TARGET-check, TARGET-gate.
define PNR_template
$(1)_WORK    = $$(abspath $(7))/orfs
$(1)_RESULTS = $$($(1)_WORK)/results/asap7/$(3)/base
$(1)_FLOW    = TMPDIR=/tmp $$(MAKE) --no-print-directory -C $$(FLOW_HOME) \
               DESIGN_CONFIG=$$(CURDIR)/$(2) WORK_HOME=$$($(1)_WORK) NUM_CORES=$$(PNR_CORES)

.PHONY: $(1) $(1)-flow $(1)-check $(1)-gate
$(1): $(1)-check $(1)-gate

# The flow's own dependencies miss the include files and the flow config: a change to
# any design input starts the flow over.
$(1)-flow:
	@test -n "$$(FLOW_HOME)" && test -f "$$(FLOW_HOME)/Makefile" || \
	  { echo "pnr: no stock flow under FLOW_HOME ('$$(FLOW_HOME)')"; exit 1; }
	@mkdir -p $(7)
	@if [ -f $$($(1)_RESULTS)/1_2_yosys.v ] && [ -n "$$$$(find rtl constraints $(2) \
	    -newer $$($(1)_RESULTS)/1_2_yosys.v)" ]; then $$($(1)_FLOW) clean_all > /dev/null 2>&1; fi
	@echo "pnr: $(3): stock flow to the end (log in $(7)/flow.log)"
	@$$($(1)_FLOW) > $(7)/flow.log 2>&1 || \
	  { tail -30 $(7)/flow.log; echo "pnr: the flow failed"; exit 1; }

$(1)-check: $(1)-flow
	@rm -f $(7)/pnr_summary.rpt
	@PNR_REPORT_DIR=$$(abspath $(7)) PNR_CLOCKS="$(4)" PNR_TIED="$(9)" $$($(1)_FLOW) \
	  RUN_SCRIPT=$$(CURDIR)/flow/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check run \
	  > $(7)/check.log 2>&1; \
	  status=$$$$?; grep '^pnr: ' $(7)/check.log; \
	  [ $$$$status -eq 0 ] || { echo "pnr: check exited with $$$$status (log in $(7)/check.log)"; exit 1; }
	@for line in $$(PNR_SUMMARY); do \
	  grep -q "^$$$$line" $(7)/pnr_summary.rpt 2>/dev/null || \
	    { echo "pnr: summary has no line '$$$$line'"; exit 1; }; \
	done
	@! grep -q 'slack -' $(7)/pnr_summary.rpt || { echo "pnr: negative slack"; exit 1; }
	@grep -qx "$$(strip outputs tied to a constant: $$(words $(9)) $$(sort $(9)))" $(7)/pnr_summary.rpt || \
	  { echo "pnr: the tied outputs are not exactly the $$(words $(9)) expected ($$(sort $(9)))"; exit 1; }

# Each bench on the synthesized netlist and on the routed one. With a TAP, first the proof
# on each netlist that TMS high reaches Test-Logic-Reset from every state of its flops
# (flow/tap_reset_check), with the cells' functions from the flow's own Liberty files.
$(1)-gate: $(1)-flow
	@if [ "$(8)" = yes ]; then \
	  libs=$$$$($$($(1)_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	  [ -n "$$$$libs" ] || { echo "pnr: the flow lists no LIB_FILES"; exit 1; }; \
	  for netlist in 1_2_yosys 6_final; do \
	    flow/tap_reset_check $$($(1)_RESULTS)/$$$$netlist.v $(3) rtl/imp_watch_defs.vh \
	      $(7)/tap_reset $$$$libs -- $$(PNR_CELLS)/empty.v || \
	      { echo "pnr: TAP reset check failed on $$$$netlist"; exit 1; }; \
	  done; \
	fi
	@for netlist in 1_2_yosys 6_final; do \
	  test -f $$($(1)_RESULTS)/$$$$netlist.v || { echo "pnr: no netlist $$$$netlist.v"; exit 1; }; \
	  for bench in $(5); do \
	    name=$$$$(basename $$$$bench .v); run=$(7)/$$$${name}_$$$$netlist; \
	    iverilog -g2005 -o $$$$run.vvp $$$$bench $$($(1)_RESULTS)/$$$$netlist.v \
	      $$(PNR_CELLS)/asap7sc7p5t_*_RVT_TT_*.v $$(PNR_CELLS)/empty.v $(6) \
	      > $$$$run.build.log 2>&1 || \
	      { grep -v 'Timing checks are not supported' $$$$run.build.log | tail; \
	        echo "pnr: gate build of $$$$name on $$$$netlist failed"; exit 1; }; \
	    vvp -n $$$$run.vvp > $$$$run.log 2>&1; \
	    grep '^PASS \|^FAIL' $$$$run.log | sed "s/^/pnr: $$$$netlist: /"; \
	    grep -q '^PASS ' $$$$run.log && ! grep -q '^FAIL' $$$$run.log || \
	      { echo "pnr: gate bench $$$$name failed on $$$$netlist"; exit 1; }; \
	  done; \
	done
endef

# imp_watch: the reset check from X and the worked example over the JTAG and SPI pins. The
# external boundary-scan port's outputs are the only ones tied to a constant, and only at
# EXT_BSCAN = 0 (the default, unless flow/config.mk's top parameters set it to 1).
IW_BSCAN_OUTPUTS := bscan_select_o bscan_reset_o bscan_capture_dr_o bscan_shift_dr_o \
                    bscan_update_dr_o bscan_tdi_o bscan_extest_o bscan_clamp_o bscan_highz_o
IW_PNR_EXT_BSCAN := $(shell sed -n 's/^export VERILOG_TOP_PARAMS *=.*EXT_BSCAN *\([01]\).*/\1/p' flow/config.mk)
IW_PNR_TIED      := $(if $(filter 1,$(IW_PNR_EXT_BSCAN)),,$(IW_BSCAN_OUTPUTS))
$(eval $(call PNR_template,pnr,flow/config.mk,imp_watch,clk_i 2000 tck_i 20000 spi_sclk_i 40000,\
  tests/gate/tb_gate_reset.v tests/gate/tb_gate_worked_example.v,,$(BUILD)/pnr,yes,$(IW_PNR_TIED)))
# ---- end of pnr --------------------------------------------------------------------------
