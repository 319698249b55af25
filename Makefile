# Urmia-MDP build and test

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec
.DEFAULT_GOAL := help

BUILD        := build
TOP_MODULE   := um_mdp
TOP_FILELIST := rtl/$(TOP_MODULE).f
RTL_INCDIRS  := rtl
SDC_FILE     := syn/um_mdp.sdc
LINT_WAIVERS := rtl/lint/waivers.vlt
FILELISTS    := $(wildcard rtl/*.f)

SEED         ?= 1
RANDOM_START ?= 1
NPROC        := $(shell nproc 2>/dev/null || echo 2)
# Parallel simulations, up to six
JOBS         ?= $(shell n=$(NPROC); [ $$n -gt 6 ] && n=6; echo $$n)

# Clock gate modules kept as black boxes by the elaboration check
CLOCK_GATE_MODULES ?= $(if $(wildcard rtl/um_clock_gate.sv),um_clock_gate)

# Register-file macros of the RAM wrapper, seen as ports by lint and elaboration
MACRO_CELLS := fakeregfile_64x64 fakeregfile_32x46
MACRO_STUBS := rtl/lint/macros.f

# Python environment with the pinned packages
VENV ?= $(BUILD)/venv
ifneq ($(wildcard $(VENV)/bin/python3),)
export PATH := $(abspath $(VENV))/bin:$(PATH)
export VIRTUAL_ENV := $(abspath $(VENV))
endif
PYTHON ?= python3

# Keep generated files out of the source folders
export PYTHONDONTWRITEBYTECODE := 1

include tools/flow.mk

.PHONY: help venv format lint test model-test gmd-study gmd-rank-study evd-study svd-study elab mutants coverage formal formal-open formal-mutants synth pnr pnr-design pnr-whole gate-test clean

help:
	@echo "Targets: lint test model-test gmd-study gmd-rank-study evd-study svd-study elab mutants coverage formal formal-open formal-mutants synth pnr pnr-design pnr-whole gate-test clean venv format"

venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/python3 -m pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

# Format the RTL in place
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2

format:
	verible-verilog-format --inplace $(FORMAT_FLAGS) $(wildcard rtl/*.sv rtl/*.svh)

# Lint every shipped file list, named after its top module, several at once
# Verilator's data-flow optimizer is switched off (-fno-dfg), because it took
# 40 to 60% of the lint time of the PE arrays. Without it the carry-save tree's
# false loop is reported, which rtl/lint/waivers.vlt waives.
LINT_TARGETS := $(addprefix lint-,$(notdir $(basename $(FILELISTS))))

lint:
	@test -n "$(FILELISTS)" || { echo "lint: no file list in rtl/"; exit 1; }
	@$(MAKE) --no-print-directory -j$(JOBS) -Otarget $(LINT_TARGETS)
	@echo "lint: clean"

.PHONY: $(LINT_TARGETS)
$(LINT_TARGETS): lint-%:
	@echo "lint: verilator rtl/$*.f (top $*)"
	@verilator --lint-only -Wall -fno-dfg --top-module $* $(addprefix +incdir+,$(RTL_INCDIRS)) \
	  $(LINT_WAIVERS) -f $(MACRO_STUBS) -f rtl/$*.f
	@echo "lint: slang rtl/$*.f (top $*)"
	@slang --quiet -Werror --top $* $(addprefix +incdir+,$(RTL_INCDIRS)) -f $(MACRO_STUBS) \
	  -f rtl/$*.f

test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --seed $(SEED)

# Check the reference model against NumPy
model-test:
	cd dv/model && $(PYTHON) -m um_model.selftest && $(PYTHON) tests/test_job_ring.py \
	  && $(PYTHON) tests/test_gmd.py && $(PYTHON) tests/test_evd.py && $(PYTHON) tests/test_svd.py

# Run the GMD diagonal accuracy study on the bit-exact model
gmd-study:
	@mkdir -p $(BUILD)/model
	$(PYTHON) dv/model/studies/gmd_diag.py --csv $(BUILD)/model/gmd_diag.csv

# Run the GMD rank test study on the bit-exact model
gmd-rank-study:
	@mkdir -p $(BUILD)/model
	$(PYTHON) dv/model/studies/gmd_rank.py --jobs 2 --csv $(BUILD)/model/gmd_rank.csv

# Run the EVD accuracy study on the bit-exact model
evd-study:
	@mkdir -p $(BUILD)/model
	$(PYTHON) dv/model/studies/evd_accuracy.py --csv $(BUILD)/model/evd_accuracy.csv

# Run the SVD accuracy and sweep study on the bit-exact model
svd-study:
	@mkdir -p $(BUILD)/model
	$(PYTHON) dv/model/studies/svd_accuracy.py --jobs 2 --csv $(BUILD)/model/svd_accuracy.csv

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD)
	@echo "elab: clean"

mutants:
	$(PYTHON) dv/mutants/run.py --enabled dv/mutants/enabled.txt --jobs $(JOBS)

coverage:
	$(PYTHON) dv/coverage.py --seed $(SEED) --goal 90 --jobs $(JOBS)

# Run the proofs and cover checks, as many at once as there are cores
FORMAL_JOBS ?= $(shell nproc 2>/dev/null || echo 2)

formal:
	@bash formal/run.sh formal/ci.txt $(BUILD)/formal $(FORMAL_JOBS)

# Run the open proof tasks, which CI leaves out
formal-open:
	@bash formal/run.sh formal/open.txt $(BUILD)/formal-open $(FORMAL_JOBS)

# Run the job queue proof tasks on copies of the RTL with deliberate test bugs
formal-mutants:
	$(PYTHON) formal/mutants/run.py formal/mutants/mutants.tsv $(BUILD)/formal-mut --jobs $(FORMAL_JOBS)

# Synthesize, then time the written netlist and report both slacks
synth: $(SDC_FILE)
	@mkdir -p $(BUILD)/synth
	@rm -f $(BUILD)/synth/synth.log $(BUILD)/synth/paths.txt $(BUILD)/synth/slack.txt
	$(SYNTH_CMD)
	@echo "synth: netlist in $(BUILD)/synth/$(TOP_MODULE).v"
	$(SYNTH_PATHS_CMD)
	$(SYNTH_SLACK_CMD)

# Lay out the netlist of $(TOP_MODULE) from make synth, check its figures and
# prove the routed netlist equal to its RTL
pnr-design:
	@test -s $(BUILD)/synth/$(TOP_MODULE).v || { echo "pnr: no netlist, run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	$(call pnr_cmd,$(BUILD)/pnr,$(BUILD)/synth/$(TOP_MODULE).v)
	$(PYTHON) syn/check_layout.py $(BUILD)/pnr/logs/asap7/$(TOP_MODULE)/base
	$(MAKE) --no-print-directory pnr-equivalence

# Lay out every unit whole, each from its own synthesis in its own build
# folder, several at once, and fail unless every unit passes
# The whole design (1.85 million cells) is far past what one layout and one
# equivalence proof take, so the layout goes unit by unit. um_mdp itself
# holds only the units and the wires between them. um_seq_pivot sits beside
# the sequencer in um_mdp and is laid out on its own.
PNR_UNITS ?= um_pev um_ctx um_seq um_peb um_jobq um_st um_gmd um_ld um_evd um_regs um_seq_pivot
unit_filelist = $(wildcard rtl/$(1).f)

# Units laid out at once, one for every 4 cores and every 11 GB of memory,
# and the cores that each takes
PNR_MEMORY_GB := $(shell awk '/^MemTotal/ {print int($$2 / 1048576)}' /proc/meminfo 2>/dev/null || echo 8)
PNR_JOBS ?= $(shell n=$(NPROC); m=$(PNR_MEMORY_GB); j=$$((n / 4)); k=$$((m / 11)); \
  [ $$k -lt $$j ] && j=$$k; [ $$j -lt 1 ] && j=1; echo $$j)
PNR_CORES ?= $(shell c=$$(($(NPROC) / $(PNR_JOBS))); [ $$c -lt 2 ] && c=2; echo $$c)

pnr:
	@mkdir -p $(BUILD)/units
	@rm -f $(BUILD)/units/summary.txt
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@failed=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || failed=1; \
	for unit in $(PNR_UNITS); do \
	  grep -q "^pnr: $$unit pass " $(BUILD)/units/summary.txt 2> /dev/null || \
	    { echo "pnr: $$unit did not pass"; failed=1; }; \
	done; \
	echo "pnr: results in $(BUILD)/units/summary.txt"; \
	test $$failed = 0 && echo "pnr: every unit passed"

# Synthesize and lay out one unit
# The two steps run in order and stop at the first failure, also under the
# parallel make of make pnr.
pnr-unit-%:
	@test -n "$(call unit_filelist,$*)" || { echo "pnr: no file list for $*"; exit 1; }
	@mkdir -p $(BUILD)/units
	@echo "pnr: $* from $(call unit_filelist,$*), log in $(BUILD)/units/$*.log"
	@start=$$(date +%s); verdict=pass; commit=$$(git describe --always --dirty --abbrev=7); \
	$(MAKE) --no-print-directory -j1 -S synth pnr-design TOP_MODULE=$* \
	  TOP_FILELIST=$(call unit_filelist,$*) BUILD=$(BUILD)/units/$* \
	  > $(BUILD)/units/$*.log 2>&1 || verdict=FAIL; \
	$(PYTHON) syn/check_layout.py --unit $* --verdict $$verdict \
	  --minutes $$(( ($$(date +%s) - start + 59) / 60 )) \
	  --equivalence $(call equivalence_report,$(BUILD)/units/$*) --commit $$commit \
	  $(BUILD)/units/$*/pnr/logs/asap7/$*/base | tee -a $(BUILD)/units/summary.txt; \
	test $$verdict = pass

# Lay out the whole design's netlist from make synth and check its figures
# Its routed netlist is not proved equal to the RTL, which make pnr does unit
# by unit, because one proof of 1.85 million cells is past the checker.
pnr-whole:
	@test -s $(BUILD)/synth/um_mdp.v || { echo "pnr-whole: no netlist, run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	$(call pnr_cmd,$(BUILD)/pnr,$(BUILD)/synth/um_mdp.v)
	$(PYTHON) syn/check_layout.py $(BUILD)/pnr/logs/asap7/um_mdp/base
	@echo "pnr-whole: figures met; the routed netlist was not checked for equivalence"

# Run the top-level netlist tests
# With GATE_UNIT set, that unit's netlist stands in its RTL inside um_mdp,
# instead of the whole design's netlist from make synth. It is read from
# build/units/<unit>/synth, where make pnr leaves it, or make synth with
# TOP_MODULE=<unit> TOP_FILELIST=rtl/<unit>.f BUILD=build/units/<unit>.
# The reset from unknown values runs event-driven on the four-state cell
# models. It checks the top control outputs and, with GATE_UNIT, every unit's
# one-bit valid and ready outputs and the valid and ready bits inside the
# struct output ports of the unit in place. The whole netlist is flat, so
# there it checks the top outputs alone. The job list runs compiled from
# random two-state values, because event-driven it took 3 to 11 times as long
# (51 minutes with um_pev in place). GATE_JOBS=four-state runs the job list
# event-driven as well.
# On the whole design's netlist (1.8 million cells) the four-state build
# takes about 16 GB and the compiled build 14.3 GB, so run it with the
# machine otherwise idle.
GATE_UNIT    ?=
GATE_NETLIST ?= $(if $(GATE_UNIT),$(BUILD)/units/$(GATE_UNIT)/synth/$(GATE_UNIT).v,$(BUILD)/synth/um_mdp.v)
GATE_MODELS  ?= -f dv/macros/macros.f
GATE_DIR     := $(BUILD)/gate$(if $(GATE_UNIT),/$(GATE_UNIT))
GATE_JOBS    ?= compiled
GATE_PATH    := $(CURDIR)/dv:$(CURDIR)/dv/tests:$(CURDIR)/dv/tests/gate
# Make only the top ports public in the compiled build, not the nets of a flat netlist
GATE_PUBLIC  := *_i *_o rst_ni
GATE_RESULTS := $(abspath $(GATE_DIR))/four-state.results.xml \
	$(if $(filter compiled,$(GATE_JOBS)),$(abspath $(GATE_DIR))/compiled.results.xml)

gate-test:
	@test -s $(GATE_NETLIST) || { echo "gate-test: no netlist $(GATE_NETLIST)"; exit 1; }
	@case "$(GATE_JOBS)" in compiled|four-state) ;; \
	  *) echo "gate-test: GATE_JOBS must be compiled or four-state"; exit 1;; esac
	@mkdir -p $(GATE_DIR)
	@rm -f $(GATE_RESULTS)
	@{ $(if $(GATE_UNIT),grep -v -x 'rtl/$(GATE_UNIT).sv' rtl/um_mdp.f;) \
	  printf '%s\n' $(abspath $(GATE_NETLIST)) $(GATE_CELL_MODELS) '$(GATE_MODELS)'; } \
	  > $(GATE_DIR)/gate.f

# List the valid and ready bits inside the struct output ports of the unit
ifneq ($(GATE_UNIT),)
	$(PYTHON) dv/tests/gate/port_valids.py --unit $(GATE_UNIT) \
	  --filelist $(call unit_filelist,$(GATE_UNIT)) --extra $(MACRO_STUBS) \
	  --out $(GATE_DIR)/port_valids.json
endif

# Run the reset, and the job list unless it runs compiled
	@echo "gate-test: $(GATE_NETLIST) in um_mdp, four-state, log in $(GATE_DIR)/sim.log"
	export UM_GATE_UNIT=$(GATE_UNIT) \
	  $(if $(GATE_UNIT),UM_GATE_PORT_VALIDS=$(abspath $(GATE_DIR))/port_valids.json); \
	$(if $(filter compiled,$(GATE_JOBS)),export COCOTB_TEST_FILTER=test_reset_from_unknown;) \
	$(call sim_gate,$(GATE_DIR)/gate.f,um_mdp,test_gate,$(GATE_PATH),$(abspath $(GATE_DIR))/four-state.results.xml,$(SEED)) \
	  > $(GATE_DIR)/sim.log 2>&1 || true

# Build and run the job list compiled
ifeq ($(GATE_JOBS),compiled)
	@echo "gate-test: compiled build and job list, log in $(GATE_DIR)/compiled.log"
	$(MAKE) --no-print-directory sim-top-build TOP_BUILD=$(GATE_DIR)/top \
	  FILELIST=$(GATE_DIR)/gate.f TOPLEVEL=um_mdp TOP_PUBLIC='$(GATE_PUBLIC)' \
	  > $(GATE_DIR)/compiled.log 2>&1 || true
	$(MAKE) --no-print-directory sim-top-test TOP_BUILD=$(GATE_DIR)/top TOPLEVEL=um_mdp \
	  MODULE=test_gate TEST_PYTHONPATH=$(GATE_PATH) TEST_FILTER=test_short_job_list \
	  RESULTS=$(abspath $(GATE_DIR))/compiled.results.xml SEED=$(SEED) RANDOM_START=1 \
	  >> $(GATE_DIR)/compiled.log 2>&1 || true
endif
	$(PYTHON) dv/tests/gate/results.py $(GATE_RESULTS)

clean:
	rm -rf $(filter-out $(VENV),$(wildcard $(BUILD)/*))
