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

.PHONY: all check lint test elab coverage formal mutants synth synth-mul pnr clean \
        sim-build sim-run vl-build vl-run elab-run tools-check synth-run synth-units \
        pnr-unit pnr-synth pnr-layout pnr-equiv pnr-ports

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
# The longest tests, started first so that no long test is left running alone
# at the end, in the order of their times under Verilator.
LONG_TESTS := top_batch_model_ed,top_batch_model_jj,top_group_spans,top_batch_abort_area, \
              top_ped_span,top_batch_claims,top_ring_wrap,top_ped_model_ed,top_ped_model_jj, \
              top_ped_sapling,top_hard_rows,top_hard_results, \
              top_validate_invalid,top_group_claims,top_entropy_both,top_abort_hardened, \
              top_group_faults,top_varmul_torsion,top_corner_invariants,top_corner_scalars, \
              top_abort_states

test:
	python3 scripts/run_tests.py --list dv/tests.txt --known dv/known_issues.txt \
	  --build $(BUILD)/test --jobs $(JOBS) --first $(subst $(space),,$(LONG_TESTS)) \
	  $(if $(ONLY),--only $(ONLY))

# ----------------------------------------------------------------------------
# Verilator images of the tests
# ----------------------------------------------------------------------------
# Every variable without an initial value, flops and RAMs included, starts
# from a random value drawn from INIT_SEED. An unroll count of 1 broke
# tb_slot_sched.
# The unit tests run for seconds, so their images are compiled at -O0 with an
# unroll count of 4 (the ctx image took 73 s of processor time instead of
# 171 s at -O1, and its run 0.5 s instead of 0.1 s). The top-level runs take
# most of make coverage, so the top-level image unrolls loops of up to 64
# passes and is compiled at -O3, which inlines the multipliers' wide shifts.
# The image was built from a clean folder by make vl-build under taskset -c
# 6,7 with VL_JOBS=2, and three tests were run by make vl-run, one on each of
# the two cores, with the results below (wall time of the build, processor
# time of the build and of each run).
#
#   Level  Unroll  Build  Processor  group_spans  batch_model ed25519  varmul_span jubjub
#   -O1    4       267 s  450 s      427 s        103 s                36 s
#   -O3    64      441 s  821 s      302 s        71 s                 21 s
#
# A make coverage JOBS=2 under taskset -c 6,7 then took 22 min 40 s and
# 2,556 s of processor time, 680 s of it in the top-level build and 1,519 s
# in the 41 top-level runs. At the ratios above the -O1 image would have
# taken about 2,300 s in those runs and 3,100 s in all, so the longer build
# is repaid about twice over.
# Unrolling moves the line points of an unrolled combinational loop to the
# first evaluation of its block, so their counts drop to one a pass. The
# three runs above hit the same points on both images, and the merged
# figures equal those that release 1.2 gave with the -O1 image.
# An output split of 60000 built within the spread of 20000 at -O1 and ran
# the tests as fast, so 20000 stays. The largest generated file is 4.4 MB.
VL_JOBS     ?= 2
VL_OPT      ?= $(if $(filter tb_top,$(TEST_TOP)),-O3,-O0)
VL_UNROLL   ?= $(if $(filter tb_top,$(TEST_TOP)),64,4)
INIT_SEED   ?= 1
COV_FILE    ?= $(TEST_OBJ)/coverage.dat
# The Verilator runtime objects depend on the flags alone, so each build
# folder compiles them once per optimization level and copies them into the
# later images. A copy is newer than the image's makefile, so make keeps it.
VL_RUNTIME       = $(dir $(abspath $(TEST_OBJ)))vl_runtime$(VL_OPT)
VL_RUNTIME_OBJS := verilated.o verilated_cov.o verilated_covergroup.o verilated_threads.o \
                   verilated_timing.o
VL_FLAGS    := --cc --exe --main --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
               --unroll-count $(VL_UNROLL) --output-split 20000 --output-split-cfuncs 2000 \
               --coverage-line --coverage-user dv/coverage.vlt

vl-build:
	@mkdir -p $(TEST_OBJ)
	$(VERILATOR) $(VL_FLAGS) --top-module $(TEST_TOP) -Mdir $(TEST_OBJ) -f $(TEST_F)
	@cd $(TEST_OBJ) && { \
	  echo "include V$(TEST_TOP).mk"; \
	  echo "OPT_FAST = $(VL_OPT)"; \
	  echo "OPT_GLOBAL = $(VL_OPT)"; } > build.mk
	@if [ "$$(cat $(VL_RUNTIME)/flags 2>/dev/null)" = "$(VL_FLAGS) $(VL_OPT)" ]; then \
	  cp $(VL_RUNTIME)/*.o $(TEST_OBJ)/; fi
	$(MAKE) -s -C $(TEST_OBJ) -f build.mk -j$(VL_JOBS) V$(TEST_TOP)
	@if [ ! -d $(VL_RUNTIME) ]; then \
	  tmp=$(VL_RUNTIME).$$$$; mkdir -p $$tmp; \
	  for obj in $(VL_RUNTIME_OBJS); do \
	    if [ -f $(TEST_OBJ)/$$obj ]; then cp $(TEST_OBJ)/$$obj $$tmp/; fi; \
	  done; \
	  echo "$(VL_FLAGS) $(VL_OPT)" > $$tmp/flags; \
	  mv -T $$tmp $(VL_RUNTIME) 2>/dev/null || rm -rf $$tmp; fi

vl-run:
	@echo "verilator random initial state, seed $(INIT_SEED)"
	@rm -f $(COV_FILE)
	$(TEST_OBJ)/V$(TEST_TOP) +verilator+rand+reset+2 +verilator+seed+$(INIT_SEED) \
	  +verilator+coverage+file+$(COV_FILE) +seed=$(SEED) $(TEST_ARGS)

# ----------------------------------------------------------------------------
# Elaboration check by the synthesis tool
# ----------------------------------------------------------------------------
elab: elab-run

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Units whose hierarchy stays, so each is reported with its own cells
SYN_UNITS  := bdl_mont_mul bdl_frf bdl_alu bdl_pseq bdl_scalar bdl_tbuild \
              bdl_memop bdl_slot_sched bdl_comb bdl_ring bdl_axi_mgr bdl_csr \
              bdl_keyslot bdl_ucode_rom bdl_ctx bdl_hash
SYN_JOBS   ?= $(if $(filter-out 1 2 3 4 5 6,$(JOBS)),6,$(JOBS))

# One recipe for the 8-slot top, the two-slot netlist of the gate-level
# tests and the multiplier alone. The setup margin holds for the build alone
# and is removed in the reports. The units of a top are then timed again
# alone, each with the wires of its own area, as the multiplier alone is.
SYN_TOP_SDC    := syn/bdl_ecp_top.sdc
SYN_ALONE_SDC  := syn/bdl_unit.sdc
SYN_SETUP_NS   := 3.0
SYN_TOP_ARGS    = SYN_SDC=$(SYN_TOP_SDC) SYN_KEEP="$(SYN_UNITS)" SYN_MARGIN=$(SYN_SETUP_NS) \
                  SYN_UNIT_SDC=$(SYN_ALONE_SDC)

synth:
	$(MAKE) -s synth-run SYN_TOP=$(TOP) SYN_F=$(RTL_F) SYN_OUT=$(BUILD)/synth/$(TOP) \
	  $(SYN_TOP_ARGS) JOBS=$(SYN_JOBS)
	python3 tools/syn_report.py --require-met $(BUILD)/synth/$(TOP)/synth.log

synth-mul:
	$(MAKE) -s synth-run SYN_TOP=bdl_mont_mul SYN_F=syn/bdl_mont_mul.f \
	  SYN_SDC=syn/bdl_mont_mul.sdc SYN_OUT=$(BUILD)/synth/bdl_mont_mul \
	  SYN_MARGIN=$(SYN_SETUP_NS) JOBS=$(SYN_JOBS)

# ----------------------------------------------------------------------------
# Gate-level tests of the two-slot build, outside CI
# ----------------------------------------------------------------------------
.PHONY: gate gate-sim synth-pnr

GATE_F        := dv/gate/files.f
GATE_TOP      := tb_gate
GATE_TESTS    := reset commit2_ed25519 batch4 hash2 notecommit commit2_pallas varmul_pallas
GATE_SYN_JOBS ?= 4
GATE_SYN_OUT  := $(BUILD)/synth/$(PNR_TOP)
GATE_NETLIST  := $(GATE_SYN_OUT)/$(PNR_TOP).v

gate:
	@$(MAKE) -s --no-print-directory synth-pnr
	@$(MAKE) -s --no-print-directory gate-sim

# The two-slot netlist is rebuilt from the current RTL on every call, by the
# recipe of make synth. The old netlist is removed first and a failed run
# stops the target, so the tests never see a stale netlist. Its timing is
# reported but does not stop the tests.
synth-pnr:
	@rm -rf $(GATE_SYN_OUT)
	@mkdir -p $(GATE_SYN_OUT)
	@{ cat $(RTL_F); echo $(PNR_SRC); } > $(GATE_SYN_OUT)/files.f
	@echo "synth-pnr: $(PNR_TOP) with $(GATE_SYN_JOBS) threads, log in $(GATE_SYN_OUT)/synth.log"
	@start=$$(date +%s); \
	  TMPDIR=/tmp $(MAKE) -s --no-print-directory synth-run SYN_TOP=$(PNR_TOP) \
	    SYN_F=$(GATE_SYN_OUT)/files.f SYN_OUT=$(GATE_SYN_OUT) $(SYN_TOP_ARGS) \
	    JOBS=$(GATE_SYN_JOBS) > $(GATE_SYN_OUT)/run.log 2>&1 \
	    || { tail -20 $(GATE_SYN_OUT)/run.log; echo "synth-pnr: synthesis failed"; exit 1; }; \
	  echo "synth-pnr: $$(( $$(date +%s) - start )) s"
	@test -s $(GATE_NETLIST) || { echo "synth-pnr: no netlist written"; exit 1; }
	python3 tools/syn_report.py --top $(PNR_TOP) $(GATE_SYN_OUT)/synth.log

# ----------------------------------------------------------------------------
# Layout of the two-slot build, unit by unit
# ----------------------------------------------------------------------------
PNR_UNITS  ?= mul comb ctx rom bus keyslot csr sched fault rstsync glue hash
PNR_CFG    := Cfg=bdl_pkg::BDL_CFG_PNR

pnr_top_mul      := bdl_mont_mul
pnr_top_comb     := bdl_comb
pnr_top_ctx      := bdl_ctx
pnr_top_rom      := bdl_ucode_rom
pnr_top_bus      := bdl_bus
pnr_top_keyslot  := bdl_keyslot
pnr_top_csr      := bdl_csr
pnr_top_sched    := bdl_slot_sched
pnr_top_fault    := bdl_fault
pnr_top_rstsync  := bdl_rst_sync
pnr_top_glue     := bdl_glue
pnr_top_hash     := bdl_hash

pnr_params_mul   := $(PNR_CFG)
pnr_params_comb  := $(PNR_CFG)
pnr_params_ctx   := $(PNR_CFG) CtxId=0
pnr_params_bus   := $(PNR_CFG)
pnr_params_csr   := $(PNR_CFG)
pnr_params_hash  := $(PNR_CFG)

pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	python3 scripts/pnr_report.py $(addprefix $(BUILD)/pnr/,$(PNR_UNITS)) && exit $${status:-0}

pnr-unit:
	$(MAKE) --no-print-directory pnr-synth pnr-layout pnr-equiv \
	  PNR_UNIT_TOP=$(pnr_top_$(PNR_UNIT)) PNR_UNIT_PARAMS="$(pnr_params_$(PNR_UNIT))"

# Port paths of each unit's synthesized netlist, feed-throughs among them,
# timed by OpenSTA at the slow corner with zero port delays
STA ?= sta

pnr-ports:
	@$(foreach unit,$(PNR_UNITS),\
	  netlist=$(BUILD)/pnr/$(unit)/synth/$(pnr_top_$(unit)).v; \
	  test -f $$netlist || { echo "pnr-ports: no netlist $$netlist, run make pnr"; exit 1; }; \
	  NETLIST=$$netlist TOP=$(pnr_top_$(unit)) $(STA) -no_splash -exit scripts/port_paths.tcl \
	    > $(BUILD)/pnr/$(unit)/port_paths.txt 2>&1; \
	  grep -q "^end of report$$" $(BUILD)/pnr/$(unit)/port_paths.txt \
	    || { tail -5 $(BUILD)/pnr/$(unit)/port_paths.txt; echo "pnr-ports: $(unit) failed"; exit 1; }; \
	  grep "^through" $(BUILD)/pnr/$(unit)/port_paths.txt | sed 's/^through/$(unit)/';)

# ----------------------------------------------------------------------------
# Whole check, as continuous integration runs it
# ----------------------------------------------------------------------------
# The proofs are single-threaded, so they run on one core beside the
# simulations and are waited for at the end. The simulator's tests do not run
# beside the mutants: on two cores that slowed the first equivalence runs of
# the register bank to 773 s of their 900 s limit and saved 73 s.
check:
	@mkdir -p $(BUILD)
	@$(MAKE) -s --no-print-directory formal FORMAL_PAR=1 > $(BUILD)/formal-check.log 2>&1 & \
	  formal_pid=$$!; \
	  $(MAKE) --no-print-directory -k lint elab coverage test mutants; status=$$?; \
	  wait $$formal_pid; formal_status=$$?; \
	  cat $(BUILD)/formal-check.log; \
	  if [ $$formal_status -ne 0 ]; then echo "check: make formal failed"; status=1; fi; \
	  exit $$status

# ----------------------------------------------------------------------------
# Formal proofs (SymbiYosys); each property also runs as SVA in make test
# ----------------------------------------------------------------------------
# Every job file of dv/formal is a job. The long ones start first, so that a
# run of one job at a time ends on the short ones.
FORMAL_ALL   := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
FORMAL_FIRST := key_res ring_status ring_order
FORMAL_JOBS  := $(foreach job,$(FORMAL_FIRST),$(filter $(job),$(FORMAL_ALL))) \
                $(filter-out $(FORMAL_FIRST),$(FORMAL_ALL))
FORMAL_PAR   ?= 2

formal:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no job file in dv/formal"; exit 1; }
	@$(MAKE) -s --no-print-directory -j$(FORMAL_PAR) $(addprefix formal-,$(FORMAL_JOBS))

formal-%:
	@rm -rf $(BUILD)/formal/$*; mkdir -p $(BUILD)/formal
	@start=$$(date +%s); \
	  (cd dv/formal && sby -f $*.sby -d $(abspath $(BUILD))/formal/$*) > $(BUILD)/formal/$*.log 2>&1; \
	  grep -q "DONE (PASS" $(BUILD)/formal/$*.log || { tail -20 $(BUILD)/formal/$*.log; echo "formal: $* not proved"; exit 1; }; \
	  echo "formal: $* proved in $$(( $$(date +%s) - start )) s"

# ----------------------------------------------------------------------------
# Mutants: the table of dv/mutants/table.tsv against its tests
# ----------------------------------------------------------------------------
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS) --build $(BUILD)/mutants

# ----------------------------------------------------------------------------
# Coverage: every test under Verilator from a random initial state, merged
# ----------------------------------------------------------------------------
empty :=
space := $(empty) $(empty)

coverage:
	python3 scripts/run_tests.py --verilator --list dv/tests.txt --known dv/known_issues.txt \
	  --build $(BUILD)/cov --jobs $(JOBS) --init-seed $(SEED) \
	  --first $(subst $(space),,$(LONG_TESTS)) $(if $(ONLY),--only $(ONLY))
	python3 scripts/coverage.py --list dv/tests.txt --build $(BUILD)/cov \
	  --exclude dv/coverage_exclusions.txt --known dv/known_issues.txt \
	  $(if $(ONLY),--only $(ONLY))

clean:
	rm -rf $(BUILD)
