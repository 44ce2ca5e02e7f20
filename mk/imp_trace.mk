# imp_trace, the bus trace buffer: its lint and elab rules as prerequisites of `lint` and
# `elab`, and its own targets sta-imp_trace and pnr-imp_trace.
IT_RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_trace.f)
IT_CHK_FILES := $(shell sed -n 's/^\(verif\/.*\.sv\)$$/\1/p' verif/imp_trace_checkers.f)
IT_FMT_FILES := $(filter rtl/it_% rtl/imp_trace%,$(IT_RTL_FILES)) $(IT_CHK_FILES) \
                verif/models/fakeram7_2048x39.v

# Configurations, LABEL:NAME=VALUE,...: the defaults, one segment, sixteen segments with
# the widest timestamp, and the smallest RAM with the narrowest timestamp.
IT_CONFIGS := default: seg1:SEG_MAX=1 seg16:SEG_MAX=16,DEPTH=4096,TS_W=16 \
              small:DEPTH=16,SEG_MAX=8,TS_W=1

# Verilator -Wall and slang (Verilog-2005 for the RTL, SystemVerilog with the bound
# checkers) in each configuration, any warning failing; then Verible's format check.
# slang runs with all of -Wextra: imp-watch's useless-cast waiver has no use here.
IT_SLANG_WARN := -Wextra -Werror
.PHONY: lint-imp_trace
lint: lint-imp_trace
lint-imp_trace:
	@for config in $(IT_CONFIGS); do \
	  params=$${config#*:}; vparams=; sparams=; \
	  for param in $${params//,/ }; do vparams="$$vparams -G$$param"; sparams="$$sparams -G $$param"; done; \
	  echo "lint: imp_trace verilator -Wall $${params:-default}"; \
	  $(VERILATOR) --lint-only --quiet -Wall -f rtl/imp_trace.f $$vparams --top-module imp_trace || exit 1; \
	  echo "lint: imp_trace slang RTL $${params:-default}"; \
	  $(SLANG) -q --std 1364-2005 $(IT_SLANG_WARN) -f rtl/imp_trace.f $$sparams --top imp_trace || exit 1; \
	  echo "lint: imp_trace slang RTL and checkers $${params:-default}"; \
	  $(SLANG) -q $(IT_SLANG_WARN) -f rtl/imp_trace.f $$sparams --top imp_trace $(IT_CHK_FILES) || exit 1; \
	done
	@echo "lint: imp_trace verible format check"
	@status=0; for f in $(IT_FMT_FILES); do \
	  verible-verilog-format --flagfile .verible-format.flags --verify $$f > /dev/null 2>&1 || \
	    { echo "lint: $$f needs verible-verilog-format"; status=1; }; \
	done; exit $$status

# Yosys read_slang, flatten, and fail on a latch, a combinational loop, an undriven or a
# multiply driven net, or a state machine that synthesis recodes, in each configuration
# (scripts/elab.tcl, scripts/check-elab).
elab: elab-imp_trace
$(eval $(call ELAB_template,elab-imp_trace,imp_trace,rtl/imp_trace.f,$(IT_CONFIGS)))

# Pre-placement timing at the slow corner with the RAM macros' own timing: the flow's
# file list sets IT_RAM_FAKERAM7, the only place outside the implementation flow that does.
IT_STA_MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib
$(eval $(call STA_template,sta-imp_trace,imp_trace,flow/imp_trace/imp_trace_asap7.f,,constraints/imp_trace.sdc,clk_i,$(BUILD)/sta-imp_trace,$(IT_STA_MACRO_LIBS)))

# Place and route. Gate-level benches in Icarus on the synthesized and routed netlists,
# with the project's own model of the RAM macro: the reset check from X (function reset,
# scan-mode pulse, reset in operation) and the top-level capture and readout test. A
# bench of the list that is missing fails pnr-imp_trace-gate before any bench is built.
IT_GATE_BENCHES := tests/gate/tb_gate_trace_reset.v tests/gate/tb_gate_trace_capture.v
IT_GATE_MODELS  := verif/models/fakeram7_2048x39.v
# No TAP, and no output tied to a constant.
$(eval $(call PNR_template,pnr-imp_trace,flow/imp_trace/config.mk,imp_trace,clk_i 2000,$(IT_GATE_BENCHES),$(IT_GATE_MODELS),$(BUILD)/pnr-imp_trace,,))

.PHONY: pnr-imp_trace-benches
pnr-imp_trace-gate: pnr-imp_trace-benches
pnr-imp_trace-benches:
	@for file in $(IT_GATE_BENCHES) $(IT_GATE_MODELS); do \
	  test -f $$file || { echo "pnr: imp_trace: no file $$file"; exit 1; }; \
	done
