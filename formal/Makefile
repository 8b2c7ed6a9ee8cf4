# ============================================================================
# Makefile : SymbiYosys proofs at small sizes
# ============================================================================

SBY    ?= sby
OUT    ?= ../build/formal

# proof name = <sby file>_<task>, or the file alone when it has no tasks
PROOFS := se_inner se_last plane_count plane_route rsv_tables rsv_credits_e0 rsv_credits_e1 rsv_credits_e2 rsv_credits_e3 \
          rsq_order rsq_reach

.PHONY: formal

# An undecided or failed proof fails the target, after every proof has run.
formal:
	@mkdir -p $(OUT)
	@status=0; for proof in $(PROOFS); do \
	  file=$${proof%%_*}.sby; task=$${proof#*_}; \
	  test "$$task" = "$$proof" && task=; \
	  start=$$(date +%s); \
	  if $(SBY) -f -d $(OUT)/$$proof $$file $$task > $(OUT)/$$proof.log 2>&1; then \
	    verdict=PASS; else verdict=FAIL; status=1; fi; \
	  echo "$$verdict $$proof $$(( $$(date +%s) - start )) s ($(OUT)/$$proof.log)"; \
	done; exit $$status
