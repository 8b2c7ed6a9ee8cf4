# ============================================================================
# Makefile : build, lint, test and elaboration targets
# ============================================================================

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
VERIBLE     ?= verible-verilog-format
BUILD       ?= build
SEED        ?= 1
JOBS        ?= $(shell nproc)
CCACHE      ?= $(shell command -v ccache 2>/dev/null)

# Functions of the generated code are cut at CFUNC_SPLIT statements rather
# than at about 20,000, as the compile time of a function grows faster than
# its size. The 8-port build compiles 15 percent faster that way and its
# tests run as fast.
CFUNC_SPLIT ?= 3000

# Models are verilated here and compiled by a recursive make, so that every
# C++ compile takes a job slot of the calling make. A make started without
# job slots compiles with JOBS jobs.
VFLAGS      := --cc --exe --main --timing --assert -Wall -Wno-fatal \
               --x-assign unique --x-initial unique --timescale 1ns/1ps \
               -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-PINCONNECTEMPTY \
               --output-split-cfuncs $(CFUNC_SPLIT) \
               +incdir+rtl/include +incdir+dv/include

# The generated model code is compiled at -O1 rather than Verilator's -Os,
# which builds several times faster on the large functions and runs as fast.
# The unit testbenches of QUICK_UNITS run for seconds and are compiled at
# -O0, where their build would cost far more than their run.
VMAKEFLAGS  := OPT_FAST=-O1
QUICK_FLAGS := OPT_FAST=-O0
QUICK_UNITS ?= dc_smoke egress_smoke flush_smoke plane_smoke
RUNFLAGS    := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The compiler cache, where installed, shares the Verilator runtime objects
# between the models of one run, and unchanged generated files between a
# build and its mutated copies.
CCACHE_DIR  ?= $(abspath $(BUILD))/ccache
comma       := ,
CXXCACHE    := $(if $(CCACHE),OBJCACHE=$(CCACHE) CCACHE_DIR=$(CCACHE_DIR) \
               CCACHE_SLOPPINESS=pch_defines$(comma)time_macros$(comma)include_file_mtime$(comma)include_file_ctime)

UNITS       := $(notdir $(wildcard dv/unit/*))

# Line coverage is collected by the unit builds and the 8-port build that
# the CI set runs, so that it costs no build of its own. The testbench files
# are left out of it (dv/coverage_exclude.vlt), and the cover points of the
# test plan are built into the 8-port model only.
COV_PORTS     ?= 8
COV_DIR       := $(BUILD)/coverage
COV_DATA      := $(COV_DIR)/data
COV_LINE      := --coverage-line dv/coverage_exclude.vlt
UNIT_VFLAGS   := $(VFLAGS) $(COV_LINE)
COV_TOP_FLAGS := $(COV_LINE) --coverage-user -DATQ_TB_COVERAGE

.PHONY: all ci lint format lint-format test elab unit test-units test-top test-top8 test-top16 measure formal model sched-probe clean FORCE

RESULTS     := $(BUILD)/results.txt

all: lint test elab

# The checks of continuous integration share the job slots of one make, so
# that the builds and runs overlap. Make starts the goals in the order given.
# The two top-level builds come first, as they take longest, then the proofs,
# some of which take several minutes each, and the mutant sets, each a chain
# of copies after its builds. The short test runs fill the last slots.
# Coverage is read from the data that the unit and 8-port runs leave, once
# every run has ended. The verdict lines of every test, proof and coverage
# check are counted once at the end.
CI_GOALS := test-top16 top-build-8 formal-ci mutants mutants-top8 mutant-equiv lint elab \
            test-top8 test-units

# Verdicts that every CI run must leave. A goal that was never run, because
# a prerequisite failed or a process was killed, fails by name, and so does
# a proof of formal/Makefile with no verdict.
CI_VERDICTS  = lint/format $(addprefix lint/,$(LINT_PORTS)) $(addprefix elab/,$(ELAB_PORTS)) \
               mutants mutants_top8 mutant_equiv $(addprefix unit_,$(UNITS)) \
               $(addprefix top8/,$(TOP_TESTS)) $(addprefix top16/,$(TOP_TESTS))

ci: | $(BUILD)
	@rm -f $(RESULTS)
	@rm -rf $(COV_DATA)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(CI_GOALS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	proofs=$$($(MAKE) --no-print-directory -pq -C formal formal 2>/dev/null | \
	  awk '/^PROOFS :?= / { sub(/^PROOFS :?= /, ""); print; exit }'); \
	for name in $(CI_VERDICTS) $$(printf 'formal/%s ' $$proofs); do \
	  grep -qxE "(PASS|FAIL|KNOWN) $$name" $(RESULTS) 2>/dev/null || \
	    { echo "ci: no verdict from $$name"; echo "FAIL $$name" >> $(RESULTS); status=1; }; \
	done; \
	echo "ci: $$(($$(date +%s) - start)) s wall, $$(awk -v tick="$$(getconf CLK_TCK)" \
	  '{ printf "%d", ($$16 + $$17) / tick }' /proc/$$$$/stat) s processor on $$(nproc) cores"; \
	dv/scripts/summary.sh $(RESULTS) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Model builds
# ----------------------------------------------------------------------------
# $(1) model directory, $(2) top module, $(3) Verilator arguments, $(4) C++
# make flags in place of VMAKEFLAGS. The log is $(1).build.log, and a failed
# build leaves no sim behind. The wall and processor times of each step are
# printed, to find the long steps of a CI run. Processor time is read from
# the child times of the recipe's shell.
define model_build
	@rm -rf $(1)/sim
	@mkdir -p $(1)
	+@cpu() { awk -v tick="$$(getconf CLK_TCK)" '{ printf "%d", ($$16 + $$17) / tick }' /proc/$$$$/stat; }; \
	start=$$(date +%s); \
	$(VERILATOR) $(3) --top-module $(2) -Mdir $(1) -o sim > $(1).build.log 2>&1 && \
	  dv/scripts/cold_initial.sh $(1) V$(2) >> $(1).build.log && \
	  verilated=$$(date +%s) && verilator_cpu=$$(cpu) && \
	  $(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(if $(4),$(4),$(VMAKEFLAGS)) $(CXXCACHE) \
	    $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS)) >> $(1).build.log 2>&1 && \
	  echo "built $(1): Verilator $$((verilated - start)) s ($$verilator_cpu s processor)," \
	    "C++ $$(($$(date +%s) - verilated)) s ($$(($$(cpu) - verilator_cpu)) s processor)" || \
	  { rm -f $(1)/sim; tail -40 $(1).build.log; }
endef

# ----------------------------------------------------------------------------
# Self-checking tests, unit then top level, one verdict line each
# ----------------------------------------------------------------------------
test: | $(BUILD)
	@rm -f $(RESULTS)
	-@$(MAKE) --no-print-directory test-units
	-@$(MAKE) --no-print-directory test-top
	@dv/scripts/summary.sh $(RESULTS)

# The longest runs start first, so that a parallel run ends with short ones
LONG_UNITS  ?= twin_smoke rsv rsq rsv_smoke plane_smoke
long_first   = $(foreach name,$(1),$(filter $(name),$(2))) $(filter-out $(1),$(2))

test-units: $(addprefix unit-run-,$(call long_first,$(LONG_UNITS),$(UNITS)))

unit_cxx = $(if $(filter $(1),$(QUICK_UNITS)),$(QUICK_FLAGS),$(VMAKEFLAGS))

unit-build-%: FORCE | $(BUILD)
	$(call model_build,$(BUILD)/unit_$*,tb_$*,$(UNIT_VFLAGS) -f dv/unit/$*/files.f,$(call unit_cxx,$*))

unit-run-%: unit-build-%
	@if [ -x $(BUILD)/unit_$*/sim ]; then \
	  mkdir -p $(COV_DATA); \
	  dv/scripts/run_test.sh $(RESULTS) unit_$* $(BUILD)/unit_$*.log \
	    $(BUILD)/unit_$*/sim $(RUNFLAGS) +verilator+coverage+file+$(COV_DATA)/unit_$*.dat; \
	else \
	  echo "FAIL unit_$* (build, $(BUILD)/unit_$*.build.log)"; \
	  echo "FAIL unit_$*" >> $(RESULTS); exit 1; \
	fi

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
unit: | $(BUILD)
	@test -n "$(NAME)" || { echo "usage: make unit NAME=<name>"; exit 2; }
	$(call model_build,$(BUILD)/unit_$(NAME),tb_$(NAME),$(UNIT_VFLAGS) -f dv/unit/$(NAME)/files.f,$(call unit_cxx,$(NAME)))
	@test -x $(BUILD)/unit_$(NAME)/sim
	$(BUILD)/unit_$(NAME)/sim $(RUNFLAGS) +verilator+coverage+file+$(BUILD)/unit_$(NAME).dat $(ARGS)

$(BUILD):
	mkdir -p $(BUILD)

model:
	$(MAKE) -C model

# ----------------------------------------------------------------------------
# Scheduler probe on the reference model, outside CI
# ----------------------------------------------------------------------------
# The reference model's scheduler under m_latency traffic at model speed. A
# run of 400,000 cycles takes a few seconds and samples about 150,000
# protected cells, against about 8,000 in m_latency.
PROBE_ARGS ?= -span 400000

sched-probe: | $(BUILD)
	$(CC) -O2 -std=c99 -Wall -Wextra -Werror -Idv/model -o $(BUILD)/sched_probe \
	  dv/model/atq_sched_probe.c dv/model/atq_ref.c
	$(BUILD)/sched_probe $(PROBE_ARGS)

# ----------------------------------------------------------------------------
# Top-level tests and measurements
# ----------------------------------------------------------------------------
TOP_PORTS      ?= 8 16
TOP_TESTS      ?= smoke regs counters drops drop_order reset reset_first_apb crc late_window plane gap_hold shaped \
                  uniform hotspot repl twins_same_cycle lag_drop twin_exhaust twin_unid pair_aging \
                  sb_flip failover dr14 out_flush flush_unid in_flush_disable share_weights share_weights_reset \
                  voq_burst \
                  forced_stream prot_twin_rate forced_dr26 forced_dr29 late_cell \
                  forced_dr30 stale_pair aging_worst half_sent \
                  last_lost aging_lower flush_gap \
                  armed_pause blind_pause loss_rounds gap_age_top \
                  flush_sweep flush_long egress_full voq_last apb_b2b
TOP_SEEDS      ?= 1
MEASURE_PORTS  ?= 16
MEASURE_TESTS  ?= m_load85 m_hotspot m_hotspot_weights m_latency m_single m_failover seq_wrap
MEASURE_SEEDS  ?= 1
MEASURE_ARGS   ?=
TOP_VFLAGS     := $(VFLAGS) -f dv/top/files.f

top-build-%: FORCE | $(BUILD)
	@echo "building tb_top with $* ports"
	$(call model_build,$(BUILD)/top$*,tb_top,$(TOP_VFLAGS) -DATQ_TB_PORTS=$* \
	  $(if $(filter $*,$(COV_PORTS)),$(COV_TOP_FLAGS)))

top-clear-%: | $(BUILD)
	@rm -f $(BUILD)/$*_results.txt

# $(1) result set, $(2) ports, $(3) test, $(4) seed. Every run is recorded as
# top<N>/<test>, and a failed build fails every test of that build.
define top_run_rule
top-run-$(1)-$(2)-$(3)-$(4): top-build-$(2) top-clear-$(1)
	@if [ -x $(BUILD)/top$(2)/sim ]; then \
	  mkdir -p $(COV_DATA); \
	  dv/scripts/run_test.sh $(BUILD)/$(1)_results.txt top$(2)/$(3) $(BUILD)/top$(2)/$(3).$(4).log \
	    $(BUILD)/top$(2)/sim +verilator+rand+reset+2 +verilator+seed+$(4) \
	    +test=$(3) +seed=$(4) $(if $(filter $(2),$(COV_PORTS)),+verilator+coverage+file+$(COV_DATA)/top$(2)_$(3)_$(4).dat) \
	    $(if $(filter measure,$(1)),$(MEASURE_ARGS)) || true; \
	else \
	  echo "FAIL top$(2)/$(3) (build)"; echo "FAIL top$(2)/$(3)" >> $(BUILD)/$(1)_results.txt; \
	fi
endef

# $(1) result set, $(2) port counts, $(3) tests, $(4) seeds
top_runs = $(foreach p,$(2),$(foreach t,$(3),$(foreach s,$(4),top-run-$(1)-$(p)-$(t)-$(s))))

# Top-level runs of a minute or more on two cores, started first
LONG_TESTS ?= gap_age_top late_cell twin_unid forced_dr26 share_weights share_weights_reset half_sent \
              out_flush forced_stream

# gap_age_top waits 65,535 slots, over 330,000 cycles, which took 790 s on
# 16 ports on a loaded machine, so its wall-clock limit is raised from the
# default of 900 seconds.
SLOW_TESTS ?= gap_age_top
$(call top_runs,top,$(TOP_PORTS),$(SLOW_TESTS),$(TOP_SEEDS)) \
$(call top_runs,top8,8,$(SLOW_TESTS),$(TOP_SEEDS)) \
$(call top_runs,top16,16,$(SLOW_TESTS),$(TOP_SEEDS)): export TEST_TIMEOUT ?= 2400

define top_set
$(foreach p,$(2),$(foreach t,$(3),$(foreach s,$(4),$(eval $(call top_run_rule,$(1),$(p),$(t),$(s))))))
endef

$(call top_set,top,$(TOP_PORTS),$(TOP_TESTS),$(TOP_SEEDS))
$(call top_set,top8,8,$(TOP_TESTS),$(TOP_SEEDS))
$(call top_set,top16,16,$(TOP_TESTS),$(TOP_SEEDS))
$(call top_set,measure,$(MEASURE_PORTS),$(MEASURE_TESTS),$(MEASURE_SEEDS))

# $(1) result set
define top_report
	@cat $(BUILD)/$(1)_results.txt >> $(RESULTS)
	@dv/scripts/summary.sh $(BUILD)/$(1)_results.txt
endef

test-top: $(call top_runs,top,$(TOP_PORTS),$(TOP_TESTS),$(TOP_SEEDS))
	$(call top_report,top)

test-top8: $(call top_runs,top8,8,$(call long_first,$(LONG_TESTS),$(TOP_TESTS)),$(TOP_SEEDS))
	$(call top_report,top8)

test-top16: $(call top_runs,top16,16,$(call long_first,$(LONG_TESTS),$(TOP_TESTS)),$(TOP_SEEDS))
	$(call top_report,top16)

# The full-length runs take up to an hour each on a loaded machine, so their
# wall-clock limit is raised from the default of 900 seconds.
measure: export TEST_TIMEOUT ?= 7200
measure: $(call top_runs,measure,$(MEASURE_PORTS),$(MEASURE_TESTS),$(MEASURE_SEEDS))
	$(call top_report,measure)

# ----------------------------------------------------------------------------
# Lint and elaboration of the shipped builds
# ----------------------------------------------------------------------------
LINT_PORTS  ?= 16 8
ELAB_PORTS  ?= 8 16
LINT_VFLAGS := --lint-only -Wall +incdir+rtl/include rtl/lint.vlt -f rtl/atq.f --top-module atq_top
LINT_SFLAGS := --top atq_top -Werror -f rtl/atq.f -f dv/checkers/atq_chk.f

lint: lint-format $(addprefix lint-,$(LINT_PORTS))

# $(1) verdict name. A check recipe sets status and ends with its verdict,
# which goes to the results of make ci with the processor time of the
# recipe's children.
define check_verdict
if [ $$status -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	echo "$$verdict $(1) ($$(awk -v tick="$$(getconf CLK_TCK)" \
	  '{ printf "%d", ($$16 + $$17) / tick }' /proc/$$$$/stat) s processor)"; \
	echo "$$verdict $(1)" >> $(RESULTS); \
	exit $$status
endef

lint-%: | $(BUILD)
	@status=0; \
	echo "lint: verilator, $* ports"; \
	$(VERILATOR) $(LINT_VFLAGS) -GN_PORTS=$* || status=1; \
	echo "lint: slang, $* ports"; \
	$(SLANG) $(LINT_SFLAGS) -G N_PORTS=$* > $(BUILD)/lint_slang_$*.log 2>&1 \
	  || { cat $(BUILD)/lint_slang_$*.log; status=1; }; \
	$(call check_verdict,lint/$*)

# Source format, with the options of .verible-format.flags
FORMAT_FILES := $(sort $(shell find rtl dv formal -type f \( -name '*.v' -o -name '*.vh' \
                  -o -name '*.sv' -o -name '*.svh' \) 2>/dev/null))
FORMAT_FLAGS := --flagfile=.verible-format.flags

format:
	@$(VERIBLE) $(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

# --verify with --inplace checks every file and writes none
lint-format: | $(BUILD)
	@status=0; \
	echo "lint: verible format, $(words $(FORMAT_FILES)) files"; \
	$(VERIBLE) $(FORMAT_FLAGS) --verify --inplace $(FORMAT_FILES) > $(BUILD)/lint_format.log 2>&1 \
	  || { grep -E '^(rtl|dv|formal)/[^ ]*: ' $(BUILD)/lint_format.log | head -40; \
	       echo "lint: not in the format of make format, $(BUILD)/lint_format.log"; status=1; }; \
	$(call check_verdict,lint/format)

# Every Yosys warning fails, and so does a log without the closing line.
elab: $(addprefix elab-,$(ELAB_PORTS))

elab-%: | $(BUILD)
	@mkdir -p $(BUILD)/elab
	@log=$(BUILD)/elab/elab_$*.log; status=0; \
	echo "elab: yosys, $* ports"; \
	if ! ATQ_PORTS=$* $(YOSYS) -q -l $$log -c syn/elab.tcl > /dev/null 2>&1; then \
	  grep -E 'ERROR|^atq_top/[^$$]' $$log | head -40; status=1; \
	elif ! grep -q "^ATQ_ELAB_DONE atq_top N_PORTS=$*" $$log; then \
	  echo "elab: $$log incomplete"; status=1; \
	elif grep -n 'Warning' $$log; then \
	  echo "elab: warnings in $$log"; status=1; \
	fi; \
	$(call check_verdict,elab/$*)

# ----------------------------------------------------------------------------
# SymbiYosys proofs at small sizes, one verdict line each
# ----------------------------------------------------------------------------
.PHONY: formal formal-ci

# A make started without job slots runs JOBS proofs at a time
formal: | $(BUILD)
	+@$(MAKE) --no-print-directory -C formal OUT=$(abspath $(BUILD))/formal \
	  $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

# Every proof named in formal/Makefile must leave a PASS line. Its verdict
# goes to the results of make ci.
formal-ci: | $(BUILD)
	@dv/scripts/formal_verdicts.sh $(RESULTS) $(BUILD)/formal.log \
	  $(MAKE) --no-print-directory formal

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Mutation runs: deliberate test bugs applied to copies, never to the product
# ----------------------------------------------------------------------------
MUTANT_TESTS ?= ^unit_

# The C++ compiles of a copy take job slots of the calling make, but its
# Verilator step and its run do not. At least two copies run side by side,
# so that a set of copies keeps two cores busy when little else is left.
MUTANT_JOBS  ?= $(shell n=$$(( $(JOBS) / 2 )); [ $$n -ge 2 ] && echo $$n || echo 2)

# An 8-port copy takes about 1.1 GB while it is verilated
MUTANT_TOP_JOBS ?= 2

# $(1) verdict name, $(2) pattern of the rows' tests, $(3) work folder,
# $(4) mutants side by side
define mutant_run
	@if MUTANT_TESTS='$(2)' MUTANT_JOBS=$(4) MUTANT_WORK=$(abspath $(BUILD))/$(3) \
	  MUTANT_CCACHE=$(CCACHE_DIR) dv/mutants/run.sh; then \
	  echo "PASS $(1)" >> $(RESULTS); \
	else \
	  echo "FAIL $(1)" >> $(RESULTS); exit 1; \
	fi
endef

# Units named by the table's rows
MUTANT_UNITS := $(sort $(patsubst unit_%,%,$(filter unit_%,$(shell cut -f7 dv/mutants/mutants.tsv))))

# The copies start after the unit and 8-port builds of the same make, so
# that each one compiles only the generated files that its mutant changes.
.PHONY: mutants mutants-top8
mutants: $(addprefix unit-build-,$(MUTANT_UNITS)) | $(BUILD)
	$(call mutant_run,mutants,$(MUTANT_TESTS),mutants,$(MUTANT_JOBS))

mutants-top8: top-build-8
	$(call mutant_run,mutants_top8,^top8_,mutants_top8,$(MUTANT_TOP_JOBS))

# The eqy proofs of dv/mutants/equivalent.tsv. Those of mutant-equiv take
# under five processor minutes each and run in CI with one verdict line.
# Those of mutant-equiv-slow take longer and run outside CI. eqy starts its
# own processes, so each proof runs one partition at a time.
EQY_JOBS ?= 1

.PHONY: mutant-equiv mutant-equiv-slow
mutant-equiv: | $(BUILD)
	@if MUTANT_WORK=$(abspath $(BUILD))/mutant_equiv EQY_JOBS=$(EQY_JOBS) \
	  dv/mutants/proofs.sh 'make mutant-equiv'; then \
	  echo "PASS mutant_equiv" >> $(RESULTS); \
	else \
	  echo "FAIL mutant_equiv" >> $(RESULTS); exit 1; \
	fi

mutant-equiv-slow: | $(BUILD)
	@MUTANT_WORK=$(abspath $(BUILD))/mutant_equiv EQY_JOBS=$(EQY_JOBS) \
	  dv/mutants/proofs.sh 'make mutant-equiv-slow'

# ============================================================================
# Synthesis and pre-placement timing, IHP SG13G2 (outside CI)
# ============================================================================
# A run is named <top>_<ports>. Each one runs the OpenROAD flow through
# synthesis and the first floorplan step in its own build folder. Every unit
# runs at the full size of 16 ports. The whole switch stops at the Yosys
# netlist and is then timed unit by unit. It runs at 8 ports, because the
# timing model of atq_twin alone took 51 minutes at 8 ports and the 16-port
# unit is three times its size. SYNTH_WHOLE=atq_top_16 runs the full size.
# make starts the runs in the order given, the longest first.
SYNTH_UNITS ?= atq_plane atq_rsv atq_twin atq_rsq atq_csr atq_pmon atq_ing atq_rasm atq_dc \
               atq_egs atq_flush
SYNTH_WHOLE ?= atq_top_8
SYNTH_RUNS  ?= $(SYNTH_WHOLE) $(addsuffix _16,$(SYNTH_UNITS))

# One job per SYNTH_CORES processors and at most one per 3 GiB of memory
# available at the start, because the largest runs peak at 5.5 GB
# (atq_plane_16), 3.2 GB (atq_rsv_16), 2.6 GB (the flat 8-port plane of the
# unit timing) and 2.3 GB (the 8-port netlist), and most others below
# 1.5 GB. nproc counts the processors that the process may use, so a make
# synth run under taskset keeps to its share of the machine.
SYNTH_CORES  ?= 1
SYNTH_MEMORY ?= $(shell awk '/^MemAvailable:/ { print int($$2 / 3145728) }' /proc/meminfo)
SYNTH_JOBS   ?= $(shell jobs=$$(( $$(nproc) / $(SYNTH_CORES) )); \
                  [ $(SYNTH_MEMORY) -lt $$jobs ] && jobs=$(SYNTH_MEMORY); \
                  echo $$(( jobs < 1 ? 1 : jobs )))
SYNTH_JOBS   := $(SYNTH_JOBS)

# These runs skip the flow's floorplan step, which did not end on them in an
# hour, and time the synthesized netlist in a bare core area instead.
SYNTH_BARE  ?= atq_plane_16 atq_twin_16

# The whole-switch runs stop at the Yosys netlist, because the timing step
# links the netlist flat, where the 16-port plane of 717,000 cells reached
# 4.9 GB. Every unit of the netlist is then timed in its own run and written
# as a timing model, and the top level is timed with the models in place
# (syn/unit_timing.sh), in the job slots of make synth.
SYNTH_NETLIST    ?= $(filter-out $(SYNTH_BARE),$(filter atq_top_%,$(SYNTH_RUNS)))
SYNTH_UNIT_LIMIT ?= 7200
SYNTH_BUILD := $(abspath $(BUILD))/synth
FLOW_HOME   ?= /opt/orfs/flow

synth_goal = $(SYNTH_BUILD)/$(1)/$(if $(filter $(1),$(SYNTH_NETLIST)),timed,done)

# The netlist of a timed run is kept when its unit timing fails
.PRECIOUS: $(SYNTH_BUILD)/%/done

.PHONY: synth synth-report synth-units

synth:
	@mkdir -p $(SYNTH_BUILD)
	@rm -f $(foreach run,$(SYNTH_RUNS),$(SYNTH_BUILD)/$(run)/done $(SYNTH_BUILD)/$(run)/timed)
	@echo "synth: $(SYNTH_JOBS) jobs of $(SYNTH_CORES) cores"
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) SYNTH_JOBS=$(SYNTH_JOBS) \
	  $(foreach run,$(SYNTH_RUNS),$(call synth_goal,$(run))) || status=1; \
	syn/report.sh $(SYNTH_BUILD) $(SYNTH_RUNS) || status=1; \
	exit $$status

synth-report:
	@syn/report.sh $(SYNTH_BUILD) $(SYNTH_RUNS)

# $* is the run name, its last word the port count. The flow stops at its
# first error even under make -k, because the timing script would otherwise
# start the failed synthesis step again.
$(SYNTH_BUILD)/%/done: syn/config.mk syn/atq.sdc syn/timing.tcl syn/merge.tcl syn/module_classes.py
	@rm -rf $(SYNTH_BUILD)/$* && mkdir -p $(SYNTH_BUILD)/$*
	@echo "synth: $* started"
	@cd $(SYNTH_BUILD)/$* && /usr/bin/time -f '%e s %M KB %U %S' -o time.txt \
	  $(MAKE) --no-print-directory --no-keep-going -j1 -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) \
	    ATQ_RUN=$* ATQ_TOP=$(patsubst %_$(lastword $(subst _, ,$*)),%,$*) \
	    ATQ_PORTS=$(lastword $(subst _, ,$*)) NUM_CORES=$(SYNTH_CORES) \
	    $(if $(filter $*,$(SYNTH_NETLIST)),do-yosys-canonicalize do-yosys,\
	      $(if $(filter $*,$(SYNTH_BARE)),1_synth ATQ_FROM_SYNTH=1,2_1_floorplan) \
	      run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=atq_timing) \
	    > flow.log 2>&1 \
	  || { echo "synth: $* failed, $(SYNTH_BUILD)/$*/flow.log"; tail -5 flow.log; exit 1; }
	@echo "synth: $* done in $$(cat $(SYNTH_BUILD)/$*/time.txt)"
	@touch $@

# The unit runs of a netlist take the job slots of the calling make
$(SYNTH_BUILD)/%/timed: $(SYNTH_BUILD)/%/done syn/unit_timing.sh syn/netlist_units.py syn/assemble.tcl
	@echo "synth: $* unit timing started"
	+@cd $(SYNTH_BUILD)/$* && FLOW_HOME=$(FLOW_HOME) /usr/bin/time -f '%e s %M KB %U %S' \
	  -o units_time.txt $(CURDIR)/syn/unit_timing.sh $(SYNTH_BUILD) $* $(SYNTH_JOBS) \
	  $(SYNTH_UNIT_LIMIT) > units.log 2>&1 \
	  || { echo "synth: $* unit timing failed, $(SYNTH_BUILD)/$*/units.log"; tail -5 units.log; exit 1; }
	@echo "synth: $* timed in $$(cat $(SYNTH_BUILD)/$*/units_time.txt)"
	@touch $@

# The unit timing of a netlist run again, where a unit model is missing
SYNTH_UNIT_RUN  ?= $(SYNTH_WHOLE)
SYNTH_UNIT_JOBS ?= $(SYNTH_JOBS)

synth-units:
	+FLOW_HOME=$(FLOW_HOME) syn/unit_timing.sh $(SYNTH_BUILD) $(SYNTH_UNIT_RUN) \
	  $(SYNTH_UNIT_JOBS) $(SYNTH_UNIT_LIMIT)

include dv/coverage.mk
include syn/pnr.mk
