# Unit equivalence with gatesyn and eqcheck

EQUIV_REF ?= HEAD
EQUIV_BUILD ?= large
EQUIV_UNITS ?= akg_tagpipe akg_data akg_wbuf

.PHONY: equiv

# Prove each unit of the working tree equal to the same unit at EQUIV_REF
equiv:
	@tools/equiv.sh '$(EQUIV_REF)' $(OUT)/equiv $(EQUIV_BUILD) $(EQUIV_UNITS)
