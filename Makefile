# ============================================================================
# Makefile : lint, elaboration, test and sign-off targets
# ============================================================================

SHELL := /bin/bash
JOBS  ?= $(shell nproc)

# Top and build of the sign-off targets
TOP   ?= mrx_top
BUILD ?= large

# Design tops checked by lint and elab
TOPS  ?= mrx_top mrx_ctl mrx_fe mrx_sync mrx_cp mrx_fft mrx_map mrx_ls mrx_tfit mrx_ffit mrx_eq mrx_llr

# ----------------------------------------------------------------------------
# Per-landing checks
# ----------------------------------------------------------------------------
.PHONY: ci lint elab test test-long mutants formal synth pnr gls clean

ci: lint elab test mutants

lint:
	scripts/lint.sh $(TOPS)

elab:
	scripts/elab.sh $(TOPS)

# Tests are handed out one at a time, in the order dv/conftest.py sets
PYTEST := python3 -m pytest -q -rfEX --durations=25 -n $(JOBS) --maxschedchunk=1

test:
	$(PYTEST) -m "not long" dv

test-long:
	$(PYTEST) -m long dv

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
formal:
	scripts/formal.sh

# ----------------------------------------------------------------------------
# Sign-off, outside the per-landing checks
# ----------------------------------------------------------------------------
synth:
	scripts/synth.sh $(TOP) $(BUILD)

pnr:
	scripts/pnr.sh $(TOP) $(BUILD)

gls:
	scripts/gls.sh $(TOP) $(BUILD)

clean:
	rm -rf build
