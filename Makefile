SHELL := /bin/bash
NPROC ?= $(shell nproc)
BUILDS := 16,12 8,12 4,12 16,10 16,14 4,10
RTL_FILES = $(shell grep -v '^+' rtl/sco_top.f)
SYN_FILES = $(filter-out rtl/lib/sco_ram_%,$(RTL_FILES)) $(shell grep -v '^+' rtl/asap7/asap7.f)

include tools/tools.mk

export SCO_SIM_RUN := $(SIM_RUN)

# Verilator's C++ goes through ccache where it is installed. A mutant changes nearly
# every generated file, but the unmutated reference builds of make mutants repeat those
# of make test and come from the cache.
ifneq ($(shell command -v ccache),)
VERILATOR_CACHE = OBJCACHE=ccache CCACHE_DIR=$(CURDIR)/build/ccache CCACHE_NOHASHDIR=1 \
  CCACHE_SLOPPINESS=pch_defines,time_macros
endif

.PHONY: all ci lint test test-long elab formal skew-equivalence mutants coverage model-test model-targets model-broadband synth pnr clean FORCE

all: lint test elab

# what continuous integration runs, every step even after a failure. The steps report in this
# order. Test runs beside the chain of formal, lint and elab, each of which takes at most NPROC
# processes. Coverage checks the data files that test leaves, and mutants reuse its compiler and
# vector caches for their unmutated reference run.
CI_STEPS = lint test elab formal coverage mutants
CI_ORDER = formal:lint lint:elab test:coverage test:mutants

ci: | build
	@python3 dv/ci/steps.py --make "$(MAKE)" --logs build/ci $(addprefix --after ,$(CI_ORDER)) $(CI_STEPS)

# verilator -Wall and slang on every build, at most NPROC at once
LINT_JOBS = $(foreach build,$(BUILDS),verilator:$(build) slang:$(build))

lint: | build
	@rm -f build/lint_*.status; printf '%s\n' $(LINT_JOBS) | xargs -P $(NPROC) -I{} bash -c '\
	  tool=$${1%%:*}; build=$${1#*:}; log=build/lint_$${build/,/_}.$$tool; \
	  defs="+define+SCO_NUM_CHANNELS=$${build%%,*} +define+SCO_CODE_WIDTH=$${build#*,}"; \
	  if [ $$tool = verilator ]; then \
	    verilator --lint-only -Wall rtl/lint.vlt -f rtl/sco_top.f $$defs --top-module sco_top > $$log 2>&1; \
	  else slang -q -Wextra -Werror -f rtl/sco_top.f $$defs --top sco_top > $$log 2>&1; fi; \
	  echo $$? > $$log.status' _ {}; \
	failed=0; for build in $(BUILDS); do for tool in verilator slang; do \
	  log=build/lint_$${build/,/_}.$$tool; \
	  if [ "$$(cat $$log.status 2>/dev/null)" = 0 ]; then echo "PASS lint $$tool $$build"; \
	  else echo "FAIL lint $$tool $$build"; grep -E "Warning|Error|warning|error" $$log | head -20; failed=$$((failed+1)); fi; \
	done; done; echo "$$((12-failed)) passed, $$failed failed"; test $$failed -eq 0

# the model's pytest suite in up to four processes
MODEL_JOBS ?= $(shell echo $$(( $(NPROC) < 4 ? $(NPROC) : 4 )))

model-test:
	python3 dv/ci/model_test.py --jobs $(MODEL_JOBS)

# the model's tests beside the testbenches, reported first
test: | build
	@logs=$$(mktemp -d); \
	python3 dv/ci/model_test.py --jobs $(MODEL_JOBS) > $$logs/model 2>&1 & model=$$!; \
	$(VERILATOR_CACHE) python3 dv/run_tests.py --jobs $(NPROC) > $$logs/benches 2>&1; benches=$$?; \
	wait $$model; models=$$?; cat $$logs/model $$logs/benches; rm -rf $$logs; \
	test $$models -eq 0 -a $$benches -eq 0

# the target runs of hours, outside continuous integration. The model holds a whole W = 16 run in
# memory, up to 8 GB for the sweeps of target 1, so the job count follows the free memory at 8 GB
# a job.
LONG_JOB_MEMORY_MB ?= 8000

test-long:
	$(VERILATOR_CACHE) SCO_JOB_MEMORY_MB=$(LONG_JOB_MEMORY_MB) python3 dv/run_tests.py --long --jobs $(NPROC)

# skews at the corners of their range, on the multitone of the target scenarios, with the final
# sweep over the tones of target 1
CORNER_TARGETS = python3 targets.py --traffic multitone --tones target

model-targets:
	cd dv/model && python3 targets.py --window-log2 16 --windows 16 --seeds 1,2,3
	cd dv/model && python3 targets.py --build 8,12 --window-log2 16 --windows 16 --seeds 1
	cd dv/model && python3 targets.py --build 4,12 --window-log2 16 --windows 16 --seeds 1
	cd dv/model && $(CORNER_TARGETS) --skews half --seeds 1,2,3
	cd dv/model && $(CORNER_TARGETS) --skews wave --seeds 1
	cd dv/model && $(CORNER_TARGETS) --build 8,12 --skews half --seeds 1
	cd dv/model && $(CORNER_TARGETS) --build 4,12 --skews half --seeds 1
	cd dv/model && $(CORNER_TARGETS) --skews pairs --seeds 1
	cd dv/model && $(CORNER_TARGETS) --skews corners --seeds 1,2,3
	cd dv/model && $(CORNER_TARGETS) --build 8,12 --skews corners --seeds 1,2,3
	cd dv/model && $(CORNER_TARGETS) --build 4,12 --skews corners --seeds 1,2,3
	cd dv/model && for build in 16,12 8,12 4,12; do for skews in half wave alternate pairs single corners; do \
	  $(CORNER_TARGETS) --build $$build --skews $$skews --seeds 1,2,3 --exact || exit 1; done; done

# long closed-loop runs of the model on broadband traffic that never repeats, outside continuous
# integration, one table each in build/broadband. A W = 16 window takes 3 to 5 s, so each run takes
# two to three processor-hours; make -j runs them side by side, and the branches of docsis_16_12
# run in processes of their own after window 2048.
BROADBAND_SWEEP = --sweep-every 4 --settle 2048
BROADBAND_docsis_16_12 = --kind docsis --windows 2432 --branch-at 2048 --variant none \
  --variant "step 2049 1 0.005" --variant "ramp 2049 2.5e-5 1.5e-7" --variant "ramp 2049 1e-4 6e-7"
BROADBAND_flat_16_12 = --kind flat --windows 2176
BROADBAND_docsis_16_12_s2 = --kind docsis --seed 2 --windows 2304 --drift "ramp 1 9e-6 1.7e-8"
BROADBAND_docsis_8_12 = --build 8,12 --kind docsis --windows 2304
BROADBAND_flat_8_12 = --build 8,12 --kind flat --windows 2176
BROADBAND_docsis_4_12 = --build 4,12 --kind docsis --windows 2304
BROADBAND_flat_4_12 = --build 4,12 --kind flat --windows 2176
BROADBAND_RUNS = docsis_16_12 flat_16_12 docsis_16_12_s2 docsis_8_12 flat_8_12 \
  docsis_4_12 flat_4_12

model-broadband: $(BROADBAND_RUNS:%=build/broadband/%.txt)

build/broadband/%.txt: FORCE
	@mkdir -p $(@D)
	cd dv/model && python3 broadband_loop.py $(BROADBAND_$*) $(BROADBAND_SWEEP) --out $(CURDIR)/$@ \
	  > $(CURDIR)/build/broadband/$*.log

FORCE:

# synthesis reads the whole design, no latch, loop, undriven or multiply driven net
elab: | build
	@rm -f build/elab_*.status; printf '%s\n' $(BUILDS) | xargs -P $(NPROC) -I{} bash -c '\
	  build=$$1; log=build/elab_$${build/,/_}; \
	  $(ELAB_CMD) +incdir+rtl +define+SCO_NUM_CHANNELS=$${build%%,*} +define+SCO_CODE_WIDTH=$${build#*,} \
	    $(RTL_FILES) > $$log.log 2>&1; echo $$? > $$log.status' _ {}; \
	failed=0; for build in $(BUILDS); do \
	  if [ "$$(cat build/elab_$${build/,/_}.status 2>/dev/null)" = 0 ]; \
	  then echo "PASS elab $$build"; else echo "FAIL elab $$build"; tail -20 build/elab_$${build/,/_}.log; failed=$$((failed+1)); fi; \
	done; echo "$$((6-failed)) passed, $$failed failed"; test $$failed -eq 0

# every proof on its own, at most NPROC at once; a proof passes only on DONE (PASS, rc=0) within
# 30 minutes. Beside the testbench runs on a loaded machine a proof took ten times its time alone.
formal: | build
	@rm -f build/formal_*.time; ls formal/*/*.sby | xargs -P $(NPROC) -I{} bash -c '\
	  job=$$1; name=$$(basename $$job .sby); start=$$(date +%s); \
	  cd $$(dirname $$job) && TMPDIR=/tmp timeout 1800 sby -f -d $(CURDIR)/build/formal/$$name $$name.sby \
	    > $(CURDIR)/build/formal_$$name.log 2>&1; \
	  echo $$(( $$(date +%s) - start )) > $(CURDIR)/build/formal_$$name.time' _ {}; \
	failed=0; total=0; for job in formal/*/*.sby; do \
	  name=$$(basename $$job .sby); total=$$((total+1)); seconds=$$(cat build/formal_$$name.time 2>/dev/null); \
	  if grep -q "DONE (PASS, rc=0)" build/formal_$$name.log 2>/dev/null; then echo "PASS formal $$name ($$seconds s)"; \
	  else echo "FAIL formal $$name ($$seconds s)"; grep -E "failed assertion|DONE|ERROR" build/formal_$$name.log | head -5; \
	    failed=$$((failed+1)); fi; \
	done; echo "$$((total-failed)) passed, $$failed failed"; test $$failed -eq 0

# the skew unit proved equal to a copy of its own sources with fill sums two bits wider, written
# at run time; outside continuous integration, and passed only on a full proof within 30 minutes
SKEW_EQ = build/skew_equivalence
SKEW_EQ_FILES = sco_pkg.sv sco_taps_pkg.sv sco_assert.svh sco_skew_pkg.sv sco_skew_pass.sv sco_skew.sv
SKEW_FILL_WIDTH = localparam int unsigned FILL_W = signed_width(fill_range(DATA_W))

skew-equivalence: | build
	@rm -rf $(SKEW_EQ) && mkdir -p $(SKEW_EQ)/gold; \
	for file in $(SKEW_EQ_FILES); do cp rtl/$$file $(SKEW_EQ)/gold/$$file; done; \
	sed -i 's/^\( *$(SKEW_FILL_WIDTH)\);$$/\1 + 2;/' $(SKEW_EQ)/gold/sco_skew_pass.sv; \
	if [ "$$(grep -c '$(SKEW_FILL_WIDTH) + 2;' $(SKEW_EQ)/gold/sco_skew_pass.sv)" != 1 ]; then \
	  echo "FAIL skew equivalence: the fill width of sco_skew_pass.sv was not found"; exit 1; fi; \
	start=$$(date +%s); \
	TMPDIR=/tmp timeout 1800 yosys -q -l $(SKEW_EQ)/yosys.log formal/skew_equivalence/skew_equivalence.ys > /dev/null 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "Equivalence successfully proven" $(SKEW_EQ)/yosys.log; then \
	  echo "PASS skew equivalence ($$seconds s)"; grep -E "Of those cells" $(SKEW_EQ)/yosys.log; \
	else echo "FAIL skew equivalence ($$seconds s)"; grep -E "unproven|ERROR" $(SKEW_EQ)/yosys.log | tail -5; exit 1; fi

# layout sign-off of a reduced build, outside continuous integration; the steps are in
# tools/tools.mk, and every check runs even after a failed one
PNR_OUTPUTS = $(PNR_DIR)/synth $(PNR_FLOW) $(PNR_DIR)/flow.log $(PNR_EQ) $(PNR_GATES) $(PNR_XSTART) \
  $(PNR_DIR)/signoff.txt

# The last run's outputs are removed first, and a failed synthesis leaves no netlist, so that a
# check whose input was not made fails for its lack rather than reading an older layout.
pnr: | build
	@rm -rf $(PNR_OUTPUTS); status=0; \
	if $(MAKE) pnr-synth; then $(MAKE) pnr-layout || status=1; \
	else status=1; rm -f $(PNR_DIR)/synth/sco_top.v $(PNR_DIR)/synth/cells.txt; fi; \
	for step in pnr-report pnr-equivalence pnr-gates pnr-xstart; do $(MAKE) $$step || status=1; done; \
	test $$status -eq 0

mutants:
	$(VERILATOR_CACHE) python3 dv/mutants/run.py --jobs $(NPROC)

# line, branch and cover point coverage from the data files of the last make test
coverage:
	@python3 dv/coverage/run.py

clean:
	rm -rf build

build:
	mkdir -p build

