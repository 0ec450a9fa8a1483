# ASAP7 files for synthesis

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

# Slow corner, regular threshold voltage
SLOW_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# RAM macros, read after the cells because the first library sets the units
MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib))

# Cells kept out of the netlist, as in the platform's own flow
DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
