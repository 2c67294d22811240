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

.PHONY: all lint test elab coverage formal mutants synth synth-mul pnr clean \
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
# Formal proofs (SymbiYosys); each property also runs as SVA in make test
# ----------------------------------------------------------------------------
FORMAL_JOBS := slot_iso

formal:
	@for job in $(FORMAL_JOBS); do \
	  rm -rf $(BUILD)/formal/$$job; mkdir -p $(BUILD)/formal; \
	  (cd dv/formal && sby -f $$job.sby -d $(CURDIR)/$(BUILD)/formal/$$job) > $(BUILD)/formal/$$job.log 2>&1; \
	  grep -q "DONE (PASS" $(BUILD)/formal/$$job.log || { tail -20 $(BUILD)/formal/$$job.log; echo "formal: $$job not proved"; exit 1; }; \
	  echo "formal: $$job proved"; \
	done

# ----------------------------------------------------------------------------
# Mutants: the table of dv/mutants/table.tsv against its tests
# ----------------------------------------------------------------------------
mutants:
	python3 scripts/mutants.py run

# ----------------------------------------------------------------------------
# Targets not yet provided fail rather than pass
# ----------------------------------------------------------------------------
coverage synth pnr:
	@echo "make $@: not provided in this release (see the known issues in README.md)"
	@exit 1

clean:
	rm -rf $(BUILD)
