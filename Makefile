# ============================================================================
# Makefile : build, lint, test and elaboration targets
# ============================================================================

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
BUILD       ?= build
SEED        ?= 1
JOBS        ?= $(shell nproc)

VFLAGS      := --binary --timing --assert -Wall -Wno-fatal \
               --x-assign unique --x-initial unique --timescale 1ns/1ps \
               -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-PINCONNECTEMPTY \
               +incdir+rtl/include +incdir+dv/include -j $(JOBS)
RUNFLAGS    := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNITS       := $(notdir $(wildcard dv/unit/*))

.PHONY: all ci lint test elab unit test-units test-top test-top8 test-top16 measure formal model clean

RESULTS     := $(BUILD)/results.txt

all: lint test elab

# The checks of continuous integration run side by side, and the verdict
# lines of every test are counted once at the end.
ci: | $(BUILD)
	@rm -f $(RESULTS)
	@status=0; \
	$(MAKE) --no-print-directory -k -j5 lint elab test-units test-top8 test-top16 || status=1; \
	dv/scripts/summary.sh $(RESULTS) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Self-checking tests, unit then top level, one verdict line each
# ----------------------------------------------------------------------------
test: | $(BUILD)
	@rm -f $(RESULTS)
	-@$(MAKE) --no-print-directory test-units
	-@$(MAKE) --no-print-directory test-top
	@dv/scripts/summary.sh $(RESULTS)

test-units: | $(BUILD)
	@status=0; for u in $(UNITS); do \
	  if $(VERILATOR) $(VFLAGS) -f dv/unit/$$u/files.f --top-module tb_$$u \
	       -Mdir $(BUILD)/unit_$$u -o sim > $(BUILD)/unit_$$u.build.log 2>&1; then \
	    dv/scripts/run_test.sh $(RESULTS) unit_$$u $(BUILD)/unit_$$u.log \
	      $(BUILD)/unit_$$u/sim $(RUNFLAGS) || status=1; \
	  else \
	    echo "FAIL unit_$$u (build, $(BUILD)/unit_$$u.build.log)"; \
	    echo "FAIL unit_$$u" >> $(RESULTS); status=1; \
	  fi; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
unit: | $(BUILD)
	@test -n "$(NAME)" || { echo "usage: make unit NAME=<name>"; exit 2; }
	$(VERILATOR) $(VFLAGS) -f dv/unit/$(NAME)/files.f \
	  --top-module tb_$(NAME) -Mdir $(BUILD)/unit_$(NAME) -o sim > $(BUILD)/unit_$(NAME).build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$(NAME).build.log; exit 1; }
	$(BUILD)/unit_$(NAME)/sim $(RUNFLAGS) $(ARGS)

$(BUILD):
	mkdir -p $(BUILD)

model:
	$(MAKE) -C model

# ----------------------------------------------------------------------------
# Top-level tests and measurements
# ----------------------------------------------------------------------------
TOP_PORTS      ?= 8 16
TOP_TESTS      ?= smoke regs counters drops reset crc plane gap_hold shaped uniform hotspot \
                  repl twins_same_cycle lag_drop twin_exhaust pair_aging sb_flip failover \
                  dr14 out_flush flush_unid in_flush_disable
TOP_SEEDS      ?= 1
MEASURE_PORTS  ?= 16
MEASURE_TESTS  ?= m_load85 m_hotspot m_latency m_single m_failover seq_wrap
MEASURE_SEEDS  ?= 1
TOP_RESULTS    := $(BUILD)/top_results.txt
TOP_VFLAGS     := $(VFLAGS) -f dv/top/files.f --top-module tb_top -o sim

# $(1) port counts, $(2) tests, $(3) seeds, $(4) result file. Every run is
# recorded as top<N>/<test> and a failed build fails every test of that build.
define top_run
	@rm -f $(4)
	@for p in $(1); do \
	  mkdir -p $(BUILD)/top$$p; \
	  echo "building tb_top with $$p ports"; \
	  if $(VERILATOR) $(TOP_VFLAGS) -DATQ_TB_PORTS=$$p -Mdir $(BUILD)/top$$p \
	       > $(BUILD)/top$$p/build.log 2>&1; then \
	    for t in $(2); do for s in $(3); do \
	      dv/scripts/run_test.sh $(4) top$$p/$$t $(BUILD)/top$$p/$$t.$$s.log \
	        $(BUILD)/top$$p/sim +verilator+rand+reset+2 +verilator+seed+$$s \
	        +test=$$t +seed=$$s || true; \
	    done; done; \
	  else \
	    tail -20 $(BUILD)/top$$p/build.log; \
	    for t in $(2); do echo "FAIL top$$p/$$t (build)"; echo "FAIL top$$p/$$t" >> $(4); done; \
	  fi; \
	done
	@cat $(4) >> $(RESULTS)
	@dv/scripts/summary.sh $(4)
endef

test-top: | $(BUILD)
	$(call top_run,$(TOP_PORTS),$(TOP_TESTS),$(TOP_SEEDS),$(TOP_RESULTS))

test-top8: | $(BUILD)
	$(call top_run,8,$(TOP_TESTS),$(TOP_SEEDS),$(BUILD)/top8_results.txt)

test-top16: | $(BUILD)
	$(call top_run,16,$(TOP_TESTS),$(TOP_SEEDS),$(BUILD)/top16_results.txt)

measure: | $(BUILD)
	$(call top_run,$(MEASURE_PORTS),$(MEASURE_TESTS),$(MEASURE_SEEDS),$(BUILD)/measure_results.txt)

# ----------------------------------------------------------------------------
# Lint and elaboration of the shipped builds
# ----------------------------------------------------------------------------
LINT_PORTS  ?= 16 8
ELAB_PORTS  ?= 8 16
LINT_VFLAGS := --lint-only -Wall +incdir+rtl/include rtl/lint.vlt -f rtl/atq.f --top-module atq_top
LINT_SFLAGS := --top atq_top -Werror -f rtl/atq.f -f dv/checkers/atq_chk.f

lint: | $(BUILD)
	@for p in $(LINT_PORTS); do \
	  echo "lint: verilator, $$p ports"; \
	  $(VERILATOR) $(LINT_VFLAGS) -GN_PORTS=$$p || exit 1; \
	  echo "lint: slang, $$p ports"; \
	  $(SLANG) $(LINT_SFLAGS) -G N_PORTS=$$p > $(BUILD)/lint_slang_$$p.log 2>&1 \
	    || { cat $(BUILD)/lint_slang_$$p.log; exit 1; }; \
	done

# Every Yosys warning fails, and so does a log without the closing line.
elab: | $(BUILD)
	@mkdir -p $(BUILD)/elab
	@for p in $(ELAB_PORTS); do \
	  log=$(BUILD)/elab/elab_$$p.log; \
	  echo "elab: yosys, $$p ports"; \
	  ATQ_PORTS=$$p $(YOSYS) -q -l $$log -c syn/elab.tcl > /dev/null 2>&1 \
	    || { grep -E 'ERROR|^atq_top/[^$$]' $$log | head -40; exit 1; }; \
	  grep -q "^ATQ_ELAB_DONE atq_top N_PORTS=$$p" $$log || { echo "elab: $$log incomplete"; exit 1; }; \
	  if grep -n 'Warning' $$log; then echo "elab: warnings in $$log"; exit 1; fi; \
	done

# ----------------------------------------------------------------------------
# SymbiYosys proofs at small sizes, one verdict line each
# ----------------------------------------------------------------------------
.PHONY: formal

formal: | $(BUILD)
	@$(MAKE) --no-print-directory -C formal OUT=$(abspath $(BUILD))/formal

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Mutation runs: deliberate test bugs applied to copies, never to the product
# ----------------------------------------------------------------------------
MUTANT_TESTS ?= ^unit_
MUTANT_JOBS  ?= $(shell n=$$(( $(JOBS) / 2 )); [ $$n -ge 1 ] && echo $$n || echo 1)

.PHONY: mutants
mutants: | $(BUILD)
	@MUTANT_TESTS='$(MUTANT_TESTS)' MUTANT_JOBS=$(MUTANT_JOBS) \
	  MUTANT_WORK=$(abspath $(BUILD))/mutants dv/mutants/run.sh

# ============================================================================
# Synthesis and pre-placement timing, IHP SG13G2 (outside CI)
# ============================================================================
# A run is named <top>_<ports>. Each one runs the OpenROAD flow through
# synthesis and the first floorplan step in its own build folder, at most
# SYNTH_JOBS side by side on SYNTH_CORES cores each.
SYNTH_UNITS ?= atq_ing atq_rsv atq_dc atq_plane atq_pmon atq_rsq atq_rasm atq_egs atq_csr
SYNTH_RUNS  ?= $(addsuffix _16,$(SYNTH_UNITS)) atq_top_8
SYNTH_JOBS  ?= 3
SYNTH_CORES ?= 2
SYNTH_BUILD := $(abspath $(BUILD))/synth
FLOW_HOME   ?= /opt/orfs/flow

.PHONY: synth synth-report

synth:
	@mkdir -p $(SYNTH_BUILD)
	@rm -f $(addprefix $(SYNTH_BUILD)/,$(addsuffix /done,$(SYNTH_RUNS)))
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) \
	  $(addprefix $(SYNTH_BUILD)/,$(addsuffix /done,$(SYNTH_RUNS))) || status=1; \
	syn/report.sh $(SYNTH_BUILD) $(SYNTH_RUNS) || status=1; \
	exit $$status

synth-report:
	@syn/report.sh $(SYNTH_BUILD) $(SYNTH_RUNS)

# $* is the run name, its last word the port count
$(SYNTH_BUILD)/%/done: syn/config.mk syn/atq.sdc syn/timing.tcl
	@rm -rf $(SYNTH_BUILD)/$* && mkdir -p $(SYNTH_BUILD)/$*
	@echo "synth: $* started"
	@cd $(SYNTH_BUILD)/$* && /usr/bin/time -f '%e s %M KB %U %S' -o time.txt \
	  $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) \
	    ATQ_RUN=$* ATQ_TOP=$(patsubst %_$(lastword $(subst _, ,$*)),%,$*) \
	    ATQ_PORTS=$(lastword $(subst _, ,$*)) NUM_CORES=$(SYNTH_CORES) \
	    2_1_floorplan run RUN_SCRIPT=$(abspath syn/timing.tcl) \
	    RUN_LOG_NAME_STEM=atq_timing > flow.log 2>&1 \
	  || { echo "synth: $* failed, $(SYNTH_BUILD)/$*/flow.log"; tail -5 flow.log; exit 1; }
	@echo "synth: $* done in $$(cat $(SYNTH_BUILD)/$*/time.txt)"
	@touch $@
