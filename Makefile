# Haramosh-OFDMRX build and test targets

BUILDS     ?= large small
PYTHON     ?= python3
# Workers follow the CPU quota, the affinity mask and the free memory
ifndef JOBS
JOBS       := $(shell $(PYTHON) dv/tb/hm_jobs.py)
endif
PYTEST     ?= $(PYTHON) -m pytest
export TMPDIR := /tmp

.PHONY: all deps lint lint-verilator lint-slang elab test test-full coverage formal mutants synth pnr clean

# Build outputs, and the coverage data of the last make test with HM_COVERAGE=1
HM_BUILD_ROOT ?= $(CURDIR)/build
HM_COVERAGE   ?= 0
COVERAGE_DATA := $(HM_BUILD_ROOT)/coverage/data
export HM_BUILD_ROOT HM_COVERAGE

# Tests go to workers one by one in the order that dv/tests/conftest.py
# sets, so that long runs and shared builds start first
XDIST := -n $(JOBS) --dist loadgroup --no-loadscope-reorder

all: lint elab test coverage formal

# Install the pinned Python packages
deps:
	$(PYTHON) -m pip install --quiet -r dv/requirements.txt

# Lint every shipped build with Verilator and slang
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator -Wall, $$build build"; \
	  verilator --lint-only -Wall rtl/lint.vlt -F rtl/hm_$$build.f --top-module hm_top || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang, $$build build"; \
	  slang --quiet -F rtl/hm_$$build.f --top hm_top || exit 1; \
	done

# Elaborate every build in Yosys and fail on latches, loops and driver faults
elab:
	@for build in $(BUILDS); do \
	  echo "elab: yosys, $$build build"; \
	  HM_FILELIST=rtl/hm_$$build.f yosys -q -c syn/elab.tcl || exit 1; \
	done

# Unit and top-level tests, directed and random on fixed seeds
test:
ifeq ($(HM_COVERAGE),1)
	rm -rf $(COVERAGE_DATA)
	$(PYTEST) $(XDIST) -q -m "not full" dv/tests
	touch $(COVERAGE_DATA)/.complete
else
	$(PYTEST) $(XDIST) -q -m "not full" dv/tests
endif

# Full-count target runs and the long runs kept out of make test
test-full:
	HM_FULL=1 $(PYTEST) $(XDIST) -q -s dv/tests -m full
	HM_FULL=1 $(PYTEST) $(XDIST) -q -s dv/tests/top -m "not full" -k "target or fullcount"

# Line, branch and cover-point coverage, collecting it first when the data is missing or older than a
# source. The report script and the exclusions do not change the data, so editing them only reports again.
coverage:
	@if [ ! -f $(COVERAGE_DATA)/.complete ] || \
	    [ -n "$$(find rtl dv -newer $(COVERAGE_DATA)/.complete -type f ! -path '*/__pycache__/*' \
	         ! -path dv/coverage/report.py ! -path dv/coverage/exclusions.txt -print -quit)" ]; then \
	  echo "coverage: collecting with make test"; \
	  $(MAKE) test HM_COVERAGE=1 || exit 1; \
	fi
	$(PYTHON) dv/coverage/report.py

# Formal proofs at small sizes
formal:
	$(MAKE) -C dv/formal

# Deliberate test bugs from the mutant table
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --ci --jobs $(JOBS)

# Synthesis and layout in the OpenROAD flow, outside CI
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf build $(HM_BUILD_ROOT)
