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
TEST_JOBS    ?= 4
MUTANT_JOBS  ?= 4
SYN_DIR      := $(BUILD_DIR)/synth
UNIT         ?= dacl_top
PARAMS       ?=
NAME         ?= $(UNIT)
FLATTEN      ?= 1
FULL_PARAMS  := NumTiles=12 TcamEntries=64

.PHONY: all lint test elab formal mutants synth synth-unit clean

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

# Each test file runs on one worker, so its builds never collide
test:
	$(PYTEST) -q -rxX -n $(TEST_JOBS) --dist loadfile dv/tests

# ============================================================================
# Elaboration
# ============================================================================

elab: $(addprefix elab-,$(BUILDS))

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
	  --build-jobs 2 --timeout 2400

# ============================================================================
# Synthesis and timing at the slow corner
# ============================================================================

synth:
	@$(MAKE) --no-print-directory synth-unit UNIT=dacl_top PARAMS="$(FULL_PARAMS)" FLATTEN=0

synth-unit:
	@mkdir -p $(SYN_DIR)/$(NAME)
	TMPDIR=/tmp SYN_TOP=$(UNIT) SYN_PARAMS="$(PARAMS)" SYN_OUT=$(SYN_DIR)/$(NAME) SYN_FLATTEN=$(FLATTEN) \
	  yosys -q -l $(SYN_DIR)/$(NAME)/yosys.log -c syn/synth.tcl
	STA_TOP=$(UNIT) STA_NETLIST=$(SYN_DIR)/$(NAME)/$(UNIT).v \
	  openroad -no_init -no_splash -threads 1 -exit syn/sta.tcl \
	  > $(SYN_DIR)/$(NAME)/sta.txt 2>&1; status=$$?; \
	  sed -n '/^worst setup paths/,$$p' $(SYN_DIR)/$(NAME)/sta.txt; exit $$status

clean:
	rm -rf $(BUILD_DIR)
