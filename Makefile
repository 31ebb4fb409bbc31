# =============================================================================
# Makefile : lint, test, elab, formal, mutants, synth
# =============================================================================

SHELL   := /bin/bash
BUILDS  := rtl/fzo.f rtl/fzo_sts48.f rtl/fzo_lo0.f rtl/fzo_dcc0.f
export TMPDIR ?= /tmp

.PHONY: all ci lint test elab formal mutants mutants-draw synth clean

all: lint test elab

# ---- lint ------------------------------------------------------------------
lint:
	@set -e; for f in $(BUILDS); do \
	  echo "verilator -Wall $$f"; \
	  verilator --lint-only -Wall --quiet-stats rtl/lint/waivers.vlt -f $$f --top-module fzo_top; \
	  echo "slang $$f"; \
	  slang -q --top fzo_top -f $$f; \
	done; echo "lint passed on $(words $(BUILDS)) builds"

# ---- test ------------------------------------------------------------------
test:
	@python3 scripts/run_tests.py $(if $(FILTER),--filter '$(FILTER)')

# ---- elab ------------------------------------------------------------------
elab:
	@bash scripts/elab.sh $(BUILDS)

# ---- formal ----------------------------------------------------------------
formal:
	@bash scripts/formal.sh

# ---- mutants ---------------------------------------------------------------
mutants:
	@python3 scripts/mutants.py run

mutants-draw:
	@python3 scripts/mutants.py draw $(UNIT)

# ---- synth (outside CI) ----------------------------------------------------
synth:
	@bash scripts/synth.sh $(or $(UNIT),fzo_top) $(or $(STS_NUM),192)

clean:
	rm -rf build

# ---- CI: the README's test command ------------------------------------------
# Proofs run under their own target until every unit runs at the top level.
# The mutants run beside the tests at a lower priority and fill the cores that
# the last long tests leave idle.
ci:
	@$(MAKE) --no-print-directory lint
	@$(MAKE) --no-print-directory elab
	@mkdir -p build; \
	  ( nice -n 15 $(MAKE) --no-print-directory mutants > build/mutants.log 2>&1; \
	    echo $$? > build/mutants.rc ) & \
	  $(MAKE) --no-print-directory test; test_rc=$$?; \
	  wait; cat build/mutants.log; \
	  exit $$(( test_rc || $$(cat build/mutants.rc) ))
