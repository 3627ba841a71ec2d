# Haramosh-OFDMRX build and test targets

BUILDS     ?= large small
PYTHON     ?= python3
JOBS       ?= $(shell nproc)
PYTEST     ?= $(PYTHON) -m pytest
export TMPDIR := /tmp

.PHONY: all deps lint lint-verilator lint-slang elab test test-full mutants synth pnr clean

all: lint elab test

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
	$(PYTEST) -n $(JOBS) --dist loadfile -q dv/tests

# Full-count target runs
test-full:
	HM_FULL=1 $(PYTEST) -n $(JOBS) --dist loadfile -q -s dv/tests/top -k "target or fullcount"

# Deliberate test bugs from the mutant table
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --ci

# Synthesis and layout in the OpenROAD flow, outside CI
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf build
