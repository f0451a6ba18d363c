# Unit equivalence with gatesyn and eqcheck

EQUIV_REF ?= HEAD
EQUIV_BUILD ?= large
EQUIV_UNITS ?= akg_tagpipe akg_data akg_wbuf
EQUIV_MODE ?= replace
EQUIV_RESET ?= rst_n=0
EQUIV_CONST ?=

.PHONY: equiv

# Prove each unit of the working tree equal to the same unit at EQUIV_REF
equiv:
	@EQUIV_MODE='$(EQUIV_MODE)' EQUIV_RESET='$(EQUIV_RESET)' EQUIV_CONST='$(EQUIV_CONST)' tools/equiv.sh '$(EQUIV_REF)' $(OUT)/equiv $(EQUIV_BUILD) $(EQUIV_UNITS)
