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
	@if [ -n "$(SYN_UNIT_SDC)" ]; then $(MAKE) -s --no-print-directory synth-units; fi

# Reports estimate every wire from the area of the whole netlist. Each unit
# of the top is therefore timed again alone, as written in the netlist, so
# that the wires inside it follow its own area, as in a run of the unit
# alone. The units run side by side, JOBS at a time.
synth-units:
	@rm -rf $(SYN_OUT)/units
	@mkdir -p $(SYN_OUT)/units
	@python3 tools/syn_report.py --top $(SYN_TOP) --list-units $(SYN_OUT)/synth.log > $(SYN_OUT)/units/list.txt
	@xargs -a $(SYN_OUT)/units/list.txt -d '\n' -P $(JOBS) -I{} sh -c \
	  '$(GATESYN) tools/time_unit.tcl "$$0" "$$1" "$$2" > "$$3/$$1.log" 2>&1 \
	   || { tail -5 "$$3/$$1.log"; echo "synth: timing of $$1 alone failed"; exit 255; }' \
	  $(SYN_OUT)/$(SYN_TOP).v {} $(SYN_UNIT_SDC) $(SYN_OUT)/units

# ----------------------------------------------------------------------------
# Gate-level tests
# ----------------------------------------------------------------------------
# The netlist runs from unknown values with the PDK's cell models, timing
# paths and checks off, and the SRAM macros' functional models.
GATE_CELLS   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_SRAMS   := $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_*.v)
GATE_OBJ     := $(BUILD)/gate
GATE_THREADS ?= 2
GATE_SOURCES  = -f $(GATE_F) $(GATE_NETLIST) -v $(GATE_CELLS)/sg13g2_stdcell.v \
                -v $(GATE_CELLS)/sg13g2_udp.v $(addprefix -v ,$(GATE_SRAMS)) \
                -nospecify -DFUNCTIONAL --top $(GATE_TOP)

gate-sim:
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth-pnr"; exit 1; }
	@test -n "$(GATE_SRAMS)" || { echo "gate: no SRAM macro models under PDK_ROOT"; exit 1; }
	@test -f $(GATE_CELLS)/sg13g2_stdcell.v || { echo "gate: no cell models under PDK_ROOT"; exit 1; }
	@rm -rf $(GATE_OBJ)
	@mkdir -p $(GATE_OBJ)
	@start=$$(date +%s); \
	  $(POPPY) sim --lint-only $(GATE_SOURCES) --cache $(GATE_OBJ)/obj > $(GATE_OBJ)/build.log 2>&1 \
	    || { tail -20 $(GATE_OBJ)/build.log; echo "gate: netlist image did not build"; exit 1; }; \
	  echo "gate: image built in $$(( $$(date +%s) - start )) s"
	@failed=0; \
	for test in $(GATE_TESTS); do \
	  start=$$(date +%s); \
	  $(POPPY) sim $(GATE_SOURCES) --seed $(SEED) --threads $(GATE_THREADS) --cache $(GATE_OBJ)/obj \
	    +seed=$(SEED) +test=$$test > $(GATE_OBJ)/$$test.log 2>&1; \
	  code=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$code -eq 0 ] && grep -q "^PASS $(GATE_TOP) $$test$$" $(GATE_OBJ)/$$test.log; then \
	    echo "gate: $$test passed in $$seconds s"; \
	    grep "^MEASURED" $(GATE_OBJ)/$$test.log | sed 's/^/gate:   /'; \
	  else \
	    grep -v warning $(GATE_OBJ)/$$test.log | tail -20; \
	    echo "gate: $$test FAILED (exit $$code) after $$seconds s"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# ----------------------------------------------------------------------------
# Layout of one unit
# ----------------------------------------------------------------------------
# pnr-synth synthesizes the unit with a late derate, pnr-layout hands the
# netlist and the SDC to the stock flow as its synthesis results (make -o
# keeps the flow from synthesizing again), pnr-equiv proves the routed
# netlist against the RTL.
LAYPNR_EXE   ?= $(shell command -v $(LAYPNR))
PNR_CORES    ?= 4
PNR_DERATE   ?= 1.30
PNR_OUT       = $(CURDIR)/$(BUILD)/pnr/$(PNR_UNIT)
PNR_RESULTS   = $(PNR_OUT)/flow/results/ihp-sg13g2/$(PNR_UNIT)/base
PNR_PLATFORM  = $(FLOW_HOME)/platforms/ihp-sg13g2

pnr-synth:
	@test -n "$(PNR_UNIT_TOP)" || { echo "pnr: unknown unit '$(PNR_UNIT)'"; exit 1; }
	@rm -rf $(PNR_OUT)/synth; mkdir -p $(PNR_OUT)/synth
	@{ git rev-parse HEAD; git status --porcelain -- rtl syn pnr | sed 's/^/modified: /'; } > $(PNR_OUT)/commit.txt
	TMPDIR=/tmp SYN_THREADS=$(PNR_CORES) $(GATESYN) tools/synth_unit.tcl $(CURDIR) $(PNR_UNIT_TOP) $(RTL_F) \
	  pnr/constraint.sdc $(PNR_OUT)/synth $(PNR_DERATE) $(PNR_UNIT_PARAMS) > $(PNR_OUT)/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_OUT)/synth/synth.log; exit 1; }
	@grep "^worst slack" $(PNR_OUT)/synth/synth.log || { echo "pnr: no timing in the synthesis log"; exit 1; }

pnr-layout:
	@test -x "$(LAYPNR_EXE)" || { echo "pnr: router not found"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_OUT)/flow; mkdir -p $(PNR_RESULTS)
	cp $(PNR_OUT)/synth/$(PNR_UNIT_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp pnr/constraint.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_OUT)/flow && env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(PNR_OUT)/flow OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) \
	  PNR_UNIT=$(PNR_UNIT) PNR_UNIT_TOP=$(PNR_UNIT_TOP) PNR_DIR=$(CURDIR)/pnr \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc > $(PNR_OUT)/layout.log 2>&1 \
	  || { tail -30 $(PNR_OUT)/layout.log; exit 1; }

# The checker refuses inputs in its working folder, so they go one folder
# below it. The result is kept as status.txt for the layout report.
PNR_EQ        = $(PNR_OUT)/eq
PNR_STD_LIB   = $(PNR_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
PNR_SRAM_LIBS = $(sort $(wildcard $(PNR_PLATFORM)/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib))
PNR_EQ_WALL  ?= 3600
PNR_EQ_LIBS   = $(foreach lib,$(PNR_STD_LIB) $(PNR_SRAM_LIBS),'$(lib)')
comma        := ,
empty        :=
space        := $(empty) $(empty)

pnr-equiv:
	@rm -rf $(PNR_EQ); mkdir -p $(PNR_EQ)/in
	@test -f $(PNR_RESULTS)/6_final.v || { echo "pnr: no routed netlist"; echo "exit 5" > $(PNR_EQ)/status.txt; exit 1; }
	TMPDIR=/tmp $(GATESYN) ref --top $(PNR_UNIT_TOP) --lib $(PNR_STD_LIB) $(addprefix --lib ,$(PNR_SRAM_LIBS)) \
	  $(addprefix -G ,$(PNR_UNIT_PARAMS)) -o $(PNR_EQ)/in/ref.v -f $(RTL_F) > $(PNR_EQ)/ref.log 2>&1 \
	  || { cat $(PNR_EQ)/ref.log; exit 1; }
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/net.v
	cp -r $(PNR_OUT)/synth/stages $(PNR_EQ)/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(PNR_UNIT_TOP)'"; \
	   echo "verilog_design2_top: '$(PNR_UNIT_TOP)'"; \
	   echo "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(PNR_EQ_LIBS)))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   if grep -q "input clk_i" $(PNR_EQ)/in/net.v; then echo "clock: ['clk_i']"; else echo "clock: []"; fi; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(PNR_CORES)"; \
	   echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eqcheck.log"; } > $(PNR_EQ)/job.yaml
	cd $(PNR_EQ) && $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	  echo "exit $$status" > status.txt; tail -5 run.log; exit $$status
