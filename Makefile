# =============================================================================
# Makefile : lint, test, elab, coverage, formal, mutants, synth
# =============================================================================

SHELL   := /bin/bash
BUILDS  := rtl/fzo.f rtl/fzo_sts48.f rtl/fzo_sts24.f rtl/fzo_sts12.f rtl/fzo_lo0.f rtl/fzo_dcc0.f
export TMPDIR ?= /tmp

.PHONY: all ci lint test elab coverage formal mutants mutants-draw synth clean

all: lint test elab

# ---- lint ------------------------------------------------------------------
lint:
	@bash scripts/lint.sh $(BUILDS)

# ---- test ------------------------------------------------------------------
test:
	@python3 scripts/run_tests.py $(if $(FILTER),--filter '$(FILTER)')

# ---- elab ------------------------------------------------------------------
elab:
	@bash scripts/elab.sh $(BUILDS)

# ---- coverage: reads the files of the last test run ------------------------
coverage:
	@python3 scripts/coverage.py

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
# The tests start at once. Lint and elab, and the proofs, run beside them at a
# lower priority and fill the cores that the builds and the last long tests
# leave idle. Coverage reads the test run's files when it ends. The mutants
# then rebuild the benches from the tests' compiler cache on every core,
# because beside the tests at a low priority their runs were starved past
# their time-outs.
CI_TARGETS := lint elab test coverage formal mutants

ci:
	@mkdir -p build; rm -f $(CI_TARGETS:%=build/%.rc); start=$$(date +%s); \
	  cores=$$(nproc); \
	  ( nice -n 5 $(MAKE) --no-print-directory lint > build/lint.log 2>&1; \
	    echo $$? > build/lint.rc; \
	    nice -n 5 $(MAKE) --no-print-directory elab > build/elab.log 2>&1; \
	    echo $$? > build/elab.rc ) & \
	  ( nice -n 5 $(MAKE) --no-print-directory formal > build/formal.log 2>&1; \
	    echo $$? > build/formal.rc ) & \
	  $(MAKE) --no-print-directory test 2>&1 | tee build/test.log; \
	  echo $${PIPESTATUS[0]} > build/test.rc; \
	  echo "test target: $$(( $$(date +%s) - start )) s"; \
	  $(MAKE) --no-print-directory coverage > build/coverage.log 2>&1; \
	  echo $$? > build/coverage.rc; \
	  $(MAKE) --no-print-directory mutants > build/mutants.log 2>&1; \
	  echo $$? > build/mutants.rc; \
	  wait; \
	  for target in lint elab coverage formal mutants; do \
	    echo "---- $$target"; cat build/$$target.log; \
	  done; \
	  status=0; summary=""; \
	  for target in $(CI_TARGETS); do \
	    rc=$$(cat build/$$target.rc 2>/dev/null || echo none); \
	    summary="$$summary$$target rc $$rc, "; \
	    [ "$$rc" = 0 ] || status=1; \
	  done; \
	  echo "$$summary$$(( $$(date +%s) - start )) s in all on $$cores cores"; \
	  echo "tests: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/test.log | tail -n 1)"; \
	  exit $$status
