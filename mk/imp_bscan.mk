# imp_bscan, the boundary-scan companion block: its lint and elab as prerequisites of
# lint and elab, and its sta and pnr targets (not part of `all` or CI).

IB_RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/imp_bscan.f)
IB_CHK_FILES := $(shell cat verif/imp_bscan_checkers.f)
IB_FMT_FILES := $(filter-out rtl/iw_%,$(IB_RTL_FILES)) $(IB_CHK_FILES)

# Lint configurations: the default one, and a second with other counts, two enable cells
# shared unevenly (OUT_EN_MAP) and another chain order and safe values, as NAME=VALUE.
IB_LINT_DEFAULT :=
IB_LINT_ALT     := NUM_IN=3 NUM_OUT=5 NUM_OUT_EN=2 NUM_BIDIR=1 OUT_EN_MAP=40'h0100010001 \
                   CHAIN_ORDER=96'h0309080205040b06000a0701 SAFE_VALUE=12'h5a3

.PHONY: lint-imp_bscan
lint: lint-imp_bscan

# Verilator -Wall and slang (Verilog-2005 for the RTL, SystemVerilog with the bound
# checkers) for both tops in both configurations; any warning fails. Then Verible's
# format check of the block's own files (iw_tap_fsm is checked with imp-watch).
lint-imp_bscan:
	@for top in imp_bscan imp_bscan_chain; do \
	  for config in default alt; do \
	    case $$config in \
	      default) params="$(IB_LINT_DEFAULT)" ;; \
	      alt) params="$(IB_LINT_ALT)" ;; \
	    esac; \
	    vl_args=""; sl_args=""; \
	    for param in $$params; do vl_args="$$vl_args -G$$param"; sl_args="$$sl_args -G $$param"; done; \
	    echo "lint: verilator -Wall $$top $$config"; \
	    $(VERILATOR) --lint-only --quiet -Wall -f rtl/imp_bscan.f $$vl_args --top-module $$top || exit 1; \
	    echo "lint: slang RTL $$top $$config"; \
	    $(SLANG) -q --std 1364-2005 -Wextra -Werror -f rtl/imp_bscan.f $$sl_args --top $$top || exit 1; \
	    echo "lint: slang RTL and checkers $$top $$config"; \
	    $(SLANG) -q -Wextra -Werror -f rtl/imp_bscan.f $$sl_args --top $$top $(IB_CHK_FILES) || exit 1; \
	  done; \
	done
	@echo "lint: verible format check imp_bscan"
	@status=0; for f in $(IB_FMT_FILES); do \
	  verible-verilog-format --flagfile .verible-format.flags --verify $$f > /dev/null 2>&1 || \
	    { echo "lint: $$f needs verible-verilog-format"; status=1; }; \
	done; exit $$status

# Yosys read_slang, flatten, check: no latch, loop, undriven or multiply driven net, for
# both tops in the default configuration; then synthesis recodes no state machine, and
# imp_bscan's TAP reaches Test-Logic-Reset with TMS high from every state (scripts/elab.tcl,
# scripts/check-elab). The second lint configuration is not
# elaborated here: its vector values need a quote that the elab rule's argument list
# cannot carry.
elab: elab-imp_bscan elab-imp_bscan_chain
$(eval $(call ELAB_template,elab-imp_bscan,imp_bscan,rtl/imp_bscan.f,default:))
$(eval $(call ELAB_template,elab-imp_bscan_chain,imp_bscan_chain,rtl/imp_bscan.f,default:))

# Pre-placement timing at the slow corner against constraints/imp_bscan.sdc, default
# configuration, TCK only.
$(eval $(call STA_template,sta-imp_bscan,imp_bscan,rtl/imp_bscan.f,,constraints/imp_bscan.sdc,tck_i,$(BUILD)/sta-imp_bscan,))

# Place and route in the stock flow (flow/imp_bscan/config.mk) and its checks (no output
# tied to a constant); on the synthesized and routed netlists the TAP reset proof, and in
# Icarus the reset check from X (power-on reset ANDed with TRST_n) and the top-level EXTEST
# sequence over the JTAG pins.
IB_GATE_BENCHES := tests/gate/tb_gate_imp_bscan_reset.v tests/gate/tb_gate_imp_bscan_extest.v
$(eval $(call PNR_template,pnr-imp_bscan,flow/imp_bscan/config.mk,imp_bscan,tck_i 20000,\
  $(IB_GATE_BENCHES),,$(BUILD)/pnr-imp_bscan,yes,))
