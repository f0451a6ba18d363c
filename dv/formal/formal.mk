# Formal proofs with SymbiYosys

FORMAL_OUT := $(OUT)/formal
FORMAL_PROOFS := miss_unique wbuf_live repl_perm mshr_live data_land retire_credit
FORMAL_LIMIT ?= 480
FORMAL_JOBS ?= 2

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Run every proof and fail on any result other than a pass
formal:
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time"
	@printf '%s\n' $(FORMAL_PROOFS) | \
	  xargs -P $(FORMAL_JOBS) -I{} dv/formal/run_proof.sh {} $(FORMAL_OUT) $(FORMAL_LIMIT); \
	  rc=$$?; if [ $$rc -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; echo "formal: all proofs pass"

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@dv/formal/run_proof.sh $* $(FORMAL_OUT) $(FORMAL_LIMIT)
