# =============================================================================
# Makefile : CI targets, full regression, synthesis and layout
# =============================================================================

SHELL   := /bin/bash
BUILDS  := rtl/fzo.f rtl/fzo_sts48.f rtl/fzo_sts24.f rtl/fzo_sts12.f rtl/fzo_lo0.f rtl/fzo_dcc0.f
export TMPDIR ?= /tmp

TIER    ?= ci

.PHONY: all ci regress lint test elab coverage formal mutants mutants-draw synth pnr clean

all: lint test elab

# ---- lint ------------------------------------------------------------------
lint:
	@bash scripts/lint.sh $(BUILDS)

# ---- test: the CI lists, or every list with TIER=regress --------------------
test:
	@python3 scripts/run_tests.py --tier $(TIER) $(if $(FILTER),--filter '$(FILTER)')

# ---- elab ------------------------------------------------------------------
elab:
	@bash scripts/elab.sh $(BUILDS)

# ---- coverage: reads the files of the last test run, of either tier --------
coverage:
	@python3 scripts/coverage.py

# ---- formal ----------------------------------------------------------------
formal:
	@bash scripts/formal.sh

# ---- mutants ---------------------------------------------------------------
mutants:
	@python3 scripts/mutants.py run --tier $(TIER)

mutants-draw:
	@python3 scripts/mutants.py draw $(UNIT)

# ---- synth (outside CI) ----------------------------------------------------
synth:
	@bash scripts/synth.sh $(or $(UNIT),fzo_top) $(or $(STS_NUM),192)

# ---- pnr (outside CI): every unit, or one, laid out to detailed route -------
pnr:
	@bash scripts/pnr.sh $(UNIT) $(if $(UNIT),$(STS_NUM))

clean:
	rm -rf build

# ---- CI: the README's test command, and the full regression ----------------
ci:
	@bash scripts/ci.sh ci

regress:
	@bash scripts/ci.sh regress
