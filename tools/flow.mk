# tool commands for the flow; every other file names the step, not the tool

# the compile cache is shared by every run of one make call, the mutant copies included;
# deferred, because the Makefile sets BUILD after this include
SIM             = poppy sim --stop-after-errors 200 --cache $(abspath $(BUILD))/sim-cache
SIM_VERSION    := poppy --version
SIM_RANDOM     := --two-state=random:1 --two-state-module lgn_cofdm_rx

ELAB_CHECK     := gatesyn lint --rules chip --no-latches
ELAB_VERSION   := gatesyn --version

LINT_VERILATOR := verilator --lint-only -Wall
LINT_SLANG     := slang --quiet
FORMAT_CHECK   := verible-verilog-format --verify

TOOL_BINARIES  := poppy gatesyn verilator slang python3
