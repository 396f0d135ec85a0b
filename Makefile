# ============================================================================
# Makefile : lint, test, elaboration and checks of Driffield-ACL
# ============================================================================

SHELL        := /bin/bash
BUILDS       := 1 3 12
FILELIST     := rtl/dacl.f
SIMLIST      := rtl/dacl_sim.f
TOP          := dacl_top
BUILD_DIR    ?= build
PYTEST       ?= python3 -m pytest
CORES        := $(shell nproc)
TEST_JOBS    ?= $(CORES)
BUILD_JOBS   ?= $(CORES)
MUTANT_JOBS  ?= $(CORES)
FORMAL_JOBS  ?= $(CORES)
SYN_DIR      := $(BUILD_DIR)/synth
UNIT         ?= dacl_top
PARAMS       ?=
NAME         ?= $(UNIT)
FULL_PARAMS  := NumTiles=12 TcamEntries=64
FULL_UNITS   := dacl_reset_sync dacl_ingress dacl_key_extract dacl_port_range dacl_tile \
                dacl_tcam dacl_prio_slice dacl_prio_merge dacl_action_format dacl_counters dacl_regs \
                dacl_cmd_queue dacl_update_engine dacl_epoch_ctrl dacl_scrubber
FULL_DIR     := $(SYN_DIR)/full
SYNTH_JOBS   ?= $(shell echo $$(( $(CORES) > 5 ? 4 : 1 )))
COVERAGE_DIR := $(BUILD_DIR)/coverage

# One compiler cache for the test builds and every mutant copy
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

.PHONY: all lint lint-slang test test-full coverage elab formal mutants synth synth-unit synth-sources \
        gate gate-sim gate-reset gate-top pnr pnr-unit pnr-latency clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-verilator-,$(BUILDS)) lint-slang

lint-verilator-%:
	verilator --lint-only -Wall rtl/lint.vlt -f $(SIMLIST) \
	  --top-module $(TOP) -GNumTiles=$*

# One slang run checks the 1, 3 and 12-tile tops of syn/dacl_elab_sizes.sv
# together, which parses the sources once. Its sizes must follow BUILDS.
lint-slang:
	slang -q --top dacl_elab_sizes -f $(SIMLIST) syn/dacl_elab_sizes.sv

lint-slang-%:
	slang -q --top $(TOP) -G NumTiles=$* -f $(SIMLIST)

# ============================================================================
# Tests
# ============================================================================

# Tests of one configuration share a build, made once under a lock, and
# every build of a run draws its compile jobs from one pool of BUILD_JOBS
test:
	DACL_BUILD_JOBS=$(BUILD_JOBS) $(PYTEST) -q -rxX -n $(TEST_JOBS) --dist load \
	  --durations 30 -m "not full and not reduced" dv/tests

test-full:
	DACL_BUILD_JOBS=$(BUILD_JOBS) $(PYTEST) -q -rxX -n $(TEST_JOBS) --dist load \
	  -m "full or reduced" dv/tests

# ============================================================================
# Coverage
# ============================================================================

# The tests of make test with every build instrumented. The builds stay in
# the folders of make test, because the mutant copies reuse their objects
# only when the sources have the same path relative to the build. The report
# runs after failed tests too, and either fails the target.
coverage:
	rm -rf $(COVERAGE_DIR)
	DACL_COVERAGE=1 DACL_BUILD=$(abspath $(BUILD_DIR)) DACL_BUILD_JOBS=$(BUILD_JOBS) \
	  $(PYTEST) -q -rxX -n $(TEST_JOBS) --dist load --durations 30 -m "not full and not reduced" dv/tests; \
	  tests=$$?; \
	  python3 dv/coverage/report.py --data $(COVERAGE_DIR)/data --out $(COVERAGE_DIR)/report; \
	  report=$$?; \
	  test $$tests -eq 0 -a $$report -eq 0

# ============================================================================
# Elaboration
# ============================================================================

# One Yosys run elaborates the 1, 3 and 12-tile tops of syn/dacl_elab_sizes.sv
# together, in about 900 MB. elab-N elaborates the top of N tiles alone.
elab:
	@mkdir -p $(BUILD_DIR)/elab
	env -u TILES yosys -q -l $(BUILD_DIR)/elab/elab.log -c syn/elab.tcl

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	TILES=$* yosys -q -l $(BUILD_DIR)/elab/elab_$*.log -c syn/elab.tcl

# ============================================================================
# Formal proofs
# ============================================================================

formal:
	python3 dv/formal/run_formal.py --build $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS)

# ============================================================================
# Mutants
# ============================================================================

mutants:
	python3 dv/mutants/run.py --work $(BUILD_DIR)/mutants --jobs $(MUTANT_JOBS) \
	  --build-jobs $(BUILD_JOBS) --timeout 2400

# ============================================================================
# Synthesis and timing at the slow corner
# ============================================================================

# Units synthesized inside another unit, each kept there as a black box and
# timed through its own model
SUB_UNITS_dacl_update_engine := dacl_update_lane
SUBS         ?= $(SUB_UNITS_$(UNIT))
FULL_SUBS    := $(foreach unit,$(FULL_UNITS),$(foreach sub,$(SUB_UNITS_$(unit)),--sub $(unit):$(sub)))

# The top level is read with every unit as a black box, each unit is
# synthesized once with its instance parameters (the tile serves all twelve
# instances) and leaves a timing model, and the glue is timed with the unit
# models as one design
synth:
	@mkdir -p $(FULL_DIR)
	TMPDIR=/tmp SYN_TOP=dacl_top SYN_PARAMS="$(FULL_PARAMS)" SYN_UNITS="$(FULL_UNITS)" \
	  SYN_OUT=$(FULL_DIR) yosys -q -l $(FULL_DIR)/yosys.log -c syn/synth.tcl
	@$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(addprefix synth-full-,$(FULL_UNITS)); \
	  units=$$?; \
	  STA_TOP=dacl_top STA_NETLIST=$(FULL_DIR)/dacl_top.v STA_PATHS=10 \
	  STA_MODELS="$(foreach unit,$(FULL_UNITS),$(SYN_DIR)/$(unit)/$(unit).lib)" \
	  openroad -no_init -no_splash -threads 1 -exit syn/sta.tcl > $(FULL_DIR)/sta.txt 2>&1; \
	  top=$$?; sed -n '/^worst setup paths/,$$p' $(FULL_DIR)/sta.txt; \
	  python3 syn/synth_summary.py $(SYN_DIR) dacl_top $(FULL_UNITS) $(FULL_SUBS) \
	    > $(FULL_DIR)/summary.txt; \
	  summary=$$?; cat $(FULL_DIR)/summary.txt; \
	  test $$units -eq 0 -a $$top -eq 0 -a $$summary -eq 0

synth-full-%:
	@$(MAKE) --no-print-directory synth-unit UNIT=$* PARAMS="$$(cat $(FULL_DIR)/$*.params)"

# A unit is timed alone against its port budget, with its sub-units through
# their models, and then leaves a Liberty model and a LEF abstract of itself
synth-unit:
	@mkdir -p $(SYN_DIR)/$(NAME)
	TMPDIR=/tmp SYN_TOP=$(UNIT) SYN_PARAMS="$(PARAMS)" SYN_UNITS="$(SUBS)" \
	  SYN_OUT=$(SYN_DIR)/$(NAME) yosys -q -l $(SYN_DIR)/$(NAME)/yosys.log -c syn/synth.tcl
	@status=0; \
	  for sub in $(SUBS); do \
	    $(MAKE) --no-print-directory synth-unit UNIT=$$sub NAME=$$sub SUBS= \
	      PARAMS="$$(cat $(SYN_DIR)/$(NAME)/$$sub.params)" || status=1; \
	  done; \
	  STA_TOP=$(UNIT) STA_NETLIST=$(SYN_DIR)/$(NAME)/$(UNIT).v \
	    STA_MODELS="$(foreach sub,$(SUBS),$(SYN_DIR)/$(sub)/$(sub).lib)" \
	    STA_MODEL=$(SYN_DIR)/$(NAME)/$(UNIT).lib \
	    openroad -no_init -no_splash -threads 1 -exit syn/sta.tcl \
	    > $(SYN_DIR)/$(NAME)/sta.txt 2>&1 || status=1; \
	  sed -n '/^worst setup paths/,$$p' $(SYN_DIR)/$(NAME)/sta.txt; \
	  python3 syn/model_lef.py $(SYN_DIR)/$(NAME)/$(UNIT).lib $(SYN_DIR)/$(NAME)/$(UNIT).lef \
	    || status=1; \
	  exit $$status

# Generic cells of one unit by source line, for finding where its size goes
synth-sources:
	@mkdir -p $(SYN_DIR)/$(NAME)-sources
	TMPDIR=/tmp SYN_TOP=$(UNIT) SYN_PARAMS="$(PARAMS)" SYN_GENERIC=1 \
	  SYN_OUT=$(SYN_DIR)/$(NAME)-sources yosys -q -l $(SYN_DIR)/$(NAME)-sources/yosys.log \
	  -c syn/synth.tcl
	python3 syn/cell_sources.py $(SYN_DIR)/$(NAME)-sources/generic.json \
	  > $(SYN_DIR)/$(NAME)-sources/sources.txt
	@cat $(SYN_DIR)/$(NAME)-sources/sources.txt

# ============================================================================
# Gate-level check
# ============================================================================

GATE_PARAMS  ?= NumTiles=1 TcamEntries=16
GATE_DIR     := $(BUILD_DIR)/gate
GATE_NETLIST := $(GATE_DIR)/dacl_top_gate.v
GATE_PKG     := $(GATE_DIR)/dacl_gate_pkg.sv
GATE_UNITS   := $(FULL_UNITS) $(SUB_UNITS_dacl_update_engine)

# The netlist comes from make synth at the small size. Its timing result
# does not stop the check, because make synth judges the timing, but a unit
# that leaves no netlist does, since the old netlists are removed first.
gate:
	rm -rf $(GATE_DIR)/synth
	@mkdir -p $(GATE_DIR)
	@$(MAKE) --no-print-directory synth BUILD_DIR=$(GATE_DIR) FULL_PARAMS="$(GATE_PARAMS)" \
	  > $(GATE_DIR)/synth.log 2>&1; \
	  echo "make synth at $(GATE_PARAMS) exited with $$?, log in $(GATE_DIR)/synth.log"
	@$(MAKE) --no-print-directory gate-sim

# Reset from X, then the five-rule test, both in Icarus. The second runs
# also when the first fails, and either fails the target.
gate-sim:
	@mkdir -p $(GATE_DIR)
	set -o pipefail; python3 syn/gate_netlist.py --synth $(GATE_DIR)/synth --units $(GATE_UNITS) \
	  $(addprefix --param ,$(GATE_PARAMS)) --work $(GATE_DIR)/cells --out $(GATE_NETLIST) \
	  --pkg $(GATE_PKG) --jobs $(SYNTH_JOBS) | tee $(GATE_DIR)/netlist.txt
	@$(MAKE) --no-print-directory -k gate-reset gate-top

gate-reset:
	iverilog -g2012 -s dacl_gate_reset_tb -o $(GATE_DIR)/reset.vvp rtl/asap7/*.sv $(GATE_PKG) \
	  $(GATE_NETLIST) dv/gate/dacl_gate_reset_tb.sv > $(GATE_DIR)/iverilog.log 2>&1 \
	  || { tail -n 20 $(GATE_DIR)/iverilog.log; exit 1; }
	@/usr/bin/time -v -o $(GATE_DIR)/reset.time vvp -n $(GATE_DIR)/reset.vvp \
	  > $(GATE_DIR)/reset.log 2>&1; status=$$?; \
	  tail -n 25 $(GATE_DIR)/reset.log; \
	  grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/reset.time; \
	  test $$status -eq 0 && grep -q '^PASS gate reset check' $(GATE_DIR)/reset.log

gate-top:
	DACL_BUILD=$(abspath $(BUILD_DIR)) \
	  DACL_GATE_NETLIST=$(abspath $(GATE_NETLIST)) DACL_GATE_PKG=$(abspath $(GATE_PKG)) \
	  DACL_GATE_TILES=$(patsubst NumTiles=%,%,$(filter NumTiles=%,$(GATE_PARAMS))) \
	  DACL_GATE_TCAM_ENTRIES=$(patsubst TcamEntries=%,%,$(filter TcamEntries=%,$(GATE_PARAMS))) \
	  /usr/bin/time -v -o $(GATE_DIR)/five_rule.time $(PYTEST) -q -rxX dv/gate/test_gate_top.py; \
	  status=$$?; grep -E 'Elapsed|Maximum resident' $(GATE_DIR)/five_rule.time; exit $$status

# ============================================================================
# Layout of each unit at both corners
# ============================================================================

PNR_DIR      := $(BUILD_DIR)/pnr
PNR_CORES    ?= 2
PNR_TARGET   ?= finish
PNR_SOURCE   ?= .
PNR_FLOP_LIBERTY := $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib

# One entry per run, unit:parameters, with commas between the parameters.
PNR_RUNS     ?= dacl_reset_sync: \
                dacl_epoch_ctrl: \
                dacl_ingress: \
                dacl_key_extract: \
                dacl_action_format:NumTiles=3,TcamEntries=16 \
                dacl_counters:NumTiles=3,TcamEntries=16 \
                dacl_scrubber:NumTiles=3,TcamEntries=16,ScrubCountW=12 \
                dacl_regs:NumTiles=3,TcamEntries=16,ErrSources=11,ScrubCountW=12 \
                dacl_cmd_queue:CmdQueueWords=16 \
                dacl_tcam:TcamEntries=2 \
                dacl_port_range:ListBoundaries=11 \
                dacl_chunk_table: \
                dacl_tile_report: \
                dacl_tile_vectors:VectorChunks=2 \
                dacl_tile:VectorChunks=2 \
                dacl_prio_slice:SliceSlots=16 \
                dacl_prio_resolve:NumTiles=1,SliceSlots=16 \
                dacl_prio_merge:NumTiles=3 \
                dacl_update_lane:LaneTiles=1,LaneIds=16 \
                dacl_update_lane_meta:LaneTiles=1 \
                dacl_update_lane_vector: \
                dacl_update_decode:NumTiles=3,TcamEntries=16 \
                dacl_update_cmd:NumTiles=3,TcamEntries=16 \
                dacl_update_bound_cmd:NumTiles=3 \
                dacl_update_bound_scan:NumTiles=3 \
                dacl_update_tcam_cmd: \
                dacl_update_vector_cmd:NumTiles=3 \
                dacl_update_profile:NumTiles=3 \
                dacl_update_profile_cmd:NumTiles=3 \
                dacl_update_scrub:NumTiles=3 \
                dacl_update_rebuild:NumTiles=3 \
                dacl_update_table_seq:NumTiles=3 \
                dacl_update_tile_port:NumTiles=3 \
                dacl_update_err_report: \
                dacl_update_lane_config:

pnr:
	@failed=""; \
	for run in $(PNR_RUNS); do \
	  unit=$${run%%:*}; params=$${run#*:}; \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit PARAMS="$${params//,/ }" || \
	    failed="$$failed $$unit"; \
	done; \
	echo "layout summary"; \
	python3 syn/pnr_check.py --work $(PNR_DIR) --flop-liberty $(PNR_FLOP_LIBERTY) $(foreach run,$(PNR_RUNS),--name $(firstword $(subst :, ,$(run)))); \
	test -z "$$failed" || { echo "layout failed:$$failed"; exit 1; }

# Every run starts from synthesis, so that no report or result file is left
# over from an earlier flow or configuration. The reports are checked even
# when the flow stops early, so that the check names what is missing.
pnr-unit:
	@mkdir -p $(PNR_DIR)
	rm -rf $(foreach stage,logs objects reports results,$(PNR_DIR)/$(stage)/asap7/dacl/$(NAME)) \
	  $(PNR_DIR)/$(NAME).result.json
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)) \
	  FLOW_VARIANT=$(NAME) DACL_UNIT=$(UNIT) DACL_PARAMS="$(PARAMS)" \
	  DACL_RTL=$(abspath $(PNR_SOURCE)) \
	  NUM_CORES=$(PNR_CORES) $(PNR_TARGET) > $(PNR_DIR)/$(NAME).log 2>&1; \
	  flow=$$?; tail -n 3 $(PNR_DIR)/$(NAME).log; \
	  python3 syn/pnr_check.py --work $(PNR_DIR) --flop-liberty $(PNR_FLOP_LIBERTY) --name $(NAME); check=$$?; \
	  test $$flow -eq 0 -a $$check -eq 0

# Clock insertion latency of a unit for the port latency table of
# syn/config.mk. The flow stops after clock tree synthesis, without timing
# repair, so that hold repair at the inputs cannot stop it.
pnr-latency:
	@mkdir -p $(PNR_DIR)
	rm -rf $(foreach stage,logs objects reports results,$(PNR_DIR)/$(stage)/asap7/dacl/$(NAME)-latency)
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)) \
	  FLOW_VARIANT=$(NAME)-latency DACL_UNIT=$(UNIT) DACL_PARAMS="$(PARAMS)" \
	  DACL_RTL=$(abspath $(PNR_SOURCE)) SKIP_CTS_REPAIR_TIMING=1 \
	  NUM_CORES=$(PNR_CORES) cts > $(PNR_DIR)/$(NAME)-latency.log 2>&1
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)) \
	  FLOW_VARIANT=$(NAME)-latency DACL_UNIT=$(UNIT) DACL_PARAMS="$(PARAMS)" \
	  DACL_RTL=$(abspath $(PNR_SOURCE)) RUN_SCRIPT=$(abspath syn/pnr_latency_cts.tcl) \
	  run >> $(PNR_DIR)/$(NAME)-latency.log 2>&1
	cat $(PNR_DIR)/reports/asap7/dacl/$(NAME)-latency/4_latency.rpt

clean:
	rm -rf $(BUILD_DIR)
