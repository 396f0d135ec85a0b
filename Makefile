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
ROW_JOBS     ?= $(shell echo $$(( $(CORES) > 3 ? $(CORES) / 2 : 1 )))
SYN_DIR      := $(BUILD_DIR)/synth
UNIT         ?= dacl_top
PARAMS       ?=
NAME         ?= $(UNIT)
FULL_PARAMS  := NumTiles=12 TcamEntries=64
FULL_UNITS   := dacl_reset_sync dacl_ingress dacl_key_extract dacl_port_range dacl_tile \
                dacl_tcam dacl_prio_resolve dacl_action_format dacl_counters dacl_regs \
                dacl_cmd_queue dacl_update_engine dacl_epoch_ctrl dacl_scrubber
FULL_DIR     := $(SYN_DIR)/full
SYNTH_JOBS   ?= $(shell echo $$(( $(CORES) > 5 ? 4 : 1 )))
COVERAGE_DIR := $(BUILD_DIR)/coverage

# One compiler cache for the test builds and every mutant copy
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

.PHONY: all lint test test-full coverage elab formal mutants synth synth-unit pnr pnr-unit clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-verilator-,$(BUILDS)) lint-slang

lint-verilator-%:
	verilator --lint-only -Wall rtl/lint.vlt -f $(SIMLIST) \
	  --top-module $(TOP) -GNumTiles=$*

lint-slang:
	@for tiles in $(BUILDS); do \
	  echo "slang, $$tiles tiles"; \
	  slang -q --top $(TOP) -G NumTiles=$$tiles -f $(FILELIST) || exit 1; \
	done

# ============================================================================
# Tests
# ============================================================================

# Tests of one configuration share a build, made once under a lock, and
# every build of a run draws its compile jobs from one pool of BUILD_JOBS
test:
	DACL_BUILD_JOBS=$(BUILD_JOBS) $(PYTEST) -q -rxX -n $(TEST_JOBS) --dist load \
	  --durations 30 -m "not full" dv/tests

test-full:
	DACL_BUILD_JOBS=$(BUILD_JOBS) $(PYTEST) -q -rxX -n $(TEST_JOBS) --dist load \
	  -m full dv/tests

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
	  $(PYTEST) -q -rxX -n $(TEST_JOBS) --dist load --durations 30 -m "not full" dv/tests; \
	  tests=$$?; \
	  python3 dv/coverage/report.py --data $(COVERAGE_DIR)/data --out $(COVERAGE_DIR)/report; \
	  report=$$?; \
	  test $$tests -eq 0 -a $$report -eq 0

# ============================================================================
# Elaboration
# ============================================================================

# Peak resident memory of each elaboration in MB, measured with
# /usr/bin/time on make elab-N. The hierarchy is kept, so each unit is
# elaborated on its own and the figures grow slowly with the tiles.
ELAB_MB_1    := 700
ELAB_MB_3    := 1700
ELAB_MB_12   := 3000
ELAB_ORDER   := 12 3 1
MEM_MB       := $(shell awk '/^MemAvailable:/ { print int($$2 / 1024) }' /proc/meminfo)

# The elaborations start largest first, and as many run at a time as the
# cores and the available memory allow
ELAB_JOBS    ?= $(shell jobs=0; total=0; \
                  for mb in $(foreach tiles,$(ELAB_ORDER),$(ELAB_MB_$(tiles))); do \
                    total=$$((total + mb)); \
                    [ $$total -le $(MEM_MB) ] && [ $$jobs -lt $(CORES) ] || break; \
                    jobs=$$((jobs + 1)); \
                  done; echo $$((jobs > 0 ? jobs : 1)))

elab:
	@echo "elaboration: $(ELAB_JOBS) at a time, $(MEM_MB) MB available"
	@$(foreach tiles,$(ELAB_ORDER),[ $(ELAB_MB_$(tiles)) -le $(MEM_MB) ] || \
	  echo "elab-$(tiles): needs about $(ELAB_MB_$(tiles)) MB, more than is available";)
	@$(MAKE) --no-print-directory -k -j$(ELAB_JOBS) $(addprefix elab-,$(ELAB_ORDER))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	TILES=$* yosys -q -l $(BUILD_DIR)/elab/elab_$*.log -c syn/elab.tcl

# ============================================================================
# Formal proofs
# ============================================================================

formal:
	python3 dv/formal/run_formal.py --build $(BUILD_DIR)/formal

# ============================================================================
# Mutants
# ============================================================================

mutants:
	python3 dv/mutants/run.py --work $(BUILD_DIR)/mutants --jobs $(MUTANT_JOBS) \
	  --row-jobs $(ROW_JOBS) --build-jobs $(BUILD_JOBS) --timeout 2400

# ============================================================================
# Synthesis and timing at the slow corner
# ============================================================================

# The top level is read with every unit as a black box, each unit is
# synthesized once with its instance parameters (the tile serves all twelve
# instances), and the whole netlist is timed together
synth:
	@mkdir -p $(FULL_DIR)
	TMPDIR=/tmp SYN_TOP=dacl_top SYN_PARAMS="$(FULL_PARAMS)" SYN_UNITS="$(FULL_UNITS)" \
	  SYN_OUT=$(FULL_DIR) yosys -q -l $(FULL_DIR)/yosys.log -c syn/synth.tcl
	@$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(addprefix synth-full-,$(FULL_UNITS)); \
	  units=$$?; \
	  STA_TOP=dacl_top STA_NETLIST="$(FULL_DIR)/dacl_top.v $(foreach unit,$(FULL_UNITS),$(SYN_DIR)/$(unit)/$(unit).v)" \
	  openroad -no_init -no_splash -threads $(CORES) -exit syn/sta.tcl > $(FULL_DIR)/sta.txt 2>&1; \
	  top=$$?; sed -n '/^worst setup paths/,$$p' $(FULL_DIR)/sta.txt; \
	  test $$units -eq 0 -a $$top -eq 0

synth-full-%:
	@$(MAKE) --no-print-directory synth-unit UNIT=$* PARAMS="$$(cat $(FULL_DIR)/$*.params)"

synth-unit:
	@mkdir -p $(SYN_DIR)/$(NAME)
	TMPDIR=/tmp SYN_TOP=$(UNIT) SYN_PARAMS="$(PARAMS)" SYN_OUT=$(SYN_DIR)/$(NAME) \
	  yosys -q -l $(SYN_DIR)/$(NAME)/yosys.log -c syn/synth.tcl
	STA_TOP=$(UNIT) STA_NETLIST=$(SYN_DIR)/$(NAME)/$(UNIT).v \
	  openroad -no_init -no_splash -threads 1 -exit syn/sta.tcl \
	  > $(SYN_DIR)/$(NAME)/sta.txt 2>&1; status=$$?; \
	  sed -n '/^worst setup paths/,$$p' $(SYN_DIR)/$(NAME)/sta.txt; exit $$status

# ============================================================================
# Layout of each unit at both corners
# ============================================================================

PNR_DIR      := $(BUILD_DIR)/pnr
PNR_CORES    ?= 2
PNR_TARGET   ?= finish
PNR_SOURCE   ?= .

# One entry per run, unit:parameters, with commas between the parameters.
PNR_RUNS     ?= dacl_reset_sync: \
                dacl_epoch_ctrl: \
                dacl_ingress: \
                dacl_action_format:NumTiles=3,TcamEntries=16 \
                dacl_key_extract: \
                dacl_counters:NumTiles=3,TcamEntries=16 \
                dacl_cmd_queue: \
                dacl_scrubber:NumTiles=3,TcamEntries=16,ScrubCountW=12

pnr:
	@failed=""; \
	for run in $(PNR_RUNS); do \
	  unit=$${run%%:*}; params=$${run#*:}; \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit PARAMS="$${params//,/ }" || \
	    failed="$$failed $$unit"; \
	done; \
	echo "layout summary"; \
	python3 syn/pnr_check.py --work $(PNR_DIR) $(foreach run,$(PNR_RUNS),--name $(firstword $(subst :, ,$(run)))); \
	test -z "$$failed" || { echo "layout failed:$$failed"; exit 1; }

# Every run starts from synthesis, so that no report is left over from an
# earlier flow or configuration. The reports are checked even when the flow
# stops early, so that the check names what is missing.
pnr-unit:
	@mkdir -p $(PNR_DIR)
	rm -rf $(foreach stage,logs objects reports results,$(PNR_DIR)/$(stage)/asap7/dacl/$(NAME))
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)) \
	  FLOW_VARIANT=$(NAME) DACL_UNIT=$(UNIT) DACL_PARAMS="$(PARAMS)" \
	  DACL_RTL=$(abspath $(PNR_SOURCE)) \
	  NUM_CORES=$(PNR_CORES) $(PNR_TARGET) > $(PNR_DIR)/$(NAME).log 2>&1; \
	  flow=$$?; tail -n 3 $(PNR_DIR)/$(NAME).log; \
	  python3 syn/pnr_check.py --work $(PNR_DIR) --name $(NAME); check=$$?; \
	  test $$flow -eq 0 -a $$check -eq 0

clean:
	rm -rf $(BUILD_DIR)
