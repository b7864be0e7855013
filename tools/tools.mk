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

.PHONY: pnr-synth pnr-layout pnr-arrival pnr-report pnr-equivalence pnr-units pnr-gates pnr-xstart

synth: | build
	mkdir -p build/synth
	gatesyn tools/synth.tcl top $(SYNTH_TOP) netlist build/synth/$(SYNTH_TOP).v reports build/synth \
	  sdc syn/constraints.sdc threads $(NPROC) include rtl $(addprefix lib ,$(SYNTH_LIBS)) \
	  $(addprefix dont_use ,$(SYNTH_DONT_USE)) $(addprefix file ,$(SYN_FILES)) \
	  > build/synth/$(SYNTH_TOP).log 2>&1; status=$$?; grep -E "ERROR|FLOW-04[0-6]" build/synth/$(SYNTH_TOP).log; \
	  grep -E "^(worst|total)" build/synth/$(SYNTH_TOP)_results.txt || status=1; \
	  test -f build/synth/$(SYNTH_TOP)_negative.txt || status=1; \
	  echo "endpoints below zero before buffering: $$(grep -c '^Endpoint' build/synth/$(SYNTH_TOP)_negative.txt)"; \
	  exit $$status

# layout of a reduced build under OpenROAD-flow-scripts, with the router as its OpenROAD and a hook
# before the floorplan that keeps the ports of every module
PNR_LANES ?= 8
PNR_CHANNELS ?= 4
PNR_CODE_WIDTH ?= 10
PNR_TAG = l$(PNR_LANES)c$(PNR_CHANNELS)w$(PNR_CODE_WIDTH)
PNR_DIR = build/pnr/$(PNR_TAG)
PNR_DEFINES = +define+SCO_NUM_LANES=$(PNR_LANES)+SCO_NUM_CHANNELS=$(PNR_CHANNELS)+SCO_CODE_WIDTH=$(PNR_CODE_WIDTH)
PNR_DEFINE_LIST = SCO_NUM_LANES=$(PNR_LANES) SCO_NUM_CHANNELS=$(PNR_CHANNELS) SCO_CODE_WIDTH=$(PNR_CODE_WIDTH)
PNR_TIME = /usr/bin/time -f "%e s wall, %M KB peak"
PNR_THREADS ?= 3
PNR_HALO = $(shell sed -n "s/^export MACRO_PLACE_HALO *= *//p" syn/pnr/config.mk)
PNR_FLOW = $(CURDIR)/$(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW)/results/asap7/sco_top_$(PNR_TAG)/base
PNR_FLOW_MAKE = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
  WORK_HOME=$(PNR_FLOW) OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_THREADS) \
  PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl \
  SCO_ROOT=$(CURDIR) SCO_NETLIST=$(CURDIR)/$(PNR_DIR)/synth/sco_top.v SCO_BUILD_TAG=$(PNR_TAG) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# the wiring check of the sign-off report
PNR_FLOW_MAKE += SCO_WIRING_CHECK=$(CURDIR)/tools/pnr_wiring.tcl

pnr-synth: | build
	rm -rf $(PNR_DIR)/synth && mkdir -p $(PNR_DIR)/synth
	SCO_LIBS="$(SYNTH_LIBS)" SCO_DEFINES="$(PNR_DEFINE_LIST)" SCO_FILES="$(SYN_FILES)" SCO_SDC=syn/constraints.sdc \
	  SCO_DONT_USE="$(subst ',,$(SYNTH_DONT_USE))" SCO_THREADS=$(PNR_THREADS) SCO_KEEP_MODULES="$(PNR_HIER_MODULES)" \
	  $(PNR_TIME) -o $(PNR_DIR)/synth/resources.txt gatesyn tools/pnr_synth.tcl sco_top $(PNR_DIR)/synth/sco_top.v \
	  $(PNR_DIR)/synth/stages $(PNR_DIR)/synth > $(PNR_DIR)/synth/synth.log 2>&1; status=$$?; \
	  grep -E "ERROR|FLOW-04[0-9]|PROOF-001" $(PNR_DIR)/synth/synth.log; cat $(PNR_DIR)/synth/resources.txt; \
	  grep -E "^(worst|total)" $(PNR_DIR)/synth/results.txt || status=1; \
	  echo "endpoints below zero before buffering: $$(grep -c '^Endpoint' $(PNR_DIR)/synth/negative.txt)"; exit $$status

pnr-layout:
	rm -rf $(PNR_FLOW) && mkdir -p $(PNR_RESULTS)
	cp -p $(PNR_DIR)/synth/sco_top.v $(PNR_RESULTS)/1_2_yosys.v
	python3 syn/pnr/port_drivers.py $(PNR_DIR)/synth/sco_top.v --top sco_top -o $(PNR_RESULTS)/port_drivers.txt
	cp -p syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW_MAKE) > $(PNR_DIR)/flow.log 2>&1; status=$$?; tail -20 $(PNR_DIR)/flow.log; exit $$status

# clock arrival of a finished layout whose sign-off report predates it, measured by the router's
# own timer through the flow's run target. PNR_ARRIVAL_RESULTS may name another tree's results, and
# the digests of the files measured keep pnr-report from taking the figures for another layout.
PNR_ARRIVAL_RESULTS ?= $(PNR_RESULTS)
PNR_ARRIVAL_DIR ?= $(PNR_DIR)/arrival
PNR_ARRIVAL = $(PNR_ARRIVAL_DIR)/6_clock_arrival.rpt

pnr-arrival:
	rm -rf $(PNR_ARRIVAL_DIR) && mkdir -p $(PNR_ARRIVAL_DIR)
	cd $(PNR_ARRIVAL_RESULTS) && sha256sum 6_final.odb 6_final.sdc 6_final.spef \
	  > $(abspath $(PNR_ARRIVAL_DIR))/6_clock_arrival.sha256
	$(PNR_FLOW_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr/final_arrival.tcl RESULTS_DIR=$(abspath $(PNR_ARRIVAL_RESULTS)) \
	  REPORTS_DIR=$(abspath $(PNR_ARRIVAL_DIR)) LOG_DIR=$(abspath $(PNR_ARRIVAL_DIR)) \
	  OBJECTS_DIR=$(abspath $(PNR_ARRIVAL_DIR))/objects > $(PNR_ARRIVAL_DIR)/run.log 2>&1; status=$$?; \
	  cat $(PNR_ARRIVAL) || status=1; exit $$status

# sign-off figures of the routed layout, with the clock arrival of pnr-arrival where the sign-off
# report has none
pnr-report:
	python3 tools/pnr_report.py --flow $(PNR_FLOW) --design asap7/sco_top_$(PNR_TAG)/base \
	  --stat $(PNR_DIR)/synth/cells.txt --corners "WC BC" --halo "$(PNR_HALO)" \
	  --constraints syn/constraints.sdc $(if $(wildcard $(PNR_ARRIVAL)),--arrival $(PNR_ARRIVAL)) \
	  --lef $(FLOW_HOME)/platforms/asap7/lef/fakeram7_2048x39.lef \
	  --lef $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef | tee $(PNR_DIR)/signoff.txt; \
	  exit $${PIPESTATUS[0]}

# equivalence unit by unit: each unit against its RTL, each pass of sco_skew against the RTL of
# sco_skew_pass with the parameters of its instance, then sco_skew, sco_datapath, sco_stats, sco_core
# and sco_top with the modules below them as black boxes. Only exit 0 passes, and every proof runs
# after a failed one.
PNR_EQ = $(PNR_DIR)/eq
PNR_EQ_BUDGET ?= 1800
PNR_EQ_MEMORY ?= 7
PNR_EQ_NETLISTS ?= routed
PNR_EQ_ONLY ?=
PNR_EQ_SOURCE_synthesized = $(PNR_DIR)/synth/sco_top.v
PNR_EQ_SOURCE_routed = $(PNR_RESULTS)/6_final.v
PNR_EQ_UNITS = sco_rst_sync sco_egress sco_ogain sco_ingress sco_period sco_tloop sco_regs sco_health \
  sco_hist sco_lutpool sco_coef sco_solver sco_stats_lanes sco_stats_slot sco_stats_variation sco_stats_flags \
  sco_stats_port
PNR_EQ_INSTANCES = sco_skew/u_first=sco_skew_pass sco_skew/u_second=sco_skew_pass
PNR_EQ_LEVELS = sco_skew=sco_skew_pass \
  sco_datapath=sco_ingress,sco_lutpool,sco_ogain,sco_skew,sco_egress \
  sco_stats=sco_stats_lanes,sco_stats_slot,sco_stats_variation,sco_stats_flags,sco_stats_port \
  sco_core=sco_datapath,sco_period,sco_stats,sco_hist,sco_solver,sco_coef,sco_tloop,sco_health \
  sco_top=sco_rst_sync,sco_core,sco_regs
PNR_EQ_LAST = sco_solver sco_stats_lanes sco_skew/u_first sco_skew/u_second
PNR_HIER_MODULES = $(PNR_EQ_UNITS) sco_skew_pass sco_skew sco_stats sco_datapath sco_core

pnr-equivalence:
	mkdir -p $(PNR_EQ)
	$(PNR_TIME) -o $(PNR_EQ)/resources_$(subst $(eval) ,_,$(PNR_EQ_NETLISTS)).txt python3 tools/pnr_equivalence.py --out $(PNR_EQ) \
	  $(foreach netlist,$(PNR_EQ_NETLISTS),--netlist $(netlist)=$(PNR_EQ_SOURCE_$(netlist))) \
	  $(addprefix --unit ,$(PNR_EQ_UNITS)) $(addprefix --instance ,$(PNR_EQ_INSTANCES)) \
	  $(addprefix --level ,$(PNR_EQ_LEVELS)) --only "$(PNR_EQ_ONLY)" --last "$(PNR_EQ_LAST)" \
	  --before $(PNR_EQ_SOURCE_synthesized) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --define ,$(PNR_DEFINE_LIST)) \
	  --budget $(PNR_EQ_BUDGET) --memory $(PNR_EQ_MEMORY) --threads $(PNR_THREADS) $(SYN_FILES)

# the same proofs on the synthesized netlist, with no layout; outside make pnr
pnr-units:
	$(MAKE) pnr-synth
	$(MAKE) pnr-equivalence PNR_EQ_NETLISTS=synthesized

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
	  +vectors=$(PNR_GATES)/vectors +capture=$(PNR_GATES)/capture.txt \
	  +latency=$$(PYTHONPATH=dv/model python3 -c 'from sco_model.build import LATENCY; print(LATENCY)') \
	  > $(PNR_GATES)/sim.log 2>&1; \
	  status=$$?; tail -3 $(PNR_GATES)/sim.log; \
	  grep -q "^[1-9][0-9]* passed, 0 failed" $(PNR_GATES)/sim.log || status=1; exit $$status

# every control output known after a reset from X, four-state with no random start: the RTL of
# the shipped build, and the synthesized and routed netlists of the laid-out one
PNR_XSTART = $(PNR_DIR)/xstart
PNR_XSTART_NETLIST_synthesized = $(PNR_DIR)/synth/sco_top.v
PNR_XSTART_NETLIST_routed = $(PNR_RESULTS)/6_final.v

pnr-xstart:
	rm -rf $(PNR_XSTART) && mkdir -p $(PNR_XSTART)
	printf '%s\n' -f dv/tb/tb_xstart.f > $(PNR_XSTART)/rtl.f
	poppy sim --timescale 1ps/1ps -f $(PNR_XSTART)/rtl.f --top tb_xstart --seed 1 \
	  > $(PNR_XSTART)/rtl.log 2>&1; echo $$? > $(PNR_XSTART)/rtl.status
	$(foreach netlist,synthesized routed,printf '%s\n' +incdir+rtl +incdir+dv/tb rtl/sco_pkg.sv dv/tb/sco_tb_pkg.sv \
	  dv/tb/tb_xstart.sv $(PNR_XSTART_NETLIST_$(netlist)) -f rtl/asap7/models.f $(STDCELL_MODELS) > $(PNR_XSTART)/$(netlist).f; \
	  poppy sim --timescale 1ps/1ps -nospecify -f $(PNR_XSTART)/$(netlist).f $(PNR_DEFINES) --top tb_xstart --seed 1 \
	  > $(PNR_XSTART)/$(netlist).log 2>&1; echo $$? > $(PNR_XSTART)/$(netlist).status;)
	@failed=0; for run in rtl synthesized routed; do \
	  if [ "$$(cat $(PNR_XSTART)/$$run.status)" = 0 ] && grep -q "^1 passed, 0 failed" $(PNR_XSTART)/$$run.log; \
	  then echo "PASS x-start $$run"; else echo "FAIL x-start $$run"; tail -5 $(PNR_XSTART)/$$run.log; failed=1; fi; \
	done; exit $$failed
