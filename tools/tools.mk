# Team tool commands. Everything else in the build refers to these variables.

# simulator: SystemVerilog testbenches and C++ harnesses
SIM_RUN      ?= poppy sim
SIM_VERILATE ?= poppy verilate
SIM_SEED_OPT ?= --seed
SIM_RANDOM_START ?= --two-state=random:$(1) --two-state-module $(2)

# structural check of the elaborated design
ELAB_CHECK   ?= gatesyn lint --rules chip --no-latches

# versions, for the logs
TOOL_VERSIONS = poppy --version; gatesyn --version
