# ============================================================================
# tools.mk : commands of the team's simulator, synthesis and layout tools
# ============================================================================

# Team tools that CI needs on PATH
TEAM_TOOLS  := poppy gatesyn

# ----------------------------------------------------------------------------
# Simulator (Poppy)
# ----------------------------------------------------------------------------
POPPY       ?= poppy
POPPY_FLAGS ?= --timescale 1ns/1ps

# $(call sim_run,FILE_LIST,TOP,SEED,RANDOM_SCOPE,PLUSARGS)
# The instance under RANDOM_SCOPE starts from a random two-state value drawn
# from SEED; an empty scope starts everything from X.
sim_run = $(POPPY) sim $(POPPY_FLAGS) -f $(1) --top $(2) --seed $(3) \
          $(if $(strip $(4)),--two-state=random:$(3) --two-state-scope $(4)) $(5)

# $(call gls_run,LIBRARY_FILES,FILE_LIST,TOP,SEED,PLUSARGS)
# A netlist run with the cell models' timing paths and checks off. Every
# flop, latch and memory starts from X. The library files (cells, macro
# models, the netlist) hold no top. GLS_THREADS caps the threads of a run.
GLS_THREADS ?=
gls_run     = $(POPPY) sim $(POPPY_FLAGS) -nospecify $(if $(GLS_THREADS),--threads $(GLS_THREADS)) \
              $(addprefix -v ,$(1)) -f $(2) --top $(3) --seed $(4) $(5)

# $(call sim_status,FILE): option that makes a run write how it ended to FILE
sim_status  = --status $(1)

# $(call sim_refused,FILE): true when the run was refused at the build
sim_refused = grep -qx refused $(1)

# $(call sim_ran,FILE): true when the run was built and started, and ended
# by itself or by its error limit (a signal leaves "stopped 0")
sim_ran     = grep -qxE '(ran [0-9]+|stopped [1-9][0-9]*)' $(1)

# $(call sim_error_limit,N): option that ends a run at its Nth error
sim_error_limit = --stop-after-errors $(1)

# ----------------------------------------------------------------------------
# Synthesis and elaboration check (gatesyn)
# ----------------------------------------------------------------------------
GATESYN     ?= gatesyn
ASAP7_LIB   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow corner, RVT; the first file sets the time unit (ps)
SYN_LIBS_WC ?= $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
               $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
               $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
               $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
               $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macro views go last
SYN_MACRO_LIBS ?= $(sort $(wildcard $(ASAP7_LIB)/fakeregfile_*.lib) \
                         $(wildcard $(ASAP7_LIB)/fakeram7_*.lib))

MACRO_MODELS   ?= $(sort $(wildcard rtl/macros/*.sv))

# Cell behind bxb_clk_gate, a black box in the elaboration check and in
# every equivalence proof
CLOCK_GATE_CELL ?= ICGx1_ASAP7_75t_R

# $(call elab_run,FILE_LIST,TOPS)
# The macro models are trusted, so only the wrappers around them are judged.
elab_run = $(GATESYN) lint $(addprefix --top ,$(2)) --rules chip --no-latches --blackbox $(CLOCK_GATE_CELL) \
           -D BXB_ASAP7_MACROS $(addprefix --ours ,$(MACRO_MODELS)) -f $(1)

# $(call synth_run,TOP,FILE_LIST,SDC,OUT_DIR,KEPT_MODULES,BLACK_BOXES[,PORT_MODULES[,TOP_PARAMETERS[,BOX_MODELS[,UNTIMED[,AIM]]]]])
# PORT_MODULES, kept modules too, keep the RTL's ports, so that each one can
# be proved alone. The parameters are NAME=VALUE words. A value may be a
# sized literal, which holds a single quote, so the words go in double quotes.
# BOX_MODELS are Liberty files with a cell for every black box, which the run
# requires unless UNTIMED is given. AIM is the fraction of the period that
# synthesis aims at, 0.85 when empty.
synth_run = SYN_KEEP='$(5)' SYN_BLACKBOX='$(6)' SYN_KEEP_PORTS='$(7)' SYN_PARAMS="$(8)" SYN_THREADS='$(SYN_THREADS)' \
            SYN_BOX_MODELS='$(9)' SYN_BOX_UNTIMED='$(10)' SYN_AIM='$(11)' \
            $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) $(SYN_LIBS_WC) $(SYN_MACRO_LIBS)

# $(call synth_ports,FILE_LIST,MODULES,JSON): the ports of the modules at
# their default parameters
synth_ports = $(GATESYN) ports $(addprefix --top ,$(2)) -D BXB_ASAP7_MACROS=1 -o $(3) -f $(1)

# $(call synth_slack,OUT_DIR): prints the worst slack, fails if it is missing
synth_slack = tools/synth_slack.sh $(1)

# ----------------------------------------------------------------------------
# Equivalence (eqcheck, with the reference written by gatesyn)
# ----------------------------------------------------------------------------
EQUIV_THREADS ?= 4
EQUIV_WALL_S  ?= 1200
EQUIV_RSS_GB  ?= 10

# $(call equiv_run,TOP,FILE_LIST,NETLIST,STAGES_DIR,WORK_DIR,BLACK_BOXES)
# Only exit 0 is a proof; 2 is no answer and fails like a difference. The
# work folder gets summary.txt with the verdict, wall time, peak memory and
# unpaired registers. The clock gate cell is a black box on both sides.
equiv_run = EQUIV_BOXES='$(6)' EQUIV_GATE_CELL='$(CLOCK_GATE_CELL)' EQUIV_THREADS='$(EQUIV_THREADS)' \
            EQUIV_WALL_S='$(EQUIV_WALL_S)' EQUIV_RSS_GB='$(EQUIV_RSS_GB)' \
            tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(SYN_LIBS_WC) $(SYN_MACRO_LIBS)

# $(call equiv_units_run,TOP,FILE_LIST,NETLIST,STAGES_DIR,WORK_DIR,UNITS,BLACK_BOXES)
# Proves each unit of a netlist alone, at the parameters of its place, and
# the top with the units as black boxes. The netlist must keep the RTL's
# ports on the units (PORT_MODULES of synth_run).
equiv_units_run = EQUIV_UNITS='$(6)' EQUIV_BOXES='$(7)' EQUIV_GATE_CELL='$(CLOCK_GATE_CELL)' EQUIV_THREADS='$(EQUIV_THREADS)' \
                  EQUIV_WALL_S='$(EQUIV_WALL_S)' EQUIV_RSS_GB='$(EQUIV_RSS_GB)' \
                  tools/equiv_units.sh $(1) $(2) $(3) $(4) $(5) $(SYN_LIBS_WC) $(SYN_MACRO_LIBS)

# $(call equiv_summary,WORK_DIR): the summary lines of a proof
equiv_summary = cat $(1)/summary.txt 2> /dev/null || echo "verdict=not_run"

# $(call equiv_passed,WORK_DIR): true only if every job of the summary is a proof
equiv_passed = test -s $(1)/summary.txt && ! grep -qv ' rc=0 ' $(1)/summary.txt

# ----------------------------------------------------------------------------
# Router (laypnr under the stock OpenROAD flow)
# ----------------------------------------------------------------------------
LAYPNR      ?= $(shell command -v laypnr)
PNR_CORES   ?= $(shell nproc)

# $(call pnr_run,CONFIG,TOP,NETLIST,WORK_DIR,SETTINGS)
# SETTINGS are flow variables as VAR='VALUE' words, ahead of those of CONFIG.
# The flow's own make runs one step at a time: its rules are not written for
# parallel make, and under make -j pnr it would share the outer job slots and
# stop after the floorplan on a missing intermediate file.
pnr_run = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
          DESIGN_NAME=$(2) SYNTH_NETLIST_FILES=$(3) WORK_HOME=$(4) \
          OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) $(5)

