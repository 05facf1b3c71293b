# =============================================================================
# Makefile : lint, elaboration, tests, coverage, formal, mutants, synthesis
# =============================================================================

PYTHON   ?= python3
JOBS     ?= $(shell nproc)
BUILD    ?= $(CURDIR)/build
FILELIST := rtl/scu/tks_scu.f

# Shipped builds: SAMPLE_W HAS_DIVERSE HAS_CHAL_RESP HAS_ENC1
BUILDS := 18-1-1-1 18-0-1-1 18-1-0-1 18-1-1-0 18-0-0-1 18-0-1-0 18-1-0-0 18-0-0-0 \
          10-1-1-1 16-1-1-1 24-1-1-1

export TKS_BUILD := $(BUILD)
export JOBS

# Every Verilator build shares one compiler cache, so the runtime library and
# unchanged model files are compiled once per run.
export CCACHE_DIR ?= $(BUILD)/ccache

.PHONY: all ci lint elab test coverage latency formal mutants synth pnr gls clean

all: ci

# The coverage target runs the whole test suite with coverage on, so it
# stands in for test here and the suite runs once.
ci: lint elab coverage latency formal mutants

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------

lint:
	@printf '%s\n' $(BUILDS) | xargs -P $(JOBS) -n 1 scripts/lint.sh

elab:
	@printf '%s\n' $(BUILDS) | xargs -P $(JOBS) -n 1 scripts/elab.sh

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

test:
	$(PYTHON) -m pytest -q -n $(JOBS) -p no:cacheprovider dv

coverage:
	scripts/coverage.sh

# Worst trip latency of each path, from the logs of the last simulation run
latency:
	$(PYTHON) scripts/latency_report.py $(BUILD)

# -----------------------------------------------------------------------------
# Formal and mutation
# -----------------------------------------------------------------------------

formal:
	scripts/formal.sh

mutants:
	$(PYTHON) scripts/mutants.py run
	scripts/equiv.sh

# -----------------------------------------------------------------------------
# Implementation
# -----------------------------------------------------------------------------

synth:
	scripts/synth.sh

pnr:
	scripts/pnr.sh

# Gate-level run of the flat netlist, slow, so it stays out of ci
gls:
	scripts/gls.sh

clean:
	rm -rf $(BUILD)
