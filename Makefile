# =============================================================================
# Makefile : lint, elaboration, tests and models
# =============================================================================

BUILD   ?= build
JOBS    ?= 2
SIM     ?= both
COVERAGE ?= 1
RTL_F   := rtl/fj_cpr.f
TOP     := fj_cpr_top

# Shipped builds and their parameters
BUILDS         := full noconsol undo
PARAMS_full    :=
PARAMS_noconsol := CONSOLIDATOR_EN=0
PARAMS_undo    := REDO_EN=0

VERILATOR_LINT := verilator --lint-only -Wall -Wno-fatal --top-module $(TOP)

.PHONY: all lint elab test coverage formal mutants model clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F) \
	  $(addprefix -G,$(PARAMS_$*)) rtl/lint_waivers.vlt
	slang --top $(TOP) -f $(RTL_F) $(addprefix -G,$(PARAMS_$*)) \
	  --error-limit=20 -Werror -q

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp BUILD_NAME=$* PARAMS="$(PARAMS_$*)" RTL_F=$(RTL_F) \
	  yosys -q -c syn/elab.tcl -l $(BUILD)/elab/$*.log

test:
	python3 dv/run_tests.py --sim $(SIM) -j $(JOBS) --build $(BUILD)/sim $(if $(filter 1,$(COVERAGE)),--coverage)

# Merges the data files of the last make test, which instruments its
# top-level Verilator builds unless COVERAGE=0. The self-test first shows
# that the report fails on a low figure, a missed cover point and a missing
# or unreadable data file.
coverage:
	python3 dv/coverage/selftest.py
	python3 dv/coverage/report.py --build $(BUILD)/sim

formal:
	bash dv/formal/run.sh $(BUILD)/formal

mutants:
	python3 dv/mutants/run.py -j $(JOBS) --build $(BUILD)/mutants

model:
	bash model/run.sh write_path $(BUILD)/model
	bash model/run.sh commit_recovery $(BUILD)/model
	bash model/run.sh commit_recovery $(BUILD)/model BOUNDS=3 LOST_BUDGET=1

clean:
	rm -rf $(BUILD)

# Synthesis and static timing on IHP SG13G2, outside CI
include syn/Makefile.synth
