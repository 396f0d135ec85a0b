# ============================================================================
# Makefile : lint, test and elaboration of Driffield-ACL
# ============================================================================

SHELL      := /bin/bash
BUILDS     := 1 3 12
FILELIST   := rtl/dacl.f
TOP        := dacl_top
BUILD_DIR  ?= build
PYTEST     ?= python3 -m pytest

.PHONY: all lint lint-verilator lint-slang test elab clean

all: lint test elab

# Lint
lint: lint-verilator lint-slang

lint-verilator:
	@for tiles in $(BUILDS); do \
	  echo "verilator lint, $$tiles tiles"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f $(FILELIST) \
	    --top-module $(TOP) -GNumTiles=$$tiles || exit 1; \
	done

lint-slang:
	@for tiles in $(BUILDS); do \
	  echo "slang lint, $$tiles tiles"; \
	  slang -q --top $(TOP) -G NumTiles=$$tiles -f $(FILELIST) || exit 1; \
	done

# Tests
test:
	$(PYTEST) -q -rxX dv/tests

# Elaboration
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for tiles in $(BUILDS); do \
	  echo "yosys elaboration, $$tiles tiles"; \
	  TILES=$$tiles yosys -q -l $(BUILD_DIR)/elab/elab_$$tiles.log \
	    -c syn/elab.tcl || exit 1; \
	done

clean:
	rm -rf $(BUILD_DIR)
