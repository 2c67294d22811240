# ============================================================================
# flow.mk : simulator and synthesis tool commands
# ============================================================================

POPPY       ?= poppy
GATESYN     ?= gatesyn
EQCHECK     ?= eqcheck
LAYPNR      ?= laypnr

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# sim-build checks that the test image elaborates; sim-run compiles and runs
# it, reusing the cache of sim-build.
sim-build:
	@mkdir -p $(TEST_OBJ)
	$(POPPY) sim --lint-only -f $(TEST_F) --top $(TEST_TOP) --cache $(TEST_OBJ)

sim-run:
	$(POPPY) sim -f $(TEST_F) --top $(TEST_TOP) --seed $(SEED) --cache $(TEST_OBJ) +seed=$(SEED) $(TEST_ARGS)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Chip rules refuse latches, combinational loops, undriven and multiply
# driven nets.
# The SRAM macros' own models are read as trusted files.
SRAM_MODELS := $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_*.v)

elab-run:
	@test -n "$(SRAM_MODELS)" || { echo "elab: no SRAM macro models under PDK_ROOT"; exit 1; }
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches $(addprefix --ours ,$(SRAM_MODELS)) -f $(RTL_F)
	$(GATESYN) lint --top $(PNR_TOP) --rules chip --no-latches $(addprefix --ours ,$(SRAM_MODELS)) -f $(RTL_F) $(PNR_SRC)

# ----------------------------------------------------------------------------
# Tool presence
# ----------------------------------------------------------------------------
tools-check:
	@for tool in $(POPPY) $(GATESYN); do \
	  command -v $$tool >/dev/null || { echo "tools-check: $$tool not found"; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The log must hold the timing report, and the constraints must run without a
# warning: a command that the tool cannot run is dropped with a warning only.
synth-run:
	@mkdir -p $(SYN_OUT)
	set -o pipefail; SYN_THREADS=$(JOBS) $(if $(SYN_MARGIN),SYN_MARGIN=$(SYN_MARGIN)) $(GATESYN) tools/synth.tcl $(CURDIR) $(SYN_TOP) $(SYN_F) $(SYN_SDC) $(SYN_OUT) "$(SYN_KEEP)" 2>&1 | tee $(SYN_OUT)/synth.log
	@grep -q "^worst slack" $(SYN_OUT)/synth.log || { echo "synth: no timing report in the log"; exit 1; }
	@! grep "^Warning: \[SDC-\|^Note: \[SDC-006\]" $(SYN_OUT)/synth.log || { echo "synth: the constraints gave warnings"; exit 1; }
