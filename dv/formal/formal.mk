# Formal proofs with SymbiYosys

FORMAL_OUT := $(OUT)/formal
FORMAL_PROOFS := pipe_unique miss_unique pipe_live pipe_commit data_land wbuf_live mshr_merge mshr_live repl_perm retire_credit
FORMAL_LIMIT ?= 480
FORMAL_JOBS ?= 2

# Covers that document a reachable case and stay out of the CI run
FORMAL_COVERS := pipe_merge

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_COVERS))

# Run every proof and fail on any result other than a pass
formal:
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time"
	@printf '%s\n' $(FORMAL_PROOFS) | \
	  xargs -P $(FORMAL_JOBS) -I{} dv/formal/run_proof.sh {} $(FORMAL_OUT) $(FORMAL_LIMIT); \
	  rc=$$?; if [ $$rc -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; echo "formal: all proofs pass"

$(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_COVERS)): formal-%:
	@dv/formal/run_proof.sh $* $(FORMAL_OUT) $(FORMAL_LIMIT)
