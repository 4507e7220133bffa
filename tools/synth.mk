# Full-size synthesis at the ASAP7 slow corner, included by the Makefile.

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x32.lib

SYN_DIR = $(BUILD)/synth

synth:
	@mkdir -p $(SYN_DIR)
	$(SYN_EXE) --top $(TOP) $(addprefix --lib ,$(SLOW_LIBS)) \
	  --threads $(JOBS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
	  --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
	  --sdc syn/$(TOP).sdc -o $(SYN_DIR)/$(TOP).v \
	  -f $(RTL_F) \
	  > $(SYN_DIR)/synth.log 2>&1 || { tail -30 $(SYN_DIR)/synth.log; exit 1; }
	@grep -iE "slack|cells|area|WNS|TNS" $(SYN_DIR)/synth.log | tail -20
