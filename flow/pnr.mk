# ---- pnr ---------------------------------------------------------------------------------
# Place and route in the stock OpenROAD flow in FLOW_HOME (not part of `all` or CI): the flow
# to the end in $(BUILD)/pnr/orfs, then flow/pnr_check.tcl on its final database (routing,
# router DRC, clocks, check_setup, setup and hold slack at WC and BC), and in Icarus on the
# synthesized and routed netlists the reset check from X and the worked example over the
# JTAG and SPI pins (tests/gate). Fails on any finding.
PNR_DIR     := $(BUILD)/pnr
PNR_CORES   ?= 2
PNR_WORK     = $(abspath $(PNR_DIR))/orfs
PNR_RESULTS  = $(PNR_WORK)/results/asap7/imp_watch/base
PNR_FLOW     = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
               DESIGN_CONFIG=$(CURDIR)/flow/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)
PNR_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_SUMMARY := 'recovery/removal checks: on' 'clocks: ' 'check_setup findings: 0' \
               'outputs without a timed path: 0' \
               'nets routed: ' 'unrouted nets: 0' 'router DRC violations: 0' \
               'setup WC: ' 'hold WC: ' 'setup BC: ' 'hold BC: ' 'result: PASS'

.PHONY: pnr pnr-flow pnr-check pnr-gate
pnr: pnr-check pnr-gate

# The flow's own dependencies miss the include file and flow/config.mk: a change to any
# design input starts the flow over.
pnr-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "pnr: no stock flow under FLOW_HOME ('$(FLOW_HOME)')"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@if [ -f $(PNR_RESULTS)/1_2_yosys.v ] && [ -n "$$(find rtl constraints flow/config.mk \
	    -newer $(PNR_RESULTS)/1_2_yosys.v)" ]; then $(PNR_FLOW) clean_all > /dev/null 2>&1; fi
	@echo "pnr: stock flow to the end (log in $(PNR_DIR)/flow.log)"
	@$(PNR_FLOW) > $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -30 $(PNR_DIR)/flow.log; echo "pnr: the flow failed"; exit 1; }

pnr-check: pnr-flow
	@rm -f $(PNR_DIR)/pnr_summary.rpt
	@PNR_REPORT_DIR=$(abspath $(PNR_DIR)) $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/flow/pnr_check.tcl \
	  RUN_LOG_NAME_STEM=pnr_check run > $(PNR_DIR)/check.log 2>&1; \
	  status=$$?; grep '^pnr: ' $(PNR_DIR)/check.log; \
	  [ $$status -eq 0 ] || { echo "pnr: check exited with $$status (log in $(PNR_DIR)/check.log)"; exit 1; }
	@for line in $(PNR_SUMMARY); do \
	  grep -q "^$$line" $(PNR_DIR)/pnr_summary.rpt 2>/dev/null || \
	    { echo "pnr: summary has no line '$$line'"; exit 1; }; \
	done
	@! grep -q 'slack -' $(PNR_DIR)/pnr_summary.rpt || { echo "pnr: negative slack"; exit 1; }

# The reset check from X and the worked example over the JTAG and SPI pins, each on the
# synthesized netlist and on the routed one.
PNR_GATE_BENCHES := reset worked_example
pnr-gate: pnr-flow
	@for netlist in 1_2_yosys 6_final; do \
	  test -f $(PNR_RESULTS)/$$netlist.v || { echo "pnr: no netlist $$netlist.v"; exit 1; }; \
	  for bench in $(PNR_GATE_BENCHES); do \
	    run=$(PNR_DIR)/gate_$${bench}_$$netlist; \
	    iverilog -g2005 -o $$run.vvp tests/gate/tb_gate_$$bench.v \
	      $(PNR_RESULTS)/$$netlist.v $(PNR_CELLS)/asap7sc7p5t_*_RVT_TT_*.v $(PNR_CELLS)/empty.v \
	      > $$run.build.log 2>&1 || \
	      { grep -v 'Timing checks are not supported' $$run.build.log | tail; \
	        echo "pnr: gate build of $$bench on $$netlist failed"; exit 1; }; \
	    vvp -n $$run.vvp > $$run.log 2>&1; \
	    grep '^PASS \|^FAIL' $$run.log | sed "s/^/pnr: $$netlist: /"; \
	    grep -q '^PASS ' $$run.log && ! grep -q '^FAIL' $$run.log || \
	      { echo "pnr: gate $$bench check failed on $$netlist"; exit 1; }; \
	  done; \
	done
# ---- end of pnr --------------------------------------------------------------------------
