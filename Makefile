SHELL := /bin/bash
.DEFAULT_GOAL := all

include tools/chc.mk

BUILD ?= build
JOBS ?= $(shell nproc)
ONLY ?=

RTL_FILES := $(addprefix rtl/,$(shell grep -v '^\s*\#' rtl/chc_dcc.f))
MACRO_FILES := $(addprefix rtl/,$(shell cat rtl/chc_macro_models.f))

# shipped builds: the product and the layout size
BUILD_SETS := 256 16

.PHONY: all lint elab test model clean

all: lint test elab

lint:
	@set -e; for sets in $(BUILD_SETS); do \
	  echo "lint: Verilator -Wall, Sets=$$sets"; \
	  verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt $(RTL_FILES) $(MACRO_FILES) \
	    --top-module chc_dcc -GSets=$$sets; \
	  echo "lint: slang, Sets=$$sets"; \
	  slang --quiet -Irtl $(RTL_FILES) $(MACRO_FILES) --top chc_dcc -G Sets=$$sets; \
	done
	@echo "lint: passed"

$(BUILD):
	mkdir -p $(BUILD)

elab: | $(BUILD)
	@set -e; for sets in $(BUILD_SETS); do \
	  echo "elab: synthesis lint of chc_dcc, Sets=$$sets"; \
	  $(call ELAB_RUN,-GSets=$$sets) > $(BUILD)/elab_$$sets.log 2>&1 || { tail -40 $(BUILD)/elab_$$sets.log; exit 1; }; \
	  tail -3 $(BUILD)/elab_$$sets.log; \
	done
	@echo "elab: passed"

test:
	@mkdir -p $(BUILD)/test
	python3 dv/run_tests.py --sim '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)' \
	  --random-init-suites top:chc_dcc,bank:chc_bank,trk:chc_mshr --list dv/regress.txt --known dv/known_failures.txt \
	  --jobs $(JOBS) --out $(BUILD)/test $(if $(ONLY),--only '$(ONLY)')

model:
	bash model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)
