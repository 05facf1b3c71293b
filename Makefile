# =============================================================================
# Makefile : checks, tests and implementation of every block
# =============================================================================

PYTHON   ?= python3
JOBS     ?= $(shell nproc)
BUILD    ?= $(CURDIR)/build

# -----------------------------------------------------------------------------
# Blocks
# -----------------------------------------------------------------------------

# BLOCK on the command line picks the blocks of a target
BLOCKS    := scu lockstep foc
BLOCK     ?= $(BLOCKS)

# make ci runs only the blocks whose RTL, tests and proofs are in place
CI_BLOCKS := scu lockstep foc

# Shipped builds, one value per parameter of scripts/block.sh
scu_BUILDS      := 18-1-1-1 18-0-1-1 18-1-0-1 18-1-1-0 18-0-0-1 18-0-1-0 18-1-0-0 18-0-0-0 \
                   10-1-1-1 16-1-1-1 24-1-1-1
lockstep_BUILDS := 2-64-12 1-32-4 4-64-12
foc_BUILDS      := 12 10 16

# pytest selections
scu_TESTS       := $(filter-out dv/tests/test_ls_% dv/tests/test_foc_%,$(wildcard dv/tests/test_*.py)) dv/unit/atan2
lockstep_TESTS  := $(wildcard dv/tests/test_ls_*.py) $(wildcard dv/unit/lockstep)
foc_TESTS       := $(wildcard dv/tests/test_foc_*.py) $(wildcard dv/unit/foc)

unknown := $(filter-out $(BLOCKS),$(BLOCK))
ifneq ($(unknown),)
  $(error unknown block $(unknown), the blocks are $(BLOCKS))
endif
ifeq ($(strip $(BLOCK)),)
  $(error BLOCK names no block)
endif

# Targets that exist for some blocks only take those by default, and fail
# when another block is named on the command line
ifeq ($(origin BLOCK),file)
  only = $(filter $(1),$(BLOCK))
else
  only = $(if $(filter-out $(1),$(BLOCK)),$(error $@: nothing to run for $(filter-out $(1),$(BLOCK))),$(BLOCK))
endif

export TKS_BUILD := $(BUILD)
export JOBS

# Every Verilator build shares one compiler cache, so the runtime library and
# unchanged model files are compiled once per run.
export CCACHE_DIR ?= $(BUILD)/ccache

.PHONY: all ci lint elab test coverage latency formal mutants synth pnr gls model clean

all: ci

# The coverage target runs the whole test suite with coverage on, so it
# stands in for test here and the suite runs once.
ci:
	$(MAKE) BLOCK="$(CI_BLOCKS)" lint elab coverage
	$(MAKE) BLOCK=scu latency
	$(MAKE) BLOCK="$(CI_BLOCKS)" formal mutants

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------

# The format check and the lint builds all run before the target fails
lint:
	@status=0; \
	$(foreach block,$(BLOCK),scripts/format_check.sh $(block) || status=1;) \
	printf '%s\n' $(foreach block,$(BLOCK),$(addprefix $(block):,$($(block)_BUILDS))) | \
	  xargs -P $(JOBS) -n 1 scripts/lint.sh || status=1; \
	exit $$status

elab:
	@printf '%s\n' $(foreach block,$(BLOCK),$(addprefix $(block):,$($(block)_BUILDS))) | \
	  xargs -P $(JOBS) -n 1 scripts/elab.sh

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

test:
	@set -e; $(foreach block,$(BLOCK),scripts/test.sh $(block) $($(block)_TESTS);)

coverage:
	@set -e; $(foreach block,$(BLOCK),scripts/coverage.sh $(block) $($(block)_TESTS);)

# Worst trip latency of each path, from the logs of the last simulation run
latency:
	@set -e; $(foreach block,$(call only,scu),$(PYTHON) scripts/latency_report.py $(BUILD);)

# -----------------------------------------------------------------------------
# Formal and mutation
# -----------------------------------------------------------------------------

formal:
	@set -e; $(foreach block,$(BLOCK),scripts/formal.sh $(block);)

mutants:
	@set -e; $(foreach block,$(BLOCK),$(PYTHON) scripts/mutants.py run --block $(block); \
	  scripts/equiv.sh --block $(block);)

# -----------------------------------------------------------------------------
# Implementation
# -----------------------------------------------------------------------------

# Every block is synthesized or laid out, also after one of them has failed,
# and the target fails at the end if any did
synth:
	@failed=""; \
	$(foreach block,$(BLOCK),scripts/synth.sh $(block) || failed="$$failed $(block)";) \
	if [ -n "$$failed" ]; then echo "synth: failed for$$failed" >&2; exit 1; fi

# Layout and gate-level run, slow, so they stay out of ci. SIGNOFF=1 redoes
# only the signoff timing of finished layouts and keeps their flow results.
pnr:
	@failed=""; \
	$(foreach block,$(call only,scu lockstep foc),scripts/pnr.sh $(block) $(if $(SIGNOFF),--signoff) || \
	  failed="$$failed $(block)";) \
	if [ -n "$$failed" ]; then echo "pnr: failed for$$failed" >&2; exit 1; fi

gls:
	@set -e; $(foreach block,$(call only,scu lockstep foc),scripts/gls.sh $(block);)

# -----------------------------------------------------------------------------
# Models
# -----------------------------------------------------------------------------

model:
	scripts/model.sh

clean:
	rm -rf $(BUILD)
