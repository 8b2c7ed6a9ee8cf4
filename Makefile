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
               --x-assign unique --x-initial unique \
               -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-PINCONNECTEMPTY \
               +incdir+rtl/include +incdir+dv/include -j $(JOBS)
RUNFLAGS    := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNITS       := $(notdir $(wildcard dv/unit/*))

.PHONY: all ci lint test elab unit units test-units test-top model clean

RESULTS     := $(BUILD)/results.txt

all: lint test elab

ci: lint test elab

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
unit:
	@test -n "$(NAME)" || { echo "usage: make unit NAME=<name>"; exit 2; }
	$(VERILATOR) $(VFLAGS) -f dv/unit/$(NAME)/files.f \
	  --top-module tb_$(NAME) -Mdir $(BUILD)/unit_$(NAME) -o sim > $(BUILD)/unit_$(NAME).build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$(NAME).build.log; exit 1; }
	$(BUILD)/unit_$(NAME)/sim $(RUNFLAGS) $(ARGS)

$(BUILD):
	mkdir -p $(BUILD)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
