# Synthesis and timing report with gatesyn

BUILD ?= large
SYNTH_TOP ?= akg_slc
SYNTH_DIR = $(OUT)/synth/$(SYNTH_TOP)_$(BUILD)
SYNTH_THREADS ?= 3
SYNTH_STAGES ?=

# ASAP7 slow corner, RVT cells, as the layout's WC corner reads them
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = $(patsubst syn/macros/%.v,$(ASAP7_LIB_DIR)/%.lib,$(sort $(wildcard syn/macros/*.v)))

# Cells that the platform keeps out of every layout
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: synth

synth:
	@test -n "$(PARAMS_$(BUILD))" || { echo "synth: unknown build '$(BUILD)'"; exit 1; }
	@SYNTH_TOP='$(SYNTH_TOP)' SYNTH_BUILD='$(BUILD)' SYNTH_DIR='$(SYNTH_DIR)' \
	  SYNTH_PARAMS='$(PARAMS_$(BUILD))' SYNTH_FILE_LIST='$(RTL_F)' SYNTH_INCLUDE=rtl \
	  SYNTH_DEFINES=AKG_SRAM_MACROS SYNTH_RESET=rst_n SYNTH_SDC=syn/akg_slc.sdc \
	  SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
	  SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_STAGES='$(SYNTH_STAGES)' \
	  tools/synth.sh
