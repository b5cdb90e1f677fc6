# Pamplona-VLC build and checks

BUILDS      := 0 1
TOP         := pvl_top
RTL_LIST    := rtl/pvl.f
MACRO_LIST  := dv/ram_models.f
JOBS        ?= $(shell nproc)

# Checks run by continuous integration
.PHONY: all ci tools-check lint lint-verilator lint-slang lint-chains test elab mutants mutants-draw coverage coverage-full formal clean

all: ci

ci: tools-check lint test elab coverage formal mutants

include tools/tools.mk

# Netlist simulation and equivalence of one unit, not run by continuous integration:
#   make netlist-sim UNIT=pvl_sco TEST=sco_loop
#   make equiv UNIT=pvl_sco
# The recipes are in tools/tools.mk and tools/README.rst describes them.

# Lint both builds with Verilator and slang, and hold every RTL file to 24-bit carry chains and
# products
lint: lint-verilator lint-slang lint-chains

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator ACO_BUILD=$$build"; \
	  verilator --lint-only -Wall -Irtl lint/verilator.vlt -F $(RTL_LIST) -F $(MACRO_LIST) \
	    --top-module $(TOP) -GACO_BUILD=$$build || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang ACO_BUILD=$$build"; \
	  slang --quiet -Irtl -F $(RTL_LIST) -F $(MACRO_LIST) --top $(TOP) -G ACO_BUILD=$$build \
	    -Wextra -Werror || exit 1; \
	done

# Hold every adder, compare and product of the RTL to 24 bits
lint-chains:
	python3 scripts/add_chain_audit.py

# Cross-check the reference model with NumPy and SciPy, then run the unit and top-level tests
test:
	python3 dv/model/check_model.py
	python3 dv/run_tests.py --jobs $(JOBS)

# Apply the mutant table to copies of the RTL and run each against its test
mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS)

# Line, branch and cover-point coverage of both builds in Verilator, from the tests of
# dv/coverage/ci_tests.list and dv/coverage/ci_extra.list or, for coverage-full, from every test
coverage:
	python3 dv/coverage/run_coverage.py --jobs $(JOBS)

coverage-full:
	python3 dv/coverage/run_coverage.py --jobs $(JOBS) --all

# Run the SymbiYosys proofs under formal/; a proof that does not pass fails, unless it fails only on assertions that its known-issues line matches
formal:
	python3 formal/run_formal.py --jobs $(JOBS)

# Budget the unit ports that have logic on both sides, from the block netlists of make synth;
# not run by continuous integration
.PHONY: port-splits
port-splits:
	python3 scripts/gen_port_splits.py $(foreach build,$(BUILDS),$(SYNTH_DIR)/aco$(build)/$(TOP).v)

# Project the frame-start share of the model's fit with the short preamble as a fourth symbol; not
# run by continuous integration
.PHONY: project-preamble
project-preamble:
	python3 dv/model/check_preamble_fit.py

clean:
	rm -rf build
