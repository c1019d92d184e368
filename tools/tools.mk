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
# The clock gate of CLOCK_GATE_MODULE holds the one latch allowed. Every other
# top keeps it as a black box and is read with latches barred, so a latch
# anywhere else still fails. The gate's own build is read without the bar, and
# its latch warning must then match its waiver in the elab waivers.
elab_latch_options = $(if $(filter $(CLOCK_GATE_MODULE),$(1)),,--no-latches $(addprefix --blackbox ,$(CLOCK_GATE_MODULE)))
ELAB_RUN = $(GATESYN) lint --top $(2) --rules chip $(call elab_latch_options,$(2)) -f $(1) > $(3) 2>&1

# lines of a synthesis-lint log that are warnings, for the waiver check of elab
ELAB_WARNING_PATTERN := ^Warning:

# the same with the platform macros as port-only blackboxes
ELAB_MACROS_RUN = $(GATESYN) lint --top $(2) --rules chip --no-latches \
	--ours $(MACRO_BLACKBOXES) --empty-blackboxes +define+MT_USE_MACROS $(4) -f $(1) > $(3) 2>&1

# synthesis: $(call SYNTH_RUN,file list,top,sdc,netlist,log), libraries in SYNTH_LIBS with the macros last
SYNTH_THREADS ?= 4
SYNTH_RUN = $(GATESYN) --top $(2) $(addprefix --lib ,$(SYNTH_LIBS)) --threads $(SYNTH_THREADS) \
	--sdc $(3) --same-polarity +define+MT_USE_MACROS -o $(4) -f $(1) > $(5) 2>&1

# synthesis with timing reports at the slow corner, by synth.tcl:
# $(call SYNTH_TIMED_RUN,file list,top,sdc,folder,log,parameters,black boxes,box libraries),
# with SYNTH_LIBS (macros last), the cell patterns of SYNTH_DONT_USE, the barred
# cells of SYNTH_PLACED_CELLS that a source may place, parameters
# of the top as name=value words, and modules kept as black boxes with the
# Liberty files that time them. The folder gets the netlist
# <top>.v, the stages for the equivalence check and the reports, among them
# summary.tsv, worst_paths.tsv and ideal_paths.tsv, whose columns
# SYNTH_SUMMARY_COLUMNS, SYNTH_PATH_COLUMNS and SYNTH_IDEAL_COLUMNS name.
SYNTH_SCRIPT := $(abspath tools/synth.tcl)
SYNTH_EFFORT ?= medium
# gatesyn sizes cells down to the clock, so a slack near zero is usual. The
# last column holds the spare time that its note FLOW-041 gives for a build for
# speed, or "-" where the clock is not loose.
SYNTH_TIMED_RUN = $(GATESYN) $(SYNTH_SCRIPT) -top $(2) -f $(1) -sdc $(3) -out $(4) \
	-threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) $(addprefix -lib ,$(SYNTH_LIBS)) \
	$(addprefix -lib ,$(8)) $(foreach p,$(SYNTH_DONT_USE),-dont_use '$(p)') \
	$(foreach c,$(SYNTH_PLACED_CELLS),-placed_cell '$(c)') $(addprefix -param ,$(6)) \
	$(addprefix -blackbox ,$(7)) \
	-define MT_USE_MACROS -reset rst_n > $(5) 2>&1 && \
	spare=$$(sed -n 's/.*FLOW-041.*some \([0-9]*\) ps to spare.*/\1/p' $(5)) && \
	sed -i "s/$$/\t$${spare:--}/" $(4)/summary.tsv
SYNTH_SUMMARY_COLUMNS := unit cells registers macros area_um2 wns_ps wns_ideal_ps tns_ideal_ps port_to_port \
	speed_spare_ps
SYNTH_PATH_COLUMNS := unit slack_ps start end depth
SYNTH_IDEAL_COLUMNS := unit slack_ps start end endpoints depth max_fanout wide_delay_ps

# equivalence of a netlist with its reference: $(call EQCHECK_RUN,job file,log)
EQCHECK_RUN = $(EQCHECK) --config $(1) > $(2) 2>&1

# Equivalence of a synthesized or routed netlist with its RTL:
# $(call EQUIV_NETLIST_RUN,file list,top,netlist,stages folder,folder,libraries,parameters,black boxes)
# with parameters of the top as name=value words, as given to synthesis, and
# modules that both sides keep as black boxes, compared at their pins.
# The checker reads no gzip and refuses inputs in its working folder, so the
# folder gets plain copies of the libraries, and the reference, the netlist and
# the stages of synthesis go one folder below it. Only exit 0 passes.
EQCHECK_BUDGET_S ?= 1800
EQCHECK_THREADS ?= 4
define EQUIV_NETLIST_RUN
(rm -rf $(5) && mkdir -p $(5)/in/libs && \
for lib in $(6); do \
	case $$lib in *.gz) gunzip -c $$lib > $(5)/in/libs/$$(basename $$lib .gz) ;; *) cp $$lib $(5)/in/libs/ ;; esac; \
done && \
cp $(3) $(5)/in/net.v && cp -r $(4) $(5)/in/stages && \
$(GATESYN) ref --top $(2) $(addprefix --lib ,$(6)) +define+MT_USE_MACROS $(addprefix -G ,$(7)) \
	$(addprefix --blackbox ,$(8)) -f $(1) \
	-o $(5)/in/ref.v --findings $(5)/in/ref.found > $(5)/ref.log 2>&1 && \
{ echo "input_paths:"; \
	echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	echo "verilog_design1_top: '$(2)'"; \
	echo "verilog_design2_top: '$(2)'"; \
	echo "liberty_files: [$$(cd $(5) && ls in/libs/*.lib | sed "s/.*/'&'/" | paste -sd,)]"; \
	echo "mode: replace"; \
	echo "golden_x: free"; \
	echo "coarse_cells: true"; \
	echo "clock: ['clk']"; \
	echo "hints: ['in/stages']"; \
	echo "budget_wall_s: $(EQCHECK_BUDGET_S)"; \
	echo "threads: $(EQCHECK_THREADS)"; } > $(5)/job.yaml && \
cd $(5) && $(EQCHECK) --config job.yaml > check.log 2>&1)
endef

# place and route runs the stock flow with this executable in place of OpenROAD
LAYOUT_EXE = $(shell command -v $(LAYPNR))

# tool versions for the record
TOOL_VERSIONS = $(GATESYN) --version; $(POPPY) --version; $(EQCHECK) --version; $(LAYPNR) --version

# Gate-level simulation of a netlist in four states from unknown values, with
# the paths and timing checks of the cell models off:
# $(call GLS_SIM_RUN,file list,top,seed,log)
GLS_SIM_RUN = $(POPPY) sim --timescale $(SIM_TIMESCALE) -nospecify -f $(1) --top $(2) --seed $(3) > $(4) 2>&1
