SHELL := /bin/bash
NPROC ?= $(shell nproc)
BUILDS := 16,12 8,12 4,12 16,10 16,14 4,10
RTL_FILES = $(shell grep -v '^+' rtl/sco_top.f)
SYN_FILES = $(filter-out rtl/lib/sco_ram_%,$(RTL_FILES)) $(shell grep -v '^+' rtl/asap7/asap7.f)

include tools/tools.mk

export SCO_SIM_RUN := $(SIM_RUN)

# Verilator's C++ goes through ccache where it is installed. A mutant changes nearly
# every generated file, but the unmutated builds that start make mutants repeat those
# of make test and come from the cache.
ifneq ($(shell command -v ccache),)
VERILATOR_CACHE = OBJCACHE=ccache CCACHE_DIR=$(CURDIR)/build/ccache CCACHE_NOHASHDIR=1 \
  CCACHE_SLOPPINESS=pch_defines,time_macros
endif

.PHONY: all ci lint test test-long elab formal mutants coverage model-test model-targets synth pnr clean

all: lint test elab

# what continuous integration runs, every step even after a failure. The steps run side by
# side and report in this order. Mutants start after test, whose compiler and vector caches
# hold the builds and vectors of their unmutated reference run.
CI_STEPS = lint test elab formal mutants

ci: | build
	@python3 dv/ci/steps.py --make "$(MAKE)" --logs build/ci --after test:mutants $(CI_STEPS)

# verilator -Wall and slang on every build, builds side by side
lint: | build
	@for build in $(BUILDS); do \
	  ( defs="$$(echo $$build | awk -F, '{print "+define+SCO_NUM_CHANNELS="$$1" +define+SCO_CODE_WIDTH="$$2}')"; \
	    log=build/lint_$${build/,/_}; \
	    verilator --lint-only -Wall rtl/lint.vlt -f rtl/sco_top.f $$defs --top-module sco_top > $$log.verilator 2>&1; \
	    echo $$? > $$log.verilator.status; \
	    slang -q -Wextra -Werror -f rtl/sco_top.f $$defs --top sco_top > $$log.slang 2>&1; \
	    echo $$? > $$log.slang.status ) & \
	done; wait; \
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

# the target runs of hours, outside continuous integration
test-long:
	$(VERILATOR_CACHE) python3 dv/run_tests.py --long --jobs $(NPROC)

model-targets:
	cd dv/model && python3 targets.py --window-log2 16 --windows 16 --seeds 1,2,3
	cd dv/model && python3 targets.py --build 8,12 --window-log2 16 --windows 16 --seeds 1
	cd dv/model && python3 targets.py --build 4,12 --window-log2 16 --windows 16 --seeds 1

# synthesis reads the whole design, no latch, loop, undriven or multiply driven net
elab: | build
	@rm -f build/elab_*.status; for build in $(BUILDS); do \
	  ( defs="$$(echo $$build | awk -F, '{print "+define+SCO_NUM_CHANNELS="$$1" +define+SCO_CODE_WIDTH="$$2}')"; \
	    $(ELAB_CMD) +incdir+rtl $$defs $(RTL_FILES) > build/elab_$${build/,/_}.log 2>&1; \
	    echo $$? > build/elab_$${build/,/_}.status ) & \
	done; wait; \
	failed=0; for build in $(BUILDS); do \
	  if [ "$$(cat build/elab_$${build/,/_}.status 2>/dev/null)" = 0 ]; \
	  then echo "PASS elab $$build"; else echo "FAIL elab $$build"; tail -20 build/elab_$${build/,/_}.log; failed=$$((failed+1)); fi; \
	done; echo "$$((6-failed)) passed, $$failed failed"; test $$failed -eq 0

# every proof on its own, side by side; a proof passes only on DONE (PASS, rc=0) within 10 minutes
formal: | build
	@for job in formal/*/*.sby; do \
	  name=$$(basename $$job .sby); \
	  ( start=$$(date +%s); \
	    cd $$(dirname $$job) && TMPDIR=/tmp timeout 600 sby -f -d $(CURDIR)/build/formal/$$name $$name.sby \
	      > $(CURDIR)/build/formal_$$name.log 2>&1; \
	    echo $$(( $$(date +%s) - start )) > $(CURDIR)/build/formal_$$name.time ) & \
	done; wait; \
	failed=0; total=0; for job in formal/*/*.sby; do \
	  name=$$(basename $$job .sby); total=$$((total+1)); seconds=$$(cat build/formal_$$name.time); \
	  if grep -q "DONE (PASS, rc=0)" build/formal_$$name.log; then echo "PASS formal $$name ($$seconds s)"; \
	  else echo "FAIL formal $$name ($$seconds s)"; grep -E "failed assertion|DONE|ERROR" build/formal_$$name.log | head -5; \
	    failed=$$((failed+1)); fi; \
	done; echo "$$((total-failed)) passed, $$failed failed"; test $$failed -eq 0

# layout sign-off of a reduced build, outside continuous integration; the steps are in
# tools/tools.mk, and every check runs even after a failed one
pnr: | build
	@status=0; $(MAKE) pnr-synth && $(MAKE) pnr-layout || status=1; \
	for step in pnr-report pnr-eqcheck pnr-gates pnr-xstart; do $(MAKE) $$step || status=1; done; \
	test $$status -eq 0

mutants:
	$(VERILATOR_CACHE) python3 dv/mutants/run.py --jobs $(NPROC)

# line, branch and cover point coverage of the test list, in builds of its own
coverage:
	$(VERILATOR_CACHE) python3 dv/coverage/run.py --jobs $(NPROC)

clean:
	rm -rf build

build:
	mkdir -p build

