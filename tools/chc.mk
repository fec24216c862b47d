# tool bindings for the project Makefile

SIM_VERSION_CMD := poppy --version

# {files} {top} {seed} {plusargs} {defines} {workdir} are filled in by dv/run_tests.py
SIM_RUN := poppy sim --error-exit 1 {defines} -Irtl -Idv/tb {files} --top {top} --seed {seed} {plusargs}

# random start state of every flop of the named module
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module chc_dcc

ELAB_VERSION_CMD := gatesyn --version
ELAB_RUN = gatesyn lint --top chc_dcc --rules chip --no-latches --portable \
  --ours rtl/macro_models/fakeregfile_32x46.v \
  --ours rtl/macro_models/fakeregfile_64x64.v \
  --ours rtl/macro_models/fakeregfile_128x64.v \
  -Irtl $(1) $(RTL_FILES)

TOOLS_NEEDED := poppy gatesyn verilator slang python3

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(SIM_VERSION_CMD); $(ELAB_VERSION_CMD); verilator --version; slang --version | head -1
