# Commands of the team's simulator, synthesis, equivalence and layout tools.
# The Makefile reaches them only through the variables below.

GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

# simulation: $(call SIM_RUN,file list,top,seed,log)
SIM_TIMESCALE ?= 1ns/1ps
SIM_RUN = $(POPPY) sim --timescale $(SIM_TIMESCALE) -f $(1) --top $(2) --seed $(3) > $(4) 2>&1

# lines in a simulation log that fail a test even when the exit code is zero
SIM_ERROR_PATTERN = ^(ERROR|FATAL):

# synthesis lint: $(call ELAB_RUN,file list,top,log)
# Only the first --top gets the checks on built logic, so every top is a run of its own.
ELAB_RUN = $(GATESYN) lint --top $(2) --rules chip --no-latches -f $(1) > $(3) 2>&1

# the same with the platform macros as port-only blackboxes
ELAB_MACROS_RUN = $(GATESYN) lint --top $(2) --rules chip --no-latches \
	--ours $(MACRO_BLACKBOXES) --empty-blackboxes +define+MT_USE_MACROS $(4) -f $(1) > $(3) 2>&1

# synthesis: $(call SYNTH_RUN,file list,top,sdc,netlist,log), libraries in SYNTH_LIBS with the macros last
SYNTH_THREADS ?= 8
SYNTH_RUN = $(GATESYN) --top $(2) $(addprefix --lib ,$(SYNTH_LIBS)) --threads $(SYNTH_THREADS) \
	--sdc $(3) --same-polarity +define+MT_USE_MACROS -o $(4) -f $(1) > $(5) 2>&1

# equivalence of a netlist with its reference: $(call EQCHECK_RUN,job file,log)
EQCHECK_RUN = $(EQCHECK) --config $(1) > $(2) 2>&1

# place and route runs the stock flow with this executable in place of OpenROAD
LAYOUT_EXE = $(shell command -v $(LAYPNR))

# tool versions for the record
TOOL_VERSIONS = $(GATESYN) --version; $(POPPY) --version; $(EQCHECK) --version; $(LAYPNR) --version
