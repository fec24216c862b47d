# tool bindings for the project Makefile

SIM_VERSION_CMD := poppy --version

# {files} {top} {seed} {plusargs} {defines} {workdir} are filled in by dv/run_tests.py
SIM_RUN := poppy sim --error-exit 1 {defines} -Irtl -Idv/tb {files} --top {top} --seed {seed} {plusargs}

# random start state of every flop of the named module
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}

ELAB_VERSION_CMD := gatesyn --version
# $(1) is the top, $(2) its parameters, $(3) its files
ELAB_RUN = gatesyn lint --top $(1) --rules chip --no-latches --portable \
  --ours rtl/macro_models/fakeregfile_32x46.v \
  --ours rtl/macro_models/fakeregfile_64x64.v \
  --ours rtl/macro_models/fakeregfile_128x64.v \
  -Irtl $(2) $(3)

# $(1) is the output folder; the SYNTH_ settings come from the Makefile
SYNTH_RUN = gatesyn --run-record $(1)/run.json tools/synth.tcl \
  -top $(SYNTH_TOP) -out $(1) -sdc $(SYNTH_SDC) -reset $(SYNTH_RESET) -threads $(JOBS) \
  -include rtl $(addprefix -param ,$(SYNTH_PARAMS)) \
  $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -lef ,$(SYNTH_LEFS)) -rc $(SYNTH_RC) \
  $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
  $(SYNTH_FILES)

# reads the reports of SYNTH_RUN, writes summary.txt and checks the macro counts. With --clock
# and --met it also checks the clock periods and fails on a negative slack
SYNTH_CHECK = python3 tools/synth_summary.py --reports $(1)/reports --summary $(1)/summary.txt \
  --expect $(SYNTH_MACROS)

TOOLS_NEEDED := poppy gatesyn verilator verilator_coverage yices-smt2 slang python3

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(SIM_VERSION_CMD); $(ELAB_VERSION_CMD); verilator --version; slang --version | head -1

# layout: the stock flow with the router as its OpenROAD, started from the synthesized netlist.
# $(1) is the flow folder, $(2) the netlist, $(3) the flow target. The netlist and SDC are
# copied in as the flow's synthesis results and named to make by -o, so that make keeps them.
PNR_RESULTS = $(1)/results/asap7/$(PNR_NICKNAME)/base
PNR_RUN = mkdir -p $(call PNR_RESULTS,$(1)) && \
  cp -p $(2) $(call PNR_RESULTS,$(1))/1_2_yosys.v && \
  cp -p $(SYNTH_SDC) $(call PNR_RESULTS,$(1))/1_2_yosys.sdc && \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) CHC_ROOT=$(CURDIR) \
    WORK_HOME=$(1) OPENROAD_EXE=$$(command -v laypnr) SYNTH_NETLIST_FILES=$(2) \
    -o $(call PNR_RESULTS,$(1))/1_2_yosys.v -o $(call PNR_RESULTS,$(1))/1_2_yosys.sdc $(3)

# gate-level simulation in four states from X, the cell models without their specify blocks;
# {files} {top} {seed} {threads} {defines} {plusargs} are filled in by dv/gls/run_gls.py
GLS_RUN := poppy sim --error-exit 1 -nospecify --timescale 1ns/1ps --threads {threads} {defines} \
  -Irtl -Idv/tb {files} --top {top} --seed {seed} {plusargs}

# equivalence with the RTL. Every check reads its inputs from in/ below its working folder $(1).
# The flat netlist is synthesized with its inner stages, which guide the check, and the netlist
# of the units keeps each of EQC_UNITS as a module of its own.
EQC_VERSION_CMD := eqcheck --version
EQC_SYNTH_FLAT = $(call SYNTH_RUN,$(1)/in) -stages $(1)/in/stages
EQC_SYNTH_UNITS = $(call SYNTH_RUN,$(1)/in) $(addprefix -keep ,$(EQC_UNITS))
EQC_REF = gatesyn ref --top $(SYNTH_TOP) $(addprefix -G,$(SYNTH_PARAMS)) -Irtl \
  $(addprefix --lib ,$(SYNTH_LIBS)) --threads $(JOBS) \
  -o $(1)/in/ref.v --findings $(1)/in/ref.v.findings $(SYNTH_FILES)

# tap, fill and decap cells of a layout have no function and are left out
EQC_OPTIONS = --dir $(1) --top $(SYNTH_TOP) --sdc $(SYNTH_SDC) $(addprefix --lib ,$(SYNTH_LIBS)) \
  --ignore 'TAPCELL_*' --ignore 'FILLER*' --ignore 'DECAP*' \
  --threads $(JOBS) --budget $(EQC_BUDGET) --budget-rss $(EQC_RSS)

# $(2) names the check, $(3) is its netlist below $(1). That netlist is proved equal to the flat
# synthesized one register by register, and the synthesized one equal to the RTL
EQC_RUN_FLAT = python3 tools/equivalence.py $(EQC_OPTIONS) --name $(2) --netlist $(3) \
  --synthesized in/$(SYNTH_TOP).v --ref in/ref.v --stages in/stages --reset $(SYNTH_RESET)=0

# each unit against its RTL, then the top with the units as black boxes
EQC_RUN_UNITS = python3 tools/equivalence.py $(EQC_OPTIONS) --name units --netlist in/chc_dcc.v \
  $(addprefix --unit ,$(EQC_UNITS)) $(addprefix --parameter ,$(EQC_PARAMS)) --include rtl \
  $(RTL_FILES)

# $(1) is a layout database, $(2) the netlist written from it
EQC_LAYOUT_NETLIST = LAYOUT_DB=$(1) LAYOUT_NETLIST=$(2) \
  laypnr -exit -no_init -no_splash -threads 1 tools/layout_netlist.tcl

# drops the flow's results from stage PNR_FROM on, and keeps the netlist
PNR_STAGES := synth floorplan place cts route finish
PNR_FROM ?= route
.PHONY: pnr-clean
pnr-clean:
	@case " $(PNR_STAGES) " in *" $(PNR_FROM) "*) ;; \
	  *) echo "pnr-clean: PNR_FROM is one of $(PNR_STAGES)"; exit 1;; esac; \
	later=0; \
	for stage in $(PNR_STAGES); do \
	  if [ $$stage = $(PNR_FROM) ]; then later=1; fi; \
	  if [ $$later = 1 ]; then \
	    $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
	      CHC_ROOT=$(CURDIR) WORK_HOME=$(PNR_DIR)/flow clean_$$stage || exit 1; \
	  fi; \
	done
