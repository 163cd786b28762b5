# =============================================================================
# Makefile : lint, test, elaboration, synthesis and model checks
# =============================================================================

SHELL      := /bin/bash
BUILDS     := BUILD_LARGE BUILD_SMALL
RTL_F      := rtl/mhj.f
MODELS_F   := rtl/common/models.f
TOP        := mhj_top
export TMPDIR := /tmp

.PHONY: all lint test regress elab coverage $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) formal grant_plant iso_plant synth model mutants pnr gate gate_top clean

all: lint test elab

# ----------------------------------------------------------------------------
# lint: Verilator -Wall and slang on both builds
# ----------------------------------------------------------------------------
# slang waiver: unused-but-set-variable, because unused wrapper outputs (FIFO
# counts, one-hot grants) land on named wires that Verilator waives one by one.
lint: $(addprefix lint-,$(BUILDS))
	@echo "lint clean"

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint verilator $*"
	@verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F) -f $(MODELS_F) \
	  -GBUILD=$(if $(filter BUILD_SMALL,$*),1,0)
	@echo "lint slang $*"
	@slang --quiet -Weverything -Wno-unused-but-set-variable --top $(TOP) -f $(RTL_F) -f $(MODELS_F) \
	  -G BUILD=mhj_pkg::$*

# ----------------------------------------------------------------------------
# test and regress: unit and top-level testbenches on fixed seeds
# ----------------------------------------------------------------------------
# test runs the CI list, regress adds the lines marked regress in the tests
# lists (longer variants, extra seeds, soaks) and runs every test.
test:
	@dv/run_tests.sh

regress:
	@REGRESS=1 dv/run_tests.sh

# ----------------------------------------------------------------------------
# elab: Yosys reads the whole design, no latch, loop, undriven or multiple drivers
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))
	@echo "elab clean"

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab $*"
	@mkdir -p build/elab
	@yosys -q -l build/elab/$*.log -p "read_slang -f $(RTL_F) -f $(MODELS_F) --top $(TOP) \
	  -G BUILD=mhj_pkg::$*; hierarchy -check -top $(TOP); proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  flatten; opt_clean; check -assert"

# ----------------------------------------------------------------------------
# coverage: RTL lines, branches and cover points of a COVERAGE=1 test run
# ----------------------------------------------------------------------------
coverage:
	@dv/coverage/run_coverage.sh

# ----------------------------------------------------------------------------
# formal: SymbiYosys proofs at small sizes
# ----------------------------------------------------------------------------
# Each entry is file:task in formal/. Tasks that do not finish are left
# out: the four-lane merge cell (merge_cell prove_w4, prove_w4_narrow and
# bmc_w4) and the large-build grant bound (grant_bound prove_large).
FORMAL_DIR    ?= build/formal
FORMAL_PROOFS := merge_cell:prove_w2 merge_cell:cover_w2 \
                 bank_owner:prove_small bank_owner:prove_large bank_owner:cover_small \
                 grant_bound:prove_small grant_bound:prove_small_free grant_bound:cover_small \
                 grant_bound:prove_stage_small grant_bound:cover_stage_small

FORMAL_JOBS   ?= $(shell nproc)

formal:
	@mkdir -p $(FORMAL_DIR); printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} bash -c ' \
	  proof={}; file=$${proof%%:*}; task=$${proof#*:}; work=$(abspath $(FORMAL_DIR))/$${file}_$$task; \
	  start=$$SECONDS; \
	  if (cd formal && sby -f -d $$work $$file.sby $$task) > $$work.log 2>&1; then \
	    echo "formal $$file $$task passed in $$((SECONDS - start)) s"; \
	  else \
	    echo "formal $$file $$task FAILED, see $$work.log"; exit 1; \
	  fi' || { echo "formal failed"; exit 1; }
	@echo "formal clean"

# ----------------------------------------------------------------------------
# grant_plant: a planted starvation must fire the grant bound assertion
# ----------------------------------------------------------------------------
grant_plant:
	@dv/grant_plant.sh

# ----------------------------------------------------------------------------
# iso_plant: a hold split across two stages must fire the isolation checker
# ----------------------------------------------------------------------------
iso_plant:
	@dv/iso_plant.sh

# ----------------------------------------------------------------------------
# synth: large build, a synthesis run a unit, whole design timed (ASAP7)
# ----------------------------------------------------------------------------
synth:
	@syn/synth_design.sh

# ----------------------------------------------------------------------------
# pnr: ASAP7 layout of units at reduced sizes, one run at a time (UNIT= selects)
# ----------------------------------------------------------------------------
pnr:
	@PNR_UNIT="$(UNIT)" pnr/run_pnr.sh

# gate: routed netlist of a unit (UNIT=, the result mux by default) from
# unknown state in Icarus
gate:
	@dv/gate/run_gate.sh $(or $(UNIT),mhj_result_mux)

# gate_top: a top-level test of the small build with unit netlists in place
# of their RTL (GATE_UNITS=, GATE_TEST=)
gate_top:
	@dv/gate/run_gate_top.sh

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
