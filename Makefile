# ============================================================================
# Makefile : lint, elaboration, test and sign-off targets
# ============================================================================

SHELL := /bin/bash
JOBS  ?= $(shell nproc)
MUTANT_JOBS ?= $(JOBS)

# Top, build and parameter set (full or reduced) of the sign-off targets
TOP   ?= mrx_top
BUILD ?= large
SIZE  ?= full

# Design tops checked by lint and elab
TOPS  ?= mrx_top mrx_ctl mrx_fe mrx_sync mrx_cp mrx_fft mrx_map mrx_ls mrx_tfit mrx_ffit mrx_eq mrx_llr

# ----------------------------------------------------------------------------
# Per-landing checks
# ----------------------------------------------------------------------------
.PHONY: ci lint elab test test-long coverage mutants durations formal formal-ci synth pnr gls clean

# Every proof of dv/formal, so that make ci runs the same set as make formal.
# The longest proofs are listed first, so that they start first.
FORMAL_CI := mrx_cp_window_once mrx_cp_window_bmc mrx_ffit_ml_banks_bmc \
             mrx_fe_axis_cover mrx_ffit_ml_banks_cover mrx_fe_axis mrx_cp_window_cover \
             mrx_fft_slots_ownership mrx_fifo_once mrx_fft_slots_cover \
             mrx_fft_slots_order mrx_fft_slots_bound

# Lint, elab, test, proofs and mutants run side by side, and the coverage
# check reads the data that test leaves. Proofs and mutants run at the nice
# of the test workers, because at a lower priority they would wait for the
# tests, and on two cores the longest proof would then run alone at the end.
ci:
	$(MAKE) --no-print-directory -j5 --output-sync=target lint elab test formal-ci mutants \
	  MUTANT_NICE="nice -n 5" MUTANT_JOBS=$$(( ($(JOBS) + 1) / 2 )) \
	  FORMAL_NICE="nice -n 5" FORMAL_JOBS=$$(( ($(JOBS) + 3) / 4 ))
	$(MAKE) --no-print-directory coverage

lint:
	scripts/lint.sh $(TOPS)

elab:
	scripts/elab.sh $(TOPS)

# Tests are handed out one at a time, in the order dv/conftest.py sets
PYTEST := python3 -m pytest -q -rfEX --durations=25 -n $(JOBS) --maxschedchunk=1

# Unit models carry line and branch coverage and the mrx_top models do not.
# Every run leaves its data under build/coverage for make coverage.
test:
	rm -rf build/coverage/dat build/coverage/points
	MRX_COVERAGE=units MRX_COVERAGE_DIR=$(CURDIR)/build/coverage $(PYTEST) -m "not long" dv

test-long:
	$(PYTEST) -m long dv

coverage:
	python3 scripts/coverage.py

mutants:
	$(MUTANT_NICE) python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)

# Wall times of the last make test, the order data of dv/conftest.py
durations:
	{ printf '# %s\n' "$$(printf '=%.0s' {1..76})" \
	    "test_durations.tsv : wall time of each test in seconds" \
	    "$$(printf '=%.0s' {1..76})" \
	    "Written by make durations from build/test_durations.tsv, which" \
	    "dv/conftest.py leaves after every pytest run of dv/."; \
	  sort -t "$$(printf '\t')" -k2 build/test_durations.tsv; } > dv/test_durations.tsv

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
formal:
	FORMAL_JOBS=$(or $(FORMAL_JOBS),$(JOBS)) $(FORMAL_NICE) scripts/formal.sh

formal-ci:
	FORMAL_JOBS=$(or $(FORMAL_JOBS),$(JOBS)) $(FORMAL_NICE) scripts/formal.sh $(FORMAL_CI)

# ----------------------------------------------------------------------------
# Sign-off, outside the per-landing checks
# ----------------------------------------------------------------------------
synth:
	scripts/synth.sh $(TOP) $(BUILD) $(SIZE)

pnr:
	scripts/pnr.sh $(TOP) $(BUILD) $(SIZE)

gls:
	scripts/gls.sh $(TOP) $(BUILD) $(SIZE)

clean:
	rm -rf build
