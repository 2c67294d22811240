# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
SEED       ?= 1
JOBS       ?= $(shell nproc)
RTL_F      := rtl/bdl.f
TOP        := bdl_ecp_top
PNR_TOP    := bdl_ecp_pnr
PNR_SRC    := syn/bdl_ecp_pnr.sv

VERILATOR  ?= verilator
SLANG      ?= slang

include tools/flow.mk

.PHONY: all lint test elab coverage formal mutants synth synth-mul pnr model clean \
        sim-build sim-run elab-run tools-check synth-run

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: every shipped build with Verilator and slang
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) $(PNR_SRC) --top-module $(PNR_TOP)
	$(SLANG) -q -f $(RTL_F) --top $(TOP)
	$(SLANG) -q -f $(RTL_F) $(PNR_SRC) --top $(PNR_TOP)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	python3 scripts/run_tests.py --list dv/tests.txt --known dv/known_issues.txt \
	  --build $(BUILD)/test --jobs $(JOBS) $(if $(ONLY),--only $(ONLY))

# ----------------------------------------------------------------------------
# Elaboration check by the synthesis tool
# ----------------------------------------------------------------------------
elab: elab-run

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
synth-mul:
	$(MAKE) -s synth-run SYN_TOP=bdl_mont_mul SYN_F=syn/bdl_mont_mul.f \
	  SYN_SDC=syn/bdl_mont_mul.sdc SYN_OUT=$(BUILD)/synth/bdl_mont_mul

# ----------------------------------------------------------------------------
# Targets not yet provided fail rather than pass
# ----------------------------------------------------------------------------
coverage formal mutants synth pnr model:
	@echo "make $@: not provided in this release (see the known issues in README.md)"
	@exit 1

clean:
	rm -rf $(BUILD)
