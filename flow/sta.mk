# ---- sta ---------------------------------------------------------------------------------
# Pre-placement static timing at the ASAP7 slow corner (not part of `all` or CI): Yosys
# (read_slang) maps a block to the RVT cells of the stock OpenROAD flow's ASAP7 platform in
# FLOW_HOME (flow/synth.tcl); OpenSTA checks the netlist against the block's SDC
# (flow/sta.tcl). Fails on a negative slack, a check_setup finding (an unconstrained
# endpoint among them), an uncovered crossing, a crossing bound that times no path, or a
# missing summary line. Yosys and its one abc process use one core.
STA           ?= sta
ASAP7_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
STA_LIBS      := asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Summary lines that every run must print; per clock, its own paths and, with more than
# one clock, the crossing bounds into it.
sta_summary = 'check_setup findings: 0' 'unconstrained endpoints: 0' \
  $(foreach clk,$(1),'worst setup slack $(clk): ' \
    $(if $(word 2,$(1)),'worst crossing bound into $(clk): ')) \
  'crossing bounds: ' 'worst hold slack ' 'uncovered crossings: 0' 'worst path: ' 'result: PASS'

# STA_template: target, top module, file list, parameters (NAME=VALUE,...), SDC, clocks,
# build folder, extra Liberty files (macros, read as they are).
define STA_template
.PHONY: $(1)
$(1):
	@test -n "$(FLOW_HOME)" && test -d "$(ASAP7_LIB_DIR)" || \
	  { echo "sta: no ASAP7 platform under FLOW_HOME ('$(FLOW_HOME)')"; exit 1; }
	@mkdir -p $(7)/lib
	@rm -f $(7)/lib/*.lib $(7)/*.rpt $(7)/*.log $(7)/$(2).v
	@for lib in $(STA_LIBS); do \
	  case $$$$lib in \
	    *.gz) zcat $(ASAP7_LIB_DIR)/$$$$lib > $(7)/lib/$$$${lib%.gz} ;; \
	    *) cp $(ASAP7_LIB_DIR)/$$$$lib $(7)/lib/ ;; \
	  esac || { echo "sta: cannot read $$$$lib"; exit 1; }; \
	done
	@for lib in $(8); do cp $$$$lib $(7)/lib/ || { echo "sta: cannot read $$$$lib"; exit 1; }; done
	@echo "sta: $(2): synthesis to ASAP7 (log in $(7)/synth.log)"
	@STA_BUILD=$(7) STA_TOP=$(2) STA_FILELIST=$(3) STA_PARAMS="$(4)" TMPDIR=/tmp \
	  $(YOSYS) -q -l $(7)/synth.log -c flow/synth.tcl || { tail -20 $(7)/synth.log; exit 1; }
	@STA_BUILD=$(7) STA_TOP=$(2) STA_SDC=$(5) STA_CLOCKS="$(6)" \
	  $(STA) -no_init -no_splash -exit flow/sta.tcl > $(7)/sta.log 2>&1; \
	  status=$$$$?; grep '^sta: ' $(7)/sta.log; \
	  [ $$$$status -eq 0 ] || { echo "sta: OpenSTA exited with $$$$status (log in $(7)/sta.log)"; exit 1; }
	@for line in $(call sta_summary,$(6)); do \
	  grep -q "^$$$$line" $(7)/sta_summary.rpt 2>/dev/null || \
	    { echo "sta: summary has no line '$$$$line'"; exit 1; }; \
	done
	@! grep -q 'slack -' $(7)/sta_summary.rpt || { echo "sta: negative slack"; exit 1; }
	@echo "sta: worst paths in $(7)/worst_paths.rpt"
endef

$(eval $(call STA_template,sta,imp_watch,rtl/imp_watch.f,NUM_WP=2,constraints/imp_watch.sdc,clk_i tck_i spi_sclk_i,$(BUILD)/sta,))
# ---- end of sta ----------------------------------------------------------------------------
