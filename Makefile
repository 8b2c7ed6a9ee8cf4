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

.PHONY: all lint test elab unit units top model clean

all: lint test elab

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

units: | $(BUILD)
	@for u in $(UNITS); do $(MAKE) --no-print-directory unit NAME=$$u || exit 1; done

clean:
	rm -rf $(BUILD)
