# simulator: the run template filled in by dv/run_tests.py. Each run keeps to one simulation
# thread and one build thread, because dv/run_tests.py already runs one job per processor and the
# extra threads cost about a fifth more processor time on two cores.
SIM_RUN = poppy sim --timescale 1ps/1ps --threads 1 --build-threads 1 {files} {defines} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut}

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

.PHONY: pnr-synth pnr-layout pnr-report pnr-equivalence pnr-gates pnr-xstart

synth: | build
	mkdir -p build/synth
	gatesyn --top $(SYNTH_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/constraints.sdc \
	  --threads $(NPROC) --same-polarity $(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	  --stat build/synth/$(SYNTH_TOP)_cells.txt -o build/synth/$(SYNTH_TOP).v +incdir+rtl $(SYN_FILES) \
	  > build/synth/$(SYNTH_TOP).log 2>&1; status=$$?; tail -30 build/synth/$(SYNTH_TOP).log; exit $$status

# layout of a reduced build under OpenROAD-flow-scripts, with the router as its OpenROAD
PNR_LANES ?= 8
PNR_CHANNELS ?= 4
PNR_CODE_WIDTH ?= 10
PNR_TAG = l$(PNR_LANES)c$(PNR_CHANNELS)w$(PNR_CODE_WIDTH)
PNR_DIR = build/pnr/$(PNR_TAG)
PNR_DEFINES = +define+SCO_NUM_LANES=$(PNR_LANES)+SCO_NUM_CHANNELS=$(PNR_CHANNELS)+SCO_CODE_WIDTH=$(PNR_CODE_WIDTH)
PNR_THREADS ?= 3
PNR_HALO = $(shell sed -n "s/^export MACRO_PLACE_HALO *= *//p" syn/pnr/config.mk)
PNR_FLOW = $(CURDIR)/$(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW)/results/asap7/sco_top_$(PNR_TAG)/base
PNR_FLOW_MAKE = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
  WORK_HOME=$(PNR_FLOW) OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_THREADS) \
  SCO_ROOT=$(CURDIR) SCO_NETLIST=$(CURDIR)/$(PNR_DIR)/synth/sco_top.v SCO_BUILD_TAG=$(PNR_TAG) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

pnr-synth: | build
	mkdir -p $(PNR_DIR)/synth
	gatesyn --top sco_top $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/constraints.sdc \
	  --threads $(PNR_THREADS) --same-polarity $(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	  --stages $(PNR_DIR)/synth/stages --stat $(PNR_DIR)/synth/cells.txt \
	  -o $(PNR_DIR)/synth/sco_top.v +incdir+rtl $(PNR_DEFINES) $(SYN_FILES) \
	  > $(PNR_DIR)/synth/synth.log 2>&1; status=$$?; grep -E "ERROR|FLOW-04[0-9]" $(PNR_DIR)/synth/synth.log; exit $$status

pnr-layout:
	rm -rf $(PNR_FLOW) && mkdir -p $(PNR_RESULTS)
	cp -p $(PNR_DIR)/synth/sco_top.v $(PNR_RESULTS)/1_2_yosys.v
	cp -p syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW_MAKE) > $(PNR_DIR)/flow.log 2>&1; status=$$?; tail -20 $(PNR_DIR)/flow.log; exit $$status

# sign-off figures of the routed layout
pnr-report:
	python3 tools/pnr_report.py --flow $(PNR_FLOW) --design asap7/sco_top_$(PNR_TAG)/base \
	  --stat $(PNR_DIR)/synth/cells.txt --corners "WC BC" --halo "$(PNR_HALO)" \
	  --lef $(FLOW_HOME)/platforms/asap7/lef/fakeram7_2048x39.lef \
	  --lef $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef | tee $(PNR_DIR)/signoff.txt; \
	  exit $${PIPESTATUS[0]}

# equivalence of the routed netlist to the RTL, macros compared at their pins
PNR_EQ ?= $(PNR_DIR)/eq
PNR_EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_EQ_BUDGET ?= 3600

pnr-equivalence:
	rm -rf $(PNR_EQ) && mkdir -p $(PNR_EQ)/in
	gatesyn ref --top sco_top $(addprefix --lib ,$(SYNTH_LIBS)) --findings $(PNR_EQ)/in/findings.txt \
	  -o $(PNR_EQ)/in/ref.v +incdir+rtl $(PNR_DEFINES) $(SYN_FILES) > $(PNR_EQ)/ref.log 2>&1
	cp $(PNR_EQ_NETLIST) $(PNR_EQ)/in/routed.v
	cp -r $(PNR_DIR)/synth/stages $(PNR_EQ)/in/stages
	python3 tools/eqcheck_job.py --findings $(PNR_EQ)/in/findings.txt --budget $(PNR_EQ_BUDGET) --threads $(PNR_THREADS) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) > $(PNR_EQ)/routed.yaml
	cd $(PNR_EQ) && eqcheck --config routed.yaml > routed.log 2>&1; status=$$?; \
	  tail -5 routed.log; echo "equivalence of the routed netlist: exit $$status"; exit $$status

# the synthesized netlist of the laid-out build in one top-level test, from X
PNR_GATES = $(PNR_DIR)/gates
PNR_GATES_CASE ?= top_identity
STDCELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

pnr-gates:
	rm -rf $(PNR_GATES) && mkdir -p $(PNR_GATES)
	python3 dv/gates/vectors.py --lanes $(PNR_LANES) --build $(PNR_CHANNELS),$(PNR_CODE_WIDTH) \
	  --case dv/tests/cases/$(PNR_GATES_CASE).toml --out $(PNR_GATES)/vectors > $(PNR_GATES)/vectors.log 2>&1
	printf '%s\n' +incdir+rtl rtl/sco_pkg.sv dv/tb/sco_tb_pkg.sv dv/tb/tb_top.sv \
	  $(PNR_DIR)/synth/sco_top.v -f rtl/asap7/models.f $(STDCELL_MODELS) > $(PNR_GATES)/files.f
	poppy sim --timescale 1ps/1ps -nospecify -f $(PNR_GATES)/files.f $(PNR_DEFINES) --top tb_top --seed 1 \
	  +vectors=$(PNR_GATES)/vectors +capture=$(PNR_GATES)/capture.txt > $(PNR_GATES)/sim.log 2>&1; \
	  status=$$?; tail -3 $(PNR_GATES)/sim.log; exit $$status

# every control output known after a reset from X, four-state with no random start: the RTL of
# the shipped build and the routed netlist of the laid-out one
PNR_XSTART = $(PNR_DIR)/xstart

pnr-xstart:
	rm -rf $(PNR_XSTART) && mkdir -p $(PNR_XSTART)
	printf '%s\n' -f rtl/sco_top.f dv/tb/tb_xstart.sv > $(PNR_XSTART)/rtl.f
	printf '%s\n' +incdir+rtl rtl/sco_pkg.sv dv/tb/tb_xstart.sv $(PNR_RESULTS)/6_final.v \
	  -f rtl/asap7/models.f $(STDCELL_MODELS) > $(PNR_XSTART)/routed.f
	poppy sim --timescale 1ps/1ps -f $(PNR_XSTART)/rtl.f --top tb_xstart --seed 1 \
	  > $(PNR_XSTART)/rtl.log 2>&1; echo $$? > $(PNR_XSTART)/rtl.status
	poppy sim --timescale 1ps/1ps -nospecify -f $(PNR_XSTART)/routed.f $(PNR_DEFINES) --top tb_xstart --seed 1 \
	  > $(PNR_XSTART)/routed.log 2>&1; echo $$? > $(PNR_XSTART)/routed.status
	@failed=0; for run in rtl routed; do \
	  if [ "$$(cat $(PNR_XSTART)/$$run.status)" = 0 ] && grep -q "^1 passed, 0 failed" $(PNR_XSTART)/$$run.log; \
	  then echo "PASS x-start $$run"; else echo "FAIL x-start $$run"; tail -5 $(PNR_XSTART)/$$run.log; failed=1; fi; \
	done; exit $$failed
