# =============================================================================
# Makefile : lint, test, elab, formal, mutants, synth
# =============================================================================

SHELL   := /bin/bash
BUILDS  := rtl/fzo.f rtl/fzo_sts48.f rtl/fzo_sts24.f rtl/fzo_sts12.f rtl/fzo_lo0.f rtl/fzo_dcc0.f
export TMPDIR ?= /tmp

.PHONY: all ci lint test elab formal mutants mutants-draw synth clean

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
# Proofs and synthesis run under their own targets. The tests start at once;
# lint and elab, then the mutants, run beside them at lower priorities and
# fill the cores that the last long tests leave idle.
ci:
	@mkdir -p build; \
	  ( nice -n 5 $(MAKE) --no-print-directory lint > build/lint.log 2>&1; \
	    echo $$? > build/lint.rc; \
	    nice -n 5 $(MAKE) --no-print-directory elab > build/elab.log 2>&1; \
	    echo $$? > build/elab.rc ) & \
	  ( nice -n 15 $(MAKE) --no-print-directory mutants > build/mutants.log 2>&1; \
	    echo $$? > build/mutants.rc ) & \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory test 2>&1 | tee build/test.log; \
	  test_rc=$${PIPESTATUS[0]}; \
	  echo "test target: $$(( $$(date +%s) - start )) s"; \
	  wait; \
	  cat build/lint.log build/elab.log build/mutants.log; \
	  echo "lint rc $$(cat build/lint.rc), elab rc $$(cat build/elab.rc), test rc $$test_rc, mutants rc $$(cat build/mutants.rc), $$(( $$(date +%s) - start )) s in all"; \
	  echo "tests: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/test.log | tail -n 1)"; \
	  exit $$(( test_rc || $$(cat build/lint.rc) || $$(cat build/elab.rc) || $$(cat build/mutants.rc) ))
