# ============================================================================
# Makefile
# Build, lint, test and implementation targets
# ============================================================================

PYTHON      ?= python3
BUILD       ?= build
VENV        ?= build/venv
TOP         := ofg_top
INCDIR      := rtl/include
SHIP_FLIST  := rtl/ofg_top.f
MACRO_FLIST := rtl/ofg_macros_tb.f

.PHONY: ci lint lint-verilator lint-slang lint-verilator-macros lint-verilator-plain \
        lint-slang-macros lint-slang-plain test coverage formal swap capacity elab mutants model synth pnr gls clean

# installs the pinned Python packages into VENV while lint and elab run
ci:
	python3 dv/ci.py --venv $(VENV)

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

# four lint passes in parallel
lint:
	$(MAKE) --no-print-directory --jobs=4 --keep-going --output-sync=target \
	  lint-verilator lint-slang

lint-verilator: lint-verilator-macros lint-verilator-plain

lint-slang: lint-slang-macros lint-slang-plain

# The macro path is what synthesis maps and what the tests run. The plain
# arrays are linted too, because synthesis still reads them for array sizes.
lint-verilator-macros:
	verilator --lint-only -Wall -I$(INCDIR) -DOFG_SYN_MACROS -f $(SHIP_FLIST) -f $(MACRO_FLIST) \
	  --top-module $(TOP)

lint-verilator-plain:
	verilator --lint-only -Wall -I$(INCDIR) -f $(SHIP_FLIST) --top-module $(TOP)

lint-slang-macros:
	slang -I$(INCDIR) -DOFG_SYN_MACROS -f $(SHIP_FLIST) -f $(MACRO_FLIST) --top $(TOP) \
	  -Wextra -Werror --error-limit 50 -q

lint-slang-plain:
	slang -I$(INCDIR) -f $(SHIP_FLIST) --top $(TOP) -Wextra -Werror --error-limit 50 -q

# ----------------------------------------------------------------------------
# Simulation and proofs
# ----------------------------------------------------------------------------

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/test

# Instrumented simulation runs about half again as long, so coverage builds and
# runs every suite apart from make test. A failing test is reported by make test,
# and only the checks of the merged data count here.
coverage:
	-$(PYTHON) dv/run_tests.py --build $(BUILD)/coverage --coverage
	$(PYTHON) dv/coverage/check_coverage.py --data $(BUILD)/coverage --out $(BUILD)/coverage/report

# small-size proofs with SymbiYosys, one PASS or FAIL line per proof
formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal

# 1,000 commits under line-rate load, outside the CI time budget
swap:
	OFG_SWAP_COMMITS=1000 OFG_SWAP_TIMEOUT_MS=400 $(PYTHON) dv/run_tests.py \
	  --build $(BUILD)/swap --only top --module test_swap_safety --timeout 7200

# key map refusals and moves of the model over random key sets, outside CI
capacity:
	$(PYTHON) dv/unit/ist/map_capacity.py --sets 10000 --jobs 2

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants

model:
	bash dv/murphi/run_models.sh $(BUILD)/model

# ----------------------------------------------------------------------------
# Implementation
# ----------------------------------------------------------------------------

synth:
	mkdir -p $(BUILD)/synth
	bash syn/synth.sh $(BUILD)/synth

pnr:
	bash syn/pnr.sh $(BUILD)/pnr

# gate-level reset checks and smoke test, a release check outside CI
gls:
	$(PYTHON) dv/gls/run_gls.py --build $(BUILD)/gls

clean:
	rm -rf $(BUILD)
