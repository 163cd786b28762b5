# =============================================================================
# Makefile : lint, test, elaboration, synthesis and model checks
# =============================================================================

SHELL      := /bin/bash
BUILDS     := BUILD_LARGE BUILD_SMALL
RTL_F      := rtl/mhj.f
MODELS_F   := rtl/common/models.f
TOP        := mhj_top
export TMPDIR := /tmp

.PHONY: all lint test elab synth model mutants pnr clean

all: lint test elab

# ----------------------------------------------------------------------------
# lint: Verilator -Wall and slang on both builds
# ----------------------------------------------------------------------------
# slang waivers: unused-but-set-variable, because unused wrapper outputs (FIFO
# counts, one-hot grants) land on named wires that Verilator waives one by one;
# unused-package-subroutine, because merge_ways and scratch_pages size units that
# are not built yet.
lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint verilator $$build"; \
	  verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F) -f $(MODELS_F) \
	    -GBUILD=$$([ $$build = BUILD_SMALL ] && echo 1 || echo 0); \
	  echo "lint slang $$build"; \
	  slang --quiet -Weverything -Wno-unused-but-set-variable -Wno-unused-package-subroutine --top $(TOP) -f $(RTL_F) -f $(MODELS_F) \
	    -G BUILD=mhj_pkg::$$build; \
	done
	@echo "lint clean"

# ----------------------------------------------------------------------------
# test: unit and top-level testbenches on fixed seeds
# ----------------------------------------------------------------------------
test:
	@dv/run_tests.sh

# ----------------------------------------------------------------------------
# elab: Yosys reads the whole design, no latch, loop, undriven or multiple drivers
# ----------------------------------------------------------------------------
elab:
	@set -e; mkdir -p build/elab; for build in $(BUILDS); do \
	  echo "elab $$build"; \
	  yosys -q -l build/elab/$$build.log -p "read_slang -f $(RTL_F) -f $(MODELS_F) --top $(TOP) \
	    -G BUILD=mhj_pkg::$$build; hierarchy -check -top $(TOP); proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; opt_clean; check -assert"; \
	done
	@echo "elab clean"

# ----------------------------------------------------------------------------
# synth: large build, a synthesis run a unit, whole design timed (ASAP7)
# ----------------------------------------------------------------------------
synth:
	@syn/synth_design.sh

# ----------------------------------------------------------------------------
# model: Murphi models, outside CI
# ----------------------------------------------------------------------------
model:
	@$(MAKE) -C model

# ----------------------------------------------------------------------------
# mutants: planted faults, one copy of the tree each
# ----------------------------------------------------------------------------
mutants:
	@dv/mutants/run_mutants.sh

clean:
	rm -rf build
