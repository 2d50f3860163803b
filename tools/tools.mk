# Team tool commands. Everything else in the build refers to these variables.

# simulator: SystemVerilog testbenches and C++ harnesses
SIM_RUN      ?= poppy sim
SIM_VERILATE ?= poppy verilate
# options for a random two-state start of one module: printf format of seed and module
SIM_RANDOM_START_FMT ?= --two-state=random:%s --two-state-module %s
# option that ends a simulation at its first error, for the mutant rows, whose verdict needs no more
SIM_FIRST_ERROR_STOP ?= --stop-after-errors 1

# structural check of the elaborated design
ELAB_CHECK   ?= gatesyn lint --rules chip --no-latches

# versions, for the logs
TOOL_VERSIONS = poppy --version; gatesyn --version

# presence of the team tools, checked by CI before anything runs
TEAM_TOOLS = poppy gatesyn

.PHONY: tools-check
tools-check:
	@missing=0; for tool in $(TEAM_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "required tool '$$tool' is not installed"; missing=1; }; \
	done; exit $$missing
