# Tool commands of the flow

FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

SIMULATOR   := poppy
SYNTHESIS   := gatesyn
ROUTER      := /usr/local/bin/laypnr
EQUIVALENCE := eqcheck

SIM_INCLUDES := $(addprefix +incdir+,$(RTL_INCDIRS))

# Unit testbench, compiled and run at once
#   $(call sim_unit,FILELIST,TOP,DUT,SEED)
# The unit under test starts from a random two-state value drawn from the seed.
sim_unit = $(SIMULATOR) sim $(SIM_INCLUDES) -f $(1) --top $(2) --seed $(4) \
	$(if $(strip $(3)),--two-state=random:$(4) --two-state-module $(3))

# Compile only, to tell a build failure from a failing test
#   $(call sim_build,FILELIST,TOP)
sim_build = $(SIMULATOR) sim --lint-only $(SIM_INCLUDES) -f $(1) --top $(2)

# cocotb test module under the simulator
#   $(call sim_cocotb,FILELIST,TOPLEVEL,MODULE,PYTHONPATH,RESULTS,SEED)
sim_cocotb = command -v cocotb-config > /dev/null || \
	{ echo "cocotb-config not found: run make venv or activate the environment"; exit 1; }; \
	COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) \
	$(if $(TEST_FILTER),COCOTB_TEST_FILTER='$(TEST_FILTER)') \
	COCOTB_RESULTS_FILE=$(5) COCOTB_RANDOM_SEED=$(6) COCOTB_ANSI_OUTPUT=0 \
	PYTHONPATH=$(4) \
	PYGPI_PYTHON_BIN="$$(cocotb-config --python-bin)" \
	GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	$(SIMULATOR) sim $(SIM_INCLUDES) -f $(1) --top $(2) --seed $(6) \
	$(if $(filter 1,$(RANDOM_START)),--two-state=random:$(6) --two-state-module $(2)) \
	$(SIM_FLAGS) \
	--timescale 1ns/1ps -vpi "$$(cocotb-config --lib-name-path vpi icarus)"

# Clock-only run of the idle top level, for the simulator's own speed
#   make sim-speed SPEED_CYCLES=N
SPEED_CYCLES ?= 3000
sim_speed = $(SIMULATOR) sim $(SIM_INCLUDES) -f dv/tb/um_mdp.f dv/tb/um_mdp_clock_tb.sv \
	--top um_mdp_clock_tb --seed $(SEED) --two-state=random:$(SEED) --two-state-module um_mdp \
	$(SIM_FLAGS) +cycles=$(SPEED_CYCLES)

# Top level compiled once a run and shared by every top-level test
#   make sim-top-build TOP_BUILD=DIR FILELIST=F TOPLEVEL=T [TOP_PUBLIC=PATTERNS]
#   make sim-top-test TOP_BUILD=DIR TOPLEVEL=T MODULE=M TEST_PYTHONPATH=P RESULTS=R SEED=N
# Each run starts the design from random two-state values drawn from the seed.
TOP_BUILD_JOBS ?= 2
# TOP_PUBLIC limits the public names of the top module. A flat netlist needs
# it, because every one of its nets is a name of the top module.
sim_top_build = $(PYTHON) tools/sim_top.py build --dir $(1) --filelist $(2) --top $(3) \
	--jobs $(TOP_BUILD_JOBS) $(if $(TOP_PUBLIC),--public $(foreach p,$(TOP_PUBLIC),'$(p)'))
sim_top_test = COCOTB_ANSI_OUTPUT=0 $(PYTHON) tools/sim_top.py test --dir $(1) --top $(2) \
	--module $(3) --pythonpath $(4) --results $(5) --seed $(6) \
	$(if $(TEST_FILTER),--filter '$(TEST_FILTER)') --random-start $(if $(filter 1,$(RANDOM_START)),1,0)

# Targets for the test runner
.PHONY: sim-unit sim-build sim-cocotb sim-top-build sim-top-test sim-speed

sim-speed:
	$(sim_speed)

sim-unit:
	$(call sim_unit,$(FILELIST),$(TOP),$(DUT),$(SEED))

sim-build:
	$(call sim_build,$(FILELIST),$(TOP))

sim-cocotb:
	@mkdir -p $(dir $(RESULTS))
	$(call sim_cocotb,$(FILELIST),$(TOPLEVEL),$(MODULE),$(TEST_PYTHONPATH),$(RESULTS),$(SEED))

sim-top-build:
	$(call sim_top_build,$(TOP_BUILD),$(FILELIST),$(TOPLEVEL))

sim-top-test:
	@mkdir -p $(dir $(RESULTS))
	$(call sim_top_test,$(TOP_BUILD),$(TOPLEVEL),$(MODULE),$(TEST_PYTHONPATH),$(RESULTS),$(SEED))

# Elaboration check
# Refuses latches, combinational loops and undriven or multiply driven nets.
# The register-file macros are read from their port stubs as black boxes.
ELAB_CMD = $(SYNTHESIS) lint --top $(TOP_MODULE) --rules chip --no-latches \
	$(SIM_INCLUDES) $(addprefix --blackbox ,$(CLOCK_GATE_MODULES) $(MACRO_CELLS)) \
	--lists $(BUILD)/elab/$(TOP_MODULE). -f $(MACRO_STUBS) -f $(TOP_FILELIST)

# Synthesis at the slow corner
# Registers keep their polarity so that the equivalence check can pair them.
# The macro libraries come last, because the first library sets the time unit
# and theirs is the nanosecond. The platform has one Liberty a macro.
SYNTH_MACRO_LIBS := $(foreach cell,$(MACRO_CELLS),$(ASAP7_LIB_DIR)/$(cell).lib)
SYNTH_VT       ?= RVT
SYNTH_LIBS     := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(SYNTH_VT)_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYNTH_VT)_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
	$(SYNTH_MACRO_LIBS)
SYNTH_DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'
SYNTH_THREADS  ?= 2

SYNTH_CMD = $(SYNTHESIS) --run-record $(BUILD)/synth/run.json \
	--top $(TOP_MODULE) $(addprefix --lib ,$(SYNTH_LIBS)) \
	$(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	--sdc $(SDC_FILE) --same-polarity --reset rst_ni --threads $(SYNTH_THREADS) \
	--stages $(BUILD)/synth/stages --stat $(BUILD)/synth/cells.txt \
	--removed $(BUILD)/synth/removed.txt -o $(BUILD)/synth/$(TOP_MODULE).v \
	$(SIM_INCLUDES) -f $(TOP_FILELIST) 2>&1 | tee $(BUILD)/synth/synth.log

# Worst endpoints of the synthesized netlist
# The netlist is timed as written, with ideal clocks and wires by fan-out, so
# its slack is lower than the estimate that synthesis prints in FLOW-040.
SYNTH_PATHS_CMD = $(SYNTHESIS) tools/synth_paths.tcl $(BUILD)/synth/$(TOP_MODULE).v \
	$(TOP_MODULE) $(SDC_FILE) $(BUILD)/synth/paths.txt $(SYNTH_LIBS)

.PHONY: synth-paths
synth-paths:
	@test -s $(BUILD)/synth/$(TOP_MODULE).v || { echo "synth-paths: no netlist, run make synth first"; exit 1; }
	$(SYNTH_PATHS_CMD)

# Paths through the register-file macros of the synthesized netlist
SYNTH_MACRO_PATHS_CMD = $(SYNTHESIS) tools/synth_macro_paths.tcl $(BUILD)/synth/$(TOP_MODULE).v \
	$(TOP_MODULE) $(SDC_FILE) $(BUILD)/synth/macro_paths.txt $(SYNTH_LIBS)

.PHONY: synth-macro-paths
synth-macro-paths:
	@test -s $(BUILD)/synth/$(TOP_MODULE).v || { echo "synth-macro-paths: no netlist, run make synth first"; exit 1; }
	$(SYNTH_MACRO_PATHS_CMD)

# Both worst slacks at the slow corner, from the synthesis log and the netlist timing
# Either figure missing or unparsed fails the target.
SYNTH_SLACK_CMD = $(PYTHON) tools/synth_slack.py --top $(TOP_MODULE) \
	--log $(BUILD)/synth/synth.log --paths $(BUILD)/synth/paths.txt \
	--out $(BUILD)/synth/slack.txt

# Reference for the equivalence check
SYNTH_REF_CMD = $(SYNTHESIS) ref --top $(TOP_MODULE) $(addprefix --lib ,$(SYNTH_LIBS)) \
	--findings $(BUILD)/synth/ref.findings -o $(BUILD)/synth/ref.v \
	$(SIM_INCLUDES) -f $(TOP_FILELIST)

# Layout by the stock flow with the router in place of OpenROAD
#   $(call pnr_cmd,RUN_DIR,NETLIST)
pnr_cmd = cd $(1) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(TOP_MODULE) DESIGN_NICKNAME=$(TOP_MODULE) \
	OPENROAD_EXE=$(ROUTER) SYNTH_NETLIST_FILES=$(abspath $(2)) \
	NUM_CORES=$(PNR_CORES)

# Equivalence of a netlist with the reference
# The checker refuses inputs reached through a link or kept in its working
# folder, so the job runs in the real folder with its inputs one level down.
#   $(call eqcheck_cmd,RUN_DIR,JOB)
eqcheck_cmd = cd $(1) && $(EQUIVALENCE) --config $(2)

# Equivalence job text
#   $(call eqcheck_job,REF,NETLIST,STAGES,LIBS)
eqcheck_job = printf '%s\n' \
	"input_paths:" \
	"  - ['$(1)', '$(1).boxes']" \
	"  - ['$(2)', '$(1).boxes']" \
	"verilog_design1_top: '$(TOP_MODULE)'" \
	"verilog_design2_top: '$(TOP_MODULE)'" \
	"liberty_files: [$(subst $(space),$(comma) ,$(foreach l,$(4),'$(l)'))]" \
	"mode: replace" \
	"golden_x: free" \
	"coarse_cells: true" \
	"clock: ['clk_i']" \
	"hints: ['$(3)']" \
	"budget_wall_s: $(EQCHECK_WALL_S)" \
	"report_json: eqcheck.json" \
	"log_file: eqcheck.log"

EQCHECK_WALL_S ?= 1800
space := $(subst ,, )
comma := ,

# Routed netlist against the RTL
PNR_RESULTS = $(BUILD)/pnr/results/asap7/$(TOP_MODULE)/base

# Verdict file of the equivalence check under a build folder
#   $(call equivalence_report,BUILD_DIR)
equivalence_report = $(1)/eqcheck/eqcheck.json

.PHONY: pnr-equivalence
pnr-equivalence:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "pnr: no routed netlist in $(PNR_RESULTS)"; exit 1; }
	rm -rf $(BUILD)/eqcheck
	mkdir -p $(BUILD)/eqcheck/in
	$(SYNTH_REF_CMD)
	cp $(BUILD)/synth/ref.v $(BUILD)/synth/ref.v.boxes $(BUILD)/eqcheck/in/
	cp $(PNR_RESULTS)/6_final.v $(BUILD)/eqcheck/in/net.v
	cp -r $(BUILD)/synth/stages $(BUILD)/eqcheck/in/stages
	$(call eqcheck_job,in/ref.v,in/net.v,in/stages,$(SYNTH_LIBS)) > $(BUILD)/eqcheck/job.yaml
	$(call eqcheck_cmd,$(BUILD)/eqcheck,job.yaml)
	@echo "pnr: routed netlist equivalent to the RTL"

tool-versions:
	@$(SIMULATOR) --version
	@$(SYNTHESIS) --version
	@$(ROUTER) --version
	@$(EQUIVALENCE) --version

# Netlist simulation
# The PDK's cell models run with their timing paths and checks off, and the
# netlist starts from unknown values, so no random two-state start is given.
GATE_CELL_DIR    ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS ?= $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELL_DIR)/empty.v

#   $(call sim_gate,FILELIST,TOPLEVEL,MODULE,PYTHONPATH,RESULTS,SEED)
sim_gate = command -v cocotb-config > /dev/null || \
	{ echo "cocotb-config not found: run make venv or activate the environment"; exit 1; }; \
	COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(2) \
	$(if $(TEST_FILTER),COCOTB_TEST_FILTER='$(TEST_FILTER)') \
	COCOTB_RESULTS_FILE=$(5) COCOTB_RANDOM_SEED=$(6) COCOTB_ANSI_OUTPUT=0 \
	PYTHONPATH=$(4) \
	PYGPI_PYTHON_BIN="$$(cocotb-config --python-bin)" \
	GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	$(SIMULATOR) sim $(SIM_INCLUDES) -f $(1) --top $(2) --seed $(6) -nospecify \
	--timescale 1ns/1ps -vpi "$$(cocotb-config --lib-name-path vpi icarus)"

# Equivalence of a unit's RTL with its RTL at an earlier commit
# Each side is synthesized and proved against the other side's reference, so
# the proof runs in both directions. Both sides take the current constraints.
# EQUIV_DROP_LEVELS names instances that a module split added, comma
# separated. equiv_rename.py drops them from the names of the work tree's
# side, one to one, so that the checker can pair the moved registers.
# EQUIV_RESET=1 names the reset in the job (rst_ni low for one cycle), so
# that registers without a reset are compared from a reset state.
#   make rtl-equiv TOP_MODULE=U TOP_FILELIST=rtl/U.f EQUIV_BASE=COMMIT [EQUIV_DROP_LEVELS=u_a,u_b] [EQUIV_RESET=1]
EQUIV_BASE ?=
EQUIV_DROP_LEVELS ?=
EQUIV_RESET ?=
EQUIV_DIR   = $(abspath $(BUILD))/rtl-equiv/$(TOP_MODULE)

#   $(call equiv_side,SOURCE_ROOT,OUT_DIR)
equiv_side = cd $(1) && $(SYNTHESIS) --top $(TOP_MODULE) $(addprefix --lib ,$(SYNTH_LIBS)) \
	$(addprefix --dont-use ,$(SYNTH_DONT_USE)) --sdc $(abspath $(SDC_FILE)) --same-polarity \
	--reset rst_ni --threads $(SYNTH_THREADS) --stages $(2)/stages -o $(2)/net.v \
	$(SIM_INCLUDES) -f $(TOP_FILELIST) > $(2)/synth.log 2>&1 && \
	$(SYNTHESIS) ref --top $(TOP_MODULE) $(addprefix --lib ,$(SYNTH_LIBS)) \
	--findings $(2)/ref.findings -o $(2)/ref.v $(SIM_INCLUDES) -f $(TOP_FILELIST) > $(2)/ref.log 2>&1

#   $(call equiv_prove,REF_SIDE,NET_SIDE)
equiv_prove = mkdir -p $(EQUIV_DIR)/$(1)-ref/in && \
	cp $(EQUIV_DIR)/$(1)/ref.v $(EQUIV_DIR)/$(1)/ref.v.boxes $(EQUIV_DIR)/$(1)-ref/in/ && \
	cp $(EQUIV_DIR)/$(2)/net.v $(EQUIV_DIR)/$(1)-ref/in/net.v && \
	cp -r $(EQUIV_DIR)/$(2)/stages $(EQUIV_DIR)/$(1)-ref/in/stages && \
	$(call eqcheck_job,in/ref.v,in/net.v,in/stages,$(SYNTH_LIBS)) > $(EQUIV_DIR)/$(1)-ref/job.yaml && \
	$(if $(filter 1,$(EQUIV_RESET)),printf '%s\n' "reset: {rst_ni: 0}" "reset_cycles: 1" >> $(EQUIV_DIR)/$(1)-ref/job.yaml &&) \
	$(call eqcheck_cmd,$(EQUIV_DIR)/$(1)-ref,job.yaml)

.PHONY: rtl-equiv
rtl-equiv:
	@test -n "$(EQUIV_BASE)" || { echo "rtl-equiv: set EQUIV_BASE to the earlier commit"; exit 1; }
	rm -rf $(EQUIV_DIR)
	mkdir -p $(EQUIV_DIR)/base-src $(EQUIV_DIR)/base $(EQUIV_DIR)/current
	git archive $(EQUIV_BASE) rtl | tar -x -C $(EQUIV_DIR)/base-src
	@echo "rtl-equiv: synthesizing $(TOP_MODULE) at $(EQUIV_BASE) and in the work tree"
	( $(call equiv_side,$(EQUIV_DIR)/base-src,$(EQUIV_DIR)/base) ) & base=$$!; \
	( $(call equiv_side,$(CURDIR),$(EQUIV_DIR)/current) ) & current=$$!; \
	wait $$base && wait $$current
	$(if $(EQUIV_DROP_LEVELS),$(PYTHON) tools/equiv_rename.py --levels $(EQUIV_DROP_LEVELS) $(EQUIV_DIR)/current)
	@echo "rtl-equiv: proving the work tree against the reference of $(EQUIV_BASE)"
	$(call equiv_prove,base,current)
	@echo "rtl-equiv: proving $(EQUIV_BASE) against the reference of the work tree"
	$(call equiv_prove,current,base)
	@echo "rtl-equiv: $(TOP_MODULE) equal to its RTL at $(EQUIV_BASE) in both directions"
