# ============================================================================
# Makefile : Murphi models of the egress ordering protocol
# ============================================================================

RUMUR      ?= rumur
CC         ?= cc
BUILD      ?= ../build/rsq/model
TIME_LIMIT ?= 300
THREADS    ?= 2

MODELS     := atq_msg atq_rsq_pipe
RUMURFLAGS := --deadlock-detection stuck --set-capacity 1073741824 --threads $(THREADS)
CFLAGS     := -O2 -mcx16

# The planes of the message model are a symmetric type
atq_msg_FLAGS      := --symmetry-reduction heuristic
# Unpacked states run faster, and this model fits in memory unpacked
atq_rsq_pipe_FLAGS := --pack-state off

.PHONY: all clean $(MODELS)

all: $(MODELS)

$(BUILD):
	mkdir -p $(BUILD)

# ----------------------------------------------------------------------------
# Generate, compile and run
# ----------------------------------------------------------------------------
# A model that finds an error, or runs past the time limit, fails the target.
$(MODELS): %: %.m | $(BUILD)
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found"; exit 1; }
	$(RUMUR) $(RUMURFLAGS) $($*_FLAGS) --output $(BUILD)/$*.c $<
	$(CC) $(CFLAGS) -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	@timeout $(TIME_LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1; status=$$?; \
	  if [ $$status -eq 124 ]; then echo "model $*: over $(TIME_LIMIT) s"; exit 1; fi; \
	  grep -q "No error found" $(BUILD)/$*.log || { sed -n '/error trace/,$$p' $(BUILD)/$*.log | head -80; \
	    echo "model $*: error, see $(BUILD)/$*.log"; exit 1; }; \
	  grep -A2 "State Space Explored" $(BUILD)/$*.log | tail -1 | sed "s/^\s*/model $*: /"

clean:
	rm -rf $(BUILD)
