SHELL := /bin/bash
.DEFAULT_GOAL := all

include tools/chc.mk

BUILD ?= build
JOBS ?= $(shell nproc)
ONLY ?=

RTL_FILES := $(addprefix rtl/,$(shell grep -v '^\s*\#' rtl/chc_dcc.f))
HOME_FILES := $(addprefix rtl/,$(shell grep -v '^\s*\#' rtl/chc_home.f))
MACRO_FILES := $(addprefix rtl/,$(shell cat rtl/chc_macro_models.f))

# shipped builds: the product and the layout size of the device and of the home agent
BUILD_SETS := 256 16
HOME_BUILD_SETS := 2048 64

.PHONY: all lint elab test formal clean

all: lint test elab

lint:
	@set -e; for sets in $(BUILD_SETS); do \
	  echo "lint: Verilator -Wall, Sets=$$sets"; \
	  verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt $(RTL_FILES) $(MACRO_FILES) \
	    --top-module chc_dcc -GSets=$$sets; \
	  echo "lint: slang, Sets=$$sets"; \
	  slang --quiet -Irtl $(RTL_FILES) $(MACRO_FILES) --top chc_dcc -G Sets=$$sets; \
	done
	@set -e; for sets in $(HOME_BUILD_SETS); do \
	  echo "lint: Verilator -Wall, chc_home SfSets=$$sets"; \
	  verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt $(HOME_FILES) $(MACRO_FILES) \
	    --top-module chc_home -GSfSets=$$sets; \
	  echo "lint: slang, chc_home SfSets=$$sets"; \
	  slang --quiet -Irtl $(HOME_FILES) $(MACRO_FILES) --top chc_home -G SfSets=$$sets; \
	done
	@echo "lint: passed"

$(BUILD):
	mkdir -p $(BUILD)

elab: | $(BUILD)
	@set -e; for sets in $(BUILD_SETS); do \
	  echo "elab: synthesis lint of chc_dcc, Sets=$$sets"; \
	  $(call ELAB_RUN,chc_dcc,-GSets=$$sets,$(RTL_FILES)) > $(BUILD)/elab_$$sets.log 2>&1 || { tail -40 $(BUILD)/elab_$$sets.log; exit 1; }; \
	  tail -3 $(BUILD)/elab_$$sets.log; \
	done
	@set -e; for sets in $(HOME_BUILD_SETS); do \
	  echo "elab: synthesis lint of chc_home, SfSets=$$sets"; \
	  $(call ELAB_RUN,chc_home,-GSfSets=$$sets,$(HOME_FILES)) > $(BUILD)/elab_home_$$sets.log 2>&1 || { tail -40 $(BUILD)/elab_home_$$sets.log; exit 1; }; \
	  tail -3 $(BUILD)/elab_home_$$sets.log; \
	done
	@echo "elab: passed"

# the device's list, then the home agent's (its unit testbench, the four-instance testbench and
# the home alone at its ports)
TEST_LISTS := dv/regress.txt dv/regress_home.txt

# wall-clock limit of one run in seconds; the home's runs at 2,048 filter sets are the longest
TEST_TIMEOUT ?= 2400
RANDOM_INIT_SUITES := top:chc_dcc,top16:chc_dcc,bank:chc_bank,trk:chc_mshr
RANDOM_INIT_SUITES := $(RANDOM_INIT_SUITES),home:chc_home,slice:chc_home_slice,slice64:chc_home_slice

test:
	@mkdir -p $(BUILD)/test
	python3 dv/run_tests.py --sim '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)' \
	  --random-init-suites $(RANDOM_INIT_SUITES) $(addprefix --list ,$(TEST_LISTS)) \
	  --known dv/known_failures.txt --timeout $(TEST_TIMEOUT) --times dv/run_times.txt \
	  --jobs $(JOBS) --out $(BUILD)/test $(if $(ONLY),--only '$(ONLY)',--require-events)

# runs too long for CI: the device reset at 2,048 filter sets, whose directory walks alone take
# more than 8,000 cycles each
.PHONY: test-long
test-long:
	@mkdir -p $(BUILD)/test-long
	python3 dv/run_tests.py --sim '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)' \
	  --random-init-suites $(RANDOM_INIT_SUITES) --list dv/regress_long.txt \
	  --known dv/known_failures.txt --timeout 7200 --jobs $(JOBS) --out $(BUILD)/test-long

# proofs of the trackers and the ordering table at eight entries
FORMAL_JOBS ?= $(JOBS)

formal: | $(BUILD)
	formal/run.sh $(BUILD)/formal $(FORMAL_JOBS)

clean:
	rm -rf $(BUILD)

# full-size instances for synthesis and timing: the device and the home agent, one after the other
ASAP7 ?= $(FLOW_HOME)/platforms/asap7
SYNTH_TOP := chc_dcc
SYNTH_PARAMS := Sets=256
SYNTH_FILES = $(RTL_FILES)
SYNTH_SDC := syn/chc_dcc.sdc
SYNTH_RESET := rst_ni
SYNTH_CLOCK := clk=3000
SYNTH_LIBS := $(addprefix $(ASAP7)/lib/NLDM/asap7sc7p5t_, AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz) \
  $(foreach size,32x46 64x64 128x64,$(ASAP7)/lib/NLDM/fakeregfile_$(size).lib)
SYNTH_LEFS := $(ASAP7)/lef/asap7_tech_1x_201209.lef $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach size,32x46 64x64 128x64,$(ASAP7)/lef/fakeregfile_$(size).lef)
SYNTH_RC := $(ASAP7)/setRC.tcl
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# tag, data, fill buffer, table data, read return buffer, read park and write park arrays
SYNTH_MACROS := fakeregfile_128x64=1148 fakeregfile_64x64=16

# home agent: four filters of 16 x 9 macros, eight transaction data halves of 9, the host read
# return buffer of 12 and the host write data buffer of 13
HOME_SYNTH_PARAMS := SfSets=2048
HOME_SYNTH_SDC := syn/chc_home.sdc
HOME_SYNTH_MACROS := fakeregfile_128x64=576 fakeregfile_64x64=72 fakeregfile_32x46=25

# each run fails on a missing report, a macro count other than the expected one, a clock other
# than 3,000 ps, or a negative slack by the estimate or in the written netlist
.PHONY: synth synth-dcc synth-home
.NOTPARALLEL: synth
synth: synth-dcc synth-home

synth-dcc: | $(BUILD)
	@mkdir -p $(BUILD)/synth
	@$(call SYNTH_RUN,$(BUILD)/synth) > $(BUILD)/synth/synth.log 2>&1 || \
	  { tail -40 $(BUILD)/synth/synth.log; echo "synth: synthesis of $(SYNTH_TOP) failed"; exit 1; }
	@$(call SYNTH_CHECK,$(BUILD)/synth) --clock $(SYNTH_CLOCK) --met

synth-home: SYNTH_TOP := chc_home
synth-home: SYNTH_PARAMS := $(HOME_SYNTH_PARAMS)
synth-home: SYNTH_FILES = $(HOME_FILES)
synth-home: SYNTH_SDC := $(HOME_SYNTH_SDC)
synth-home: SYNTH_MACROS := $(HOME_SYNTH_MACROS)
synth-home: | $(BUILD)
	@mkdir -p $(BUILD)/synth-home
	@$(call SYNTH_RUN,$(BUILD)/synth-home) > $(BUILD)/synth-home/synth.log 2>&1 || \
	  { tail -40 $(BUILD)/synth-home/synth.log; echo "synth: synthesis of $(SYNTH_TOP) failed"; exit 1; }
	@$(call SYNTH_CHECK,$(BUILD)/synth-home) --clock $(SYNTH_CLOCK) --met

.PHONY: mutants
mutants:
	python3 mutants/run.py --jobs $(JOBS)
	@if grep -qv '^\s*\(#\|$$\)' mutants/home_enabled.txt; then \
	  python3 mutants/run.py --jobs $(JOBS) --table mutants/home_table.tsv \
	    --enabled mutants/home_enabled.txt; \
	else \
	  echo "mutants: no unit of the home agent is enabled in mutants/home_enabled.txt"; \
	fi

# protocol and pipeline models, run outside CI; each check must end within five minutes
MODELS := protocol pipeline slice
MODEL_THREADS ?= 3

.PHONY: model
model: | $(BUILD)
	@command -v rumur > /dev/null || { echo "model: rumur is not installed"; exit 1; }
	@mkdir -p $(BUILD)/model
	@set -e; for name in $(MODELS); do \
	  rumur --quiet --threads $(MODEL_THREADS) --output $(BUILD)/model/$$name.c model/$$name.m; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  status=0; timeout 300 $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/model/$$name.log; then \
	    tail -60 $(BUILD)/model/$$name.log; \
	    echo "model: $$name failed (exit $$status, 124 is the five-minute limit)"; exit 1; \
	  fi; \
	  echo "model: $$name $$(grep -E 'states, .* rules fired' $(BUILD)/model/$$name.log | tr -s ' \t' ' ')"; \
	done
	@echo "model: passed"

# the regression list under Verilator, one build per top and define set
VERILATOR_RUN = python3 dv/run_verilator.py --list dv/regress.txt --known dv/known_failures_verilator.txt \
  --jobs $(JOBS)

.PHONY: test-verilator coverage
test-verilator:
	$(VERILATOR_RUN) --out $(BUILD)/verilator $(if $(ONLY),--only '$(ONLY)')

# line and branch coverage of the shipped rtl over every run of the list
coverage:
	@mkdir -p $(BUILD)/coverage
	@status=0; \
	$(VERILATOR_RUN) --coverage --out $(BUILD)/coverage --merge $(BUILD)/coverage/coverage.dat \
	  || status=1; \
	python3 dv/coverage_report.py $(BUILD)/coverage/coverage.dat \
	  --exclusions dv/coverage_exclusions.txt --missed $(BUILD)/coverage/missed.txt || status=1; \
	exit $$status

# layouts under the stock flow, run outside CI: the device at Sets=16 (64 KiB per instance) and
# the home agent at 64 filter sets, each from its own config and SDC. Each is synthesized at its
# layout size, laid out to the end, failed by syn/pnr/check_layout.py on any missing report or
# unmet figure, and its routed netlist then checked against the RTL. Both are run, whatever the
# first one gives
PNR_STAGE ?= finish
PNR_DIR = $(abspath $(BUILD))/pnr/$(SYNTH_TOP)
PNR_CONFIG := syn/pnr/chc_dcc.mk
PNR_NICKNAME := chc_dcc_16
PNR_EQUIVALENCE := equivalence NETLIST
PNR_MACROS := fakeregfile_128x64=116 fakeregfile_64x64=16 fakeregfile_32x46=56
HOME_PNR_MACROS := fakeregfile_64x64=112 fakeregfile_32x46=25

DCC_PNR_NETLIST := $(BUILD)/pnr/chc_dcc/synth/chc_dcc.v
HOME_PNR_NETLIST := $(BUILD)/pnr/chc_home/synth/chc_home.v

$(DCC_PNR_NETLIST): SYNTH_PARAMS := Sets=16
$(DCC_PNR_NETLIST): SYNTH_MACROS := $(PNR_MACROS)
$(DCC_PNR_NETLIST): $(RTL_FILES) $(SYNTH_SDC)

$(HOME_PNR_NETLIST): SYNTH_TOP := chc_home
$(HOME_PNR_NETLIST): SYNTH_FILES = $(HOME_FILES)
$(HOME_PNR_NETLIST): SYNTH_SDC := $(HOME_SYNTH_SDC)
$(HOME_PNR_NETLIST): SYNTH_PARAMS := SfSets=64
$(HOME_PNR_NETLIST): SYNTH_MACROS := $(HOME_PNR_MACROS)
$(HOME_PNR_NETLIST): $(HOME_FILES) $(HOME_SYNTH_SDC)

$(DCC_PNR_NETLIST) $(HOME_PNR_NETLIST): | $(BUILD)
	@mkdir -p $(@D)
	@$(call SYNTH_RUN,$(@D)) > $(@D)/synth.log 2>&1 || \
	  { tail -40 $(@D)/synth.log; echo "pnr: $(SYNTH_TOP): synthesis failed"; exit 1; }
	@$(call SYNTH_CHECK,$(@D)) --clock $(SYNTH_CLOCK)

.PHONY: pnr pnr-dcc pnr-home
pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-dcc || status=1; \
	$(MAKE) --no-print-directory pnr-home || status=1; \
	if [ $$status = 0 ]; then echo "pnr: passed, chc_dcc and chc_home"; \
	else echo "pnr: FAILED, see the lines above"; fi; \
	exit $$status

pnr-home: SYNTH_TOP := chc_home
pnr-home: SYNTH_SDC := $(HOME_SYNTH_SDC)
pnr-home: PNR_CONFIG := syn/pnr/chc_home.mk
pnr-home: PNR_NICKNAME := chc_home_64
pnr-home: PNR_EQUIVALENCE := equivalence-home HOME_NETLIST

# the flow is told that its copied netlist and SDC are old, so results of another netlist or SDC
# are dropped before it starts. The reports are read even when the flow stops, so that make prints
# the figures it reached
pnr-dcc: $(DCC_PNR_NETLIST)
	@$(PNR_LAYOUT)
pnr-home: $(HOME_PNR_NETLIST)
	@$(PNR_LAYOUT)

define PNR_LAYOUT
status=0; \
echo "pnr: $(SYNTH_TOP): layout to stage $(PNR_STAGE) in $(PNR_DIR)/flow"; \
results=$(PNR_DIR)/flow/results/asap7/$(PNR_NICKNAME)/base; \
if [ -e $$results/1_2_yosys.v ] && \
   ! { cmp -s $< $$results/1_2_yosys.v && cmp -s $(SYNTH_SDC) $$results/1_2_yosys.sdc; }; then \
  echo "pnr: $(SYNTH_TOP): the netlist or SDC has changed, so the earlier flow results are dropped"; \
  rm -rf $(PNR_DIR)/flow; \
fi; \
$(call PNR_RUN,$(PNR_DIR)/flow,$(abspath $<),$(PNR_STAGE)) > $(PNR_DIR)/flow.log 2>&1 || \
  { tail -20 $(PNR_DIR)/flow.log; echo "pnr: $(SYNTH_TOP): the flow stopped before $(PNR_STAGE)"; \
    status=1; }; \
python3 syn/pnr/check_layout.py --flow $(PNR_DIR)/flow --design asap7/$(PNR_NICKNAME)/base \
  --stage $(PNR_STAGE) --label $(SYNTH_TOP) || status=1; \
if [ $$status = 0 ]; then \
  $(MAKE) --no-print-directory $(PNR_EQUIVALENCE)=$(PNR_DIR)/flow/results/asap7/$(PNR_NICKNAME)/base/6_final.v \
    || { echo "pnr: $(SYNTH_TOP): FAILED, the routed netlist is not proved equal to the RTL"; status=1; }; \
else \
  echo "pnr: $(SYNTH_TOP): FAILED, the routed netlist is not checked against the RTL, because the layout failed"; \
fi; \
if [ $$status = 0 ]; then echo "pnr: $(SYNTH_TOP): passed, layout and equivalence"; fi; \
exit $$status
endef

# top-level tests on the synthesized Sets=16 netlist in all four instances, from X, outside CI.
# The second test resets one instance in mid-traffic.
GLS_TESTS ?= hot_set reset_one_instance
GLS_SEED ?= 1
GLS_PLUSARGS ?= +TIMEOUT=40000
GLS_JOBS ?= 1
GLS_TIMEOUT ?= 1800
GLS_CELLS := $(addprefix $(ASAP7)/verilog/stdcell/, asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GLS_FILES := $(filter %_pkg.sv,$(RTL_FILES)) rtl/chc_macro_models.f dv/gls/chc_dcc_gates.sv \
  dv/gls/chc_gls_known.sv dv/tb/tb.f

.PHONY: gls
gls: $(DCC_PNR_NETLIST)
	@status=0; for test in $(GLS_TESTS); do \
	  python3 dv/gls/run_gls.py --sim '$(GLS_RUN)' --netlist $< \
	    --design $(BUILD)/pnr/chc_dcc/synth/reports/design.rpt --cells $(GLS_CELLS) --files $(GLS_FILES) \
	    --test $$test --seed $(GLS_SEED) --plusargs '$(GLS_PLUSARGS)' --threads $(GLS_JOBS) \
	    --timeout $(GLS_TIMEOUT) --out $(BUILD)/gls || status=1; \
	done; exit $$status

# one top-level test on the synthesized SfSets=64 home agent, alone at its ports, from X, outside
# CI. The test resets the home in mid-traffic and again during the init walk
GLS_HOME_TESTS ?= port_home_reset
GLS_HOME_FILES := $(filter %_pkg.sv,$(HOME_FILES)) rtl/chc_macro_models.f \
  dv/gls/chc_home_gates.sv dv/gls/chc_gls_home_known.sv dv/home_port/home_port.f

.PHONY: gls-home
gls-home: $(HOME_PNR_NETLIST)
	@status=0; for test in $(GLS_HOME_TESTS); do \
	  python3 dv/gls/run_gls.py --sim '$(GLS_RUN)' --netlist $< \
	    --design $(<D)/reports/design.rpt --cells $(GLS_CELLS) --files $(GLS_HOME_FILES) \
	    --test $$test --seed $(GLS_SEED) --plusargs '$(GLS_PLUSARGS)' --threads $(GLS_JOBS) \
	    --timeout $(GLS_TIMEOUT) --out $(BUILD)/gls-home || status=1; \
	done; exit $$status

# equivalence with the RTL, run outside CI. Without NETLIST the netlist of the Sets=16 instance
# that keeps the units is checked unit by unit. NETLIST names a flat netlist of that instance, such
# as the layout's, or a layout database (.odb) from which the router writes one. HOME_NETLIST names
# one of the home agent at 64 filter sets for equivalence-home. A flat netlist is proved equal to a
# flat synthesis of its block, and that synthesis equal to the RTL
EQC_DIR = $(abspath $(BUILD))/equivalence
EQC_PARAMS := Sets=16
EQC_UNITS := chc_port chc_bank chc_mshr chc_wbt chc_snoop chc_link chc_own
# time and memory of each check, in s and GB. The device's check against the RTL ran out of its
# memory at 9 and 10 GB before the stages of the synthesis were read, and passed within 16 GB
EQC_BUDGET ?= 1800
EQC_RSS ?= 16
NETLIST ?=
HOME_NETLIST ?=
EQC_FLAT_NETLISTS := $(BUILD)/equivalence/flat/in/chc_dcc.v $(BUILD)/equivalence/home/in/chc_home.v

$(BUILD)/equivalence/flat/in/chc_dcc.v $(BUILD)/equivalence/units/in/chc_dcc.v: SYNTH_PARAMS := $(EQC_PARAMS)
$(BUILD)/equivalence/flat/in/chc_dcc.v $(BUILD)/equivalence/units/in/chc_dcc.v: SYNTH_MACROS := $(PNR_MACROS)
$(BUILD)/equivalence/flat/in/chc_dcc.v: $(RTL_FILES) $(SYNTH_SDC)

$(BUILD)/equivalence/home/in/chc_home.v: SYNTH_TOP := chc_home
$(BUILD)/equivalence/home/in/chc_home.v: SYNTH_FILES = $(HOME_FILES)
$(BUILD)/equivalence/home/in/chc_home.v: SYNTH_SDC := $(HOME_SYNTH_SDC)
$(BUILD)/equivalence/home/in/chc_home.v: SYNTH_PARAMS := SfSets=64
$(BUILD)/equivalence/home/in/chc_home.v: SYNTH_MACROS := $(HOME_PNR_MACROS)
$(BUILD)/equivalence/home/in/chc_home.v: $(HOME_FILES) $(HOME_SYNTH_SDC)

# flat synthesis with its stages, then the reference
$(EQC_FLAT_NETLISTS): | $(BUILD)
	@mkdir -p $(@D)
	@$(call EQC_SYNTH_FLAT,$(@D:%/in=%)) > $(@D:%/in=%)/synth.log 2>&1 || \
	  { tail -40 $(@D:%/in=%)/synth.log; echo "equivalence: synthesis of $(SYNTH_TOP) failed"; exit 1; }
	@$(call SYNTH_CHECK,$(@D))
	@$(call EQC_REF,$(@D:%/in=%)) > $(@D:%/in=%)/ref.log 2>&1 || \
	  { tail -40 $(@D:%/in=%)/ref.log; echo "equivalence: no reference of $(SYNTH_TOP)"; exit 1; }

$(BUILD)/equivalence/units/in/chc_dcc.v: $(RTL_FILES) $(SYNTH_SDC) | $(BUILD)
	@mkdir -p $(BUILD)/equivalence/units/in
	@$(call EQC_SYNTH_UNITS,$(BUILD)/equivalence/units) > $(BUILD)/equivalence/units/synth.log 2>&1 || \
	  { tail -40 $(BUILD)/equivalence/units/synth.log; echo "equivalence: synthesis failed"; exit 1; }
	@$(call SYNTH_CHECK,$(BUILD)/equivalence/units/in)

# $(1) is the check's folder, $(2) the netlist or layout database to check
define EQC_LAYOUT_CHECK
set -e; \
test -n "$(2)" -a -f "$(2)" || { echo "equivalence: netlist '$(2)' is missing"; exit 1; }; \
rm -f $(1)/in/layout.v; \
case "$(2)" in \
  *.odb) $(call EQC_LAYOUT_NETLIST,$(abspath $(2)),$(1)/in/layout.v) \
           > $(1)/layout_netlist.log 2>&1 || \
         { tail -20 $(1)/layout_netlist.log; echo "equivalence: no netlist from $(2)"; exit 1; } ;; \
  *) cp "$(2)" $(1)/in/layout.v ;; \
esac; \
$(call EQC_RUN_FLAT,$(1),layout,in/layout.v)
endef

.PHONY: equivalence equivalence-home
ifeq ($(NETLIST),)
equivalence: $(BUILD)/equivalence/units/in/chc_dcc.v
	@$(call EQC_RUN_UNITS,$(EQC_DIR)/units)
else
equivalence: $(BUILD)/equivalence/flat/in/chc_dcc.v
	@$(call EQC_LAYOUT_CHECK,$(EQC_DIR)/flat,$(NETLIST))
endif

equivalence-home: SYNTH_TOP := chc_home
equivalence-home: SYNTH_SDC := $(HOME_SYNTH_SDC)
equivalence-home: $(BUILD)/equivalence/home/in/chc_home.v
	@$(call EQC_LAYOUT_CHECK,$(EQC_DIR)/home,$(HOME_NETLIST))
