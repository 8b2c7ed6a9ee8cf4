# ============================================================================
# pnr.mk : layout runs and gate-level checks
# ============================================================================

# ----------------------------------------------------------------------------
# Layout, IHP SG13G2 (outside CI)
# ----------------------------------------------------------------------------
# A run is named <top>_<ports> as in make synth. Each one runs the OpenROAD
# flow to the final report in its own build folder, then times the routed
# design at both corners. Units past 40,000 cells at 16 ports are laid out at
# 4 ports, the smallest size that elaborates, and a unit that stays too
# large there is listed as runs of its submodules instead. The runs are
# listed longest first, because make starts them in that order.
PNR_RUNS ?= atq_ing_4 atq_plane_4 atq_dc_4 atq_twin_4 atq_rsv_4 atq_rsq_4 atq_csr_4 \
            atq_rasm_4 atq_pmon_4 atq_egs_16 atq_flush_16
PNR_BUILD := $(abspath $(BUILD))/pnr

# Threads and runs side by side
# A run takes two threads, or more when there are fewer runs than thread
# pairs, and no more runs start at once than the memory holds at PNR_RUN_GB
# each. Detailed routing of 47,000 cells peaked at 2.6 GB on two threads.
PNR_THREADS := $(shell nproc)
PNR_RUN_GB  ?= 5
ifeq ($(origin PNR_CORES),undefined)
PNR_CORES   := $(shell awk -v threads=$(PNR_THREADS) -v runs=$(words $(PNR_RUNS)) \
                 'BEGIN { cores = int(threads / runs); print (cores < 2 ? 2 : cores) }')
endif
ifeq ($(origin PNR_JOBS),undefined)
PNR_JOBS    := $(shell awk -v threads=$(PNR_THREADS) -v cores=$(PNR_CORES) -v runs=$(words $(PNR_RUNS)) \
                 -v run_gb=$(PNR_RUN_GB) '$$1 == "MemTotal:" { jobs = int(threads / cores); \
                 memory = int($$2 / 1048576 / run_gb); if (memory < jobs) jobs = memory; \
                 if (runs < jobs) jobs = runs; print (jobs < 1 ? 1 : jobs) }' /proc/meminfo)
endif

.PHONY: pnr pnr-report pnr-signoff

pnr:
	@mkdir -p $(PNR_BUILD)
	@rm -f $(addprefix $(PNR_BUILD)/,$(addsuffix /done,$(PNR_RUNS)))
	@echo "pnr: $(PNR_RUNS), $(PNR_JOBS) at a time on $(PNR_CORES) threads each"
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) PNR_CORES=$(PNR_CORES) \
	  $(addprefix $(PNR_BUILD)/,$(addsuffix /done,$(PNR_RUNS))) || status=1; \
	syn/pnr_report.sh $(PNR_BUILD) $(PNR_RUNS) || status=1; \
	exit $$status

pnr-report:
	@syn/pnr_report.sh $(PNR_BUILD) $(PNR_RUNS)

# The sign-off step alone, on the routed designs of earlier runs and against
# the SDC of this checkout, for a layout whose SDC rows have changed since.
pnr-signoff:
	@status=0; for run in $(PNR_RUNS); do \
	  if [ ! -s $(PNR_BUILD)/$$run/results/ihp-sg13g2/$$run/base/6_final.odb ]; then \
	    echo "pnr-signoff: $$run has no routed design"; status=1; continue; \
	  fi; \
	  ( cd $(PNR_BUILD)/$$run && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	      DESIGN_CONFIG=$(abspath syn/config.mk) ATQ_RUN=$$run ATQ_TOP=$${run%_*} ATQ_PORTS=$${run##*_} \
	      NUM_CORES=$(PNR_CORES) run RUN_SCRIPT=$(abspath syn/signoff.tcl) \
	      RUN_LOG_NAME_STEM=atq_signoff > signoff.log 2>&1 ) \
	  || { echo "pnr-signoff: $$run failed, $(PNR_BUILD)/$$run/signoff.log"; status=1; }; \
	done; \
	syn/pnr_report.sh $(PNR_BUILD) $(PNR_RUNS) || status=1; \
	exit $$status

# The flow stops at its first error even under make -k, because the timing
# script would otherwise start the failed step again.
$(PNR_BUILD)/%/done: syn/config.mk syn/atq.sdc syn/pdn.tcl syn/signoff.tcl syn/macro_hold.tcl \
  syn/hold_margin_set.tcl syn/hold_margin_clear.tcl syn/fastroute.tcl
	@rm -rf $(PNR_BUILD)/$* && mkdir -p $(PNR_BUILD)/$*
	@echo "pnr: $* started"
	@cd $(PNR_BUILD)/$* && /usr/bin/time -f '%e s %M KB %U %S' -o time.txt \
	  $(MAKE) --no-print-directory --no-keep-going -j1 -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) \
	    ATQ_RUN=$* ATQ_TOP=$(patsubst %_$(lastword $(subst _, ,$*)),%,$*) \
	    ATQ_PORTS=$(lastword $(subst _, ,$*)) NUM_CORES=$(PNR_CORES) \
	    finish run RUN_SCRIPT=$(abspath syn/signoff.tcl) \
	    RUN_LOG_NAME_STEM=atq_signoff > flow.log 2>&1 \
	  || { echo "pnr: $* failed, $(PNR_BUILD)/$*/flow.log"; tail -5 flow.log; exit 1; }
	@echo "pnr: $* done in $$(cat $(PNR_BUILD)/$*/time.txt)"
	@touch $@

# ----------------------------------------------------------------------------
# Gate-level checks (outside CI)
# ----------------------------------------------------------------------------
# The atq_egs and atq_flush netlists of their layout runs are simulated with
# the cell models of the PDK. gate-test runs the egress smoke test with atq_egs
# as a netlist, and gate-reset starts both netlists from unknown state in
# Icarus and checks their control outputs after reset. gate-top and
# gate-top-reset do the same for the synthesized netlist of the whole switch
# at 4 ports.
GATE_BUILD   := $(abspath $(BUILD))/gate
GATE_RUNS    := atq_egs_16 atq_flush_16
GATE_NETLIST  = $(PNR_BUILD)/$(1)/results/ihp-sg13g2/$(1)/base/1_2_yosys.v
CELL_MODELS  ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

.PHONY: gate-test gate-reset gate-top gate-top-reset gate-top-netlist gate-top-build

# Icarus 13 rejects the ifnone edge paths in the specify blocks of the cell
# models, and the flops see clock and data only through the delayed nets of
# $setuphold. The copy drops the specify blocks and connects the pins directly.
$(GATE_BUILD)/sg13g2_stdcell.v: $(CELL_MODELS)/sg13g2_stdcell.v
	@mkdir -p $(GATE_BUILD)
	sed -e '/^\s*specify/,/^\s*endspecify/d' -e 's/delayed_//g' $< > $@

# The netlist keeps no parameters, so the N_PORTS override of the testbench
# is waived (PINNOTFOUND). Both are at 16 ports.
gate-test: $(GATE_BUILD)/sg13g2_stdcell.v
	$(call model_build,$(GATE_BUILD)/egress_smoke,tb_egress_smoke,$(VFLAGS) -Wno-lint -Wno-style -Wno-PINNOTFOUND \
	  +incdir+rtl/include -f rtl/common/common.f $(filter %/atq_rasm_ctx.v %/atq_rasm_walk.v %/atq_rasm_read.v %/atq_rasm.v, \
	  $(shell cat rtl/egress/egress.f)) dv/checkers/atq_rasm_chk.sv dv/unit/egress_smoke/tb_egress_smoke.sv \
	  $(call GATE_NETLIST,atq_egs_16) $(CELL_MODELS)/sg13g2_udp.v $(GATE_BUILD)/sg13g2_stdcell.v)
	@test -x $(GATE_BUILD)/egress_smoke/sim || { echo "FAIL gate_egress_smoke (build)"; exit 1; }
	@dv/scripts/run_test.sh $(GATE_BUILD)/results.txt gate_egress_smoke \
	  $(GATE_BUILD)/egress_smoke.log $(GATE_BUILD)/egress_smoke/sim $(RUNFLAGS)

gate-reset: $(GATE_BUILD)/sg13g2_stdcell.v
	iverilog -g2012 -gno-specify -I rtl/include -o $(GATE_BUILD)/reset.vvp dv/gate/tb_gate_reset.v \
	  $(foreach run,$(GATE_RUNS),$(call GATE_NETLIST,$(run))) \
	  $(CELL_MODELS)/sg13g2_udp.v $(GATE_BUILD)/sg13g2_stdcell.v
	@dv/scripts/run_test.sh $(GATE_BUILD)/results.txt gate_reset $(GATE_BUILD)/reset.log \
	  vvp -n $(GATE_BUILD)/reset.vvp

# ----------------------------------------------------------------------------
# Gate-level checks of the whole switch (outside CI)
# ----------------------------------------------------------------------------
# The netlist is the 1_synth result of make synth, which must have run first:
#   make synth SYNTH_RUNS=atq_top_4 SYNTH_BARE=atq_top_4
# SYNTH_BARE skips the floorplan step, which did not end on the 8-port build.
GATE_TOP_RUN     ?= atq_top_4
GATE_TOP_PORTS   := $(lastword $(subst _, ,$(GATE_TOP_RUN)))
GATE_TOP_NETLIST  = $(SYNTH_BUILD)/$(GATE_TOP_RUN)/results/ihp-sg13g2/$(GATE_TOP_RUN)/base/1_2_yosys.v
GATE_TOP_TESTS   ?= smoke repl
GATE_TOP_SEED    ?= 1
GATE_TOP_DIR     := $(GATE_BUILD)/top$(GATE_TOP_PORTS)
SRAM_MODELS      ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

# The macro models are read with FUNCTIONAL, which leaves out their specify
# blocks and the delayed copies of their pins, as for the cell models.
GATE_SRAM_MODELS := $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                    $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
                    $(wildcard $(SRAM_MODELS)/RM_IHPSG13_[12]P_*_c2_bm_bist.v)
GATE_TOP_MODELS   = $(GATE_TOP_NETLIST) $(CELL_MODELS)/sg13g2_udp.v $(GATE_BUILD)/sg13g2_stdcell.v \
                    $(GATE_SRAM_MODELS)

# The 4-port netlist holds about 1.44 million cells. Icarus was past 7 GB
# while still elaborating it and Verilator past 5.5 GB while still parsing it,
# so the two targets must not run side by side.
gate-top-netlist:
	@test -f $(GATE_TOP_NETLIST) || { echo "FAIL gate: no netlist $(GATE_TOP_NETLIST)"; \
	  echo "run make synth SYNTH_RUNS=$(GATE_TOP_RUN) SYNTH_BARE=$(GATE_TOP_RUN) first"; exit 1; }

# The bound checkers and fabric probes of dv/top look at RTL nets that the
# netlist does not keep, so the build leaves them out and takes a latency
# probe without steps. The netlist keeps the units as modules, but each is
# renamed after its instance (atq_ing$atq_top.g_ingress[0].u_ing) and its
# buses are split into bits, so no bind statement would match. The netlist
# keeps no parameters (PINNOTFOUND), and the two ports of the two-port macro
# model write one array (MULTIDRIVEN).
gate-top-build: gate-top-netlist $(GATE_BUILD)/sg13g2_stdcell.v
	$(call model_build,$(GATE_TOP_DIR),tb_top,$(VFLAGS) -Wno-lint -Wno-style -Wno-PINNOTFOUND \
	  -Wno-MULTIDRIVEN -DFUNCTIONAL -DATQ_TB_PORTS=$(GATE_TOP_PORTS) -f dv/gate/tb_top.f $(GATE_TOP_MODELS))
	@test -x $(GATE_TOP_DIR)/sim || { echo "FAIL gate_top$(GATE_TOP_PORTS) (build)"; \
	  echo "FAIL gate_top$(GATE_TOP_PORTS)" >> $(GATE_BUILD)/results.txt; exit 1; }

gate-top: export TEST_TIMEOUT ?= 3600
gate-top: gate-top-build
	@status=0; for test in $(GATE_TOP_TESTS); do \
	  dv/scripts/run_test.sh $(GATE_BUILD)/results.txt gate_top$(GATE_TOP_PORTS)/$$test \
	    $(GATE_TOP_DIR)/$$test.$(GATE_TOP_SEED).log $(GATE_TOP_DIR)/sim +verilator+rand+reset+2 \
	    +verilator+seed+$(GATE_TOP_SEED) +test=$$test +seed=$(GATE_TOP_SEED) || status=1; \
	done; exit $$status

# Every cell, flop and macro word starts unknown, as Icarus leaves them.
gate-top-reset: export TEST_TIMEOUT ?= 3600
gate-top-reset: gate-top-netlist $(GATE_BUILD)/sg13g2_stdcell.v
	/usr/bin/time -f '%e s %M KB' -o $(GATE_BUILD)/top_reset.time \
	  iverilog -g2012 -gno-specify -DFUNCTIONAL -DATQ_GATE_PORTS=$(GATE_TOP_PORTS) -I rtl/include \
	  -s tb_gate_top_reset -o $(GATE_BUILD)/top_reset.vvp dv/gate/tb_gate_top_reset.v $(GATE_TOP_MODELS) \
	  || { echo "FAIL gate_top_reset (build)"; echo "FAIL gate_top_reset" >> $(GATE_BUILD)/results.txt; exit 1; }
	@echo "gate-top-reset: compiled in $$(cat $(GATE_BUILD)/top_reset.time)"
	@dv/scripts/run_test.sh $(GATE_BUILD)/results.txt gate_top_reset $(GATE_BUILD)/top_reset.log \
	  /usr/bin/time -f '%e s %M KB' vvp -n $(GATE_BUILD)/top_reset.vvp

# ----------------------------------------------------------------------------
# Module statistics (outside CI)
# ----------------------------------------------------------------------------
# Word-level and quickly mapped statistics of one module, for the area
# account of a unit, for example
#   make synth-stat STAT_MODULE=atq_twin_lookup STAT_PARAMS="STAGE=3 SPAN=16"
STAT_MODULE ?= atq_twin_lookup
STAT_PARAMS ?=
STAT_SPACE  := $(subst ,, )
STAT_LABEL  ?= $(STAT_MODULE)$(subst $(STAT_SPACE),,$(addprefix _,$(subst =,,$(STAT_PARAMS))))
STAT_BUILD  := $(abspath $(BUILD))/stat

.PHONY: synth-stat
synth-stat:
	@syn/module_stat.sh $(STAT_BUILD) $(STAT_LABEL) $(STAT_MODULE) $(STAT_PARAMS)
