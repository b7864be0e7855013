# simulator: the run template filled in by dv/run_tests.py
SIM_RUN = poppy sim --timescale 1ps/1ps {files} {defines} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut}

# elaboration check, every build
ELAB_CMD = gatesyn lint --top sco_top --rules chip --no-latches

# synthesis at the slow corner, macros last
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/fakeram7_2048x39.lib \
  $(SYNTH_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_TOP ?= sco_top
SYNTH_DONT_USE = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

synth: | build
	mkdir -p build/synth
	gatesyn --top $(SYNTH_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/constraints.sdc \
	  --threads $(NPROC) --same-polarity $(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	  --stat build/synth/$(SYNTH_TOP)_cells.txt -o build/synth/$(SYNTH_TOP).v +incdir+rtl $(SYN_FILES) \
	  > build/synth/$(SYNTH_TOP).log 2>&1; status=$$?; tail -30 build/synth/$(SYNTH_TOP).log; exit $$status
