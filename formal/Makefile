# ============================================================================
# Makefile : SymbiYosys proofs at small sizes
# ============================================================================

SBY    ?= sby
OUT    ?= ../build/formal

# proof name = <sby file>_<task>, or the file alone when it has no tasks.
# equiv_M42 and equiv_M42_strength run the protocol miter of the switch
# element, equiv_M28 and equiv_M28_strength the next-state miter of
# atq_rsq_flow, both from dv/mutants.
PROOFS := se_inner se_last plane_count plane_route rsv_tables \
          rsv_credits_e0 rsv_credits_e1 rsv_credits_e2 rsv_credits_e3 \
          rsq_order rsq_place rsq_reach rsq_gap rsq_expiry equiv_M42 equiv_M42_strength \
          equiv_M28 equiv_M28_strength

# Longest first, so that a parallel run ends with the short ones
ORDER  := rsv_credits_e0 rsv_credits_e1 rsv_credits_e2 rsv_credits_e3 rsq_order rsq_place \
          rsq_reach rsq_expiry equiv_M42 equiv_M42_strength equiv_M28 equiv_M28_strength rsq_gap plane_count \
          plane_route rsv_tables se_inner se_last

VERDICTS := $(addprefix $(OUT)/,$(addsuffix .verdict,$(ORDER)))

.PHONY: formal FORCE

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# The proofs share the job slots of the calling make. Each prints one verdict
# line with its mode, depth and processor time. A failed or undecided proof,
# or a log without its mode, depth or time, fails the target once every
# proof has run.
formal: $(VERDICTS)
	@pass=0; fail=0; for proof in $(PROOFS); do \
	  if grep -q '^PASS ' $(OUT)/$$proof.verdict 2>/dev/null; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; test $$fail -eq 0

$(OUT)/%.verdict: FORCE
	@mkdir -p $(OUT)
	@proof=$*; file=$${proof%%_*}.sby; task=$${proof#*_}; \
	test "$$task" = "$$proof" && task=; \
	rm -f $@; \
	if $(SBY) -f -d $(OUT)/$$proof $$file $$task > $(OUT)/$$proof.log 2>&1; then \
	  verdict=PASS; else verdict=FAIL; fi; \
	mode=$$(sed -n 's/^mode  *//p' $(OUT)/$$proof/config.sby 2>/dev/null); \
	depth=$$(sed -n 's/^depth  *//p' $(OUT)/$$proof/config.sby 2>/dev/null); \
	time=$$(sed -n 's/.*Elapsed process time.*(\([0-9][0-9]*\))$$/\1/p' $(OUT)/$$proof.log); \
	test -n "$$mode" && test -n "$$depth" && test -n "$$time" || verdict=FAIL; \
	echo "$$verdict $$proof $${mode:-unknown} depth $${depth:-unknown}" \
	  "processor $${time:-unknown} s ($(OUT)/$$proof.log)" | tee $@

# ----------------------------------------------------------------------------
# Mutant M42 under the link rules
# ----------------------------------------------------------------------------
# equiv_M42 passes when the miter proves the mutant equivalent. The strength
# check passes when the same miter finds the inverted place search not
# equivalent from reset.
EQUIV_WORK := $(abspath $(OUT))/equiv
FAULT      := search_inverted rtl/fabric/atq_se_queue.v 151 \
              'if (!valid_reg[place]) begin' 'if (valid_reg[place]) begin'

$(OUT)/equiv_M42.verdict: FORCE
	@mkdir -p $(OUT)
	@rm -f $@; log=$(abspath $(OUT))/equiv_M42.log; \
	if (cd .. && MUTANT_WORK=$(EQUIV_WORK) dv/mutants/equiv_protocol.sh M42) > $$log 2>&1; \
	then verdict=PASS; else verdict=FAIL; fi; \
	time=$$(sed -n 's/.*processor \([0-9][0-9]*\) s .*/\1/p' $$log); \
	test -n "$$time" || verdict=FAIL; \
	echo "$$verdict equiv_M42 prove depth 2 processor $${time:-unknown} s ($$log)" | tee $@

$(OUT)/equiv_M42_strength.verdict: FORCE
	@mkdir -p $(OUT)
	@rm -f $@; log=$(abspath $(OUT))/equiv_M42_strength.log; \
	(cd .. && MUTANT_WORK=$(EQUIV_WORK) dv/mutants/equiv_protocol.sh --fault $(FAULT)) > $$log 2>&1; \
	if [ $$? -eq 1 ]; then verdict=PASS; else verdict=FAIL; fi; \
	time=$$(sed -n 's/.*processor \([0-9][0-9]*\) s .*/\1/p' $$log); \
	test -n "$$time" || verdict=FAIL; \
	echo "$$verdict equiv_M42_strength bmc depth 25 processor $${time:-unknown} s ($$log)" | tee $@


# ----------------------------------------------------------------------------
# Mutant M28, next-state logic of atq_rsq_flow
# ----------------------------------------------------------------------------
# equiv_M28 passes when the miter proves the mutant equivalent at 4 ports.
# The strength check passes when the same miter finds the inverted compare
# of that line not equivalent.
FLOW_ARGS  := atq_rsq_flow rtl/rsq/atq_rsq_first.v N_PORTS=4
FLOW_FAULT := compare_inverted rtl/rsq/atq_rsq_flow.v 426 \
              'lost_base = (lost_reg[flow] > {{(LOST_W - WIN_W) {1'"'"'b0}}, cover_count_reg})' \
              'lost_base = (lost_reg[flow] < {{(LOST_W - WIN_W) {1'"'"'b0}}, cover_count_reg})'

$(OUT)/equiv_M28.verdict: FORCE
	@mkdir -p $(OUT)
	@rm -f $@; log=$(abspath $(OUT))/equiv_M28.log; \
	if (cd .. && MUTANT_WORK=$(EQUIV_WORK) dv/mutants/equiv_next.sh M28 $(FLOW_ARGS)) > $$log 2>&1; \
	then verdict=PASS; else verdict=FAIL; fi; \
	time=$$(sed -n 's/.*processor \([0-9][0-9]*\) s .*/\1/p' $$log); \
	test -n "$$time" || verdict=FAIL; \
	echo "$$verdict equiv_M28 prove depth 1 processor $${time:-unknown} s ($$log)" | tee $@

$(OUT)/equiv_M28_strength.verdict: FORCE
	@mkdir -p $(OUT)
	@rm -f $@; log=$(abspath $(OUT))/equiv_M28_strength.log; \
	(cd .. && MUTANT_WORK=$(EQUIV_WORK) dv/mutants/equiv_next.sh --fault $(FLOW_FAULT) $(FLOW_ARGS)) \
	  > $$log 2>&1; \
	if [ $$? -eq 1 ]; then verdict=PASS; else verdict=FAIL; fi; \
	time=$$(sed -n 's/.*processor \([0-9][0-9]*\) s .*/\1/p' $$log); \
	test -n "$$time" || verdict=FAIL; \
	echo "$$verdict equiv_M28_strength prove depth 1 processor $${time:-unknown} s ($$log)" | tee $@
