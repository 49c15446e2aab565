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
# models, the netlist) hold no top.
gls_run     = $(POPPY) sim $(POPPY_FLAGS) -nospecify $(addprefix -v ,$(1)) -f $(2) --top $(3) --seed $(4) $(5)

# $(call sim_status,FILE): option that makes a run write how it ended to FILE
sim_status  = --status $(1)

# $(call sim_refused,FILE): true when the run was refused at the build
sim_refused = grep -qx refused $(1)

# $(call sim_ran,FILE): true when the run was built and started
sim_ran     = grep -q '^ran ' $(1)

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

# Cell behind bxb_clk_gate, a black box in the elaboration check
CLOCK_GATE_CELL ?= ICGx1_ASAP7_75t_R

# $(call elab_run,FILE_LIST,TOPS)
# The macro models are trusted, so only the wrappers around them are judged.
elab_run = $(GATESYN) lint $(addprefix --top ,$(2)) --rules chip --no-latches --blackbox $(CLOCK_GATE_CELL) \
           -D BXB_ASAP7_MACROS $(addprefix --ours ,$(MACRO_MODELS)) -f $(1)

# $(call synth_run,TOP,FILE_LIST,SDC,OUT_DIR,KEPT_MODULES,BLACK_BOXES)
synth_run = SYN_KEEP='$(5)' SYN_BLACKBOX='$(6)' SYN_THREADS='$(SYN_THREADS)' \
            $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) $(SYN_LIBS_WC) $(SYN_MACRO_LIBS)

# $(call synth_slack,OUT_DIR): prints the worst slack, fails if it is missing
synth_slack = tools/synth_slack.sh $(1)

# ----------------------------------------------------------------------------
# Equivalence (eqcheck, with the reference written by gatesyn)
# ----------------------------------------------------------------------------
# $(call equiv_run,TOP,FILE_LIST,NETLIST,STAGES_DIR,WORK_DIR)
# Only exit 0 is a proof; 2 is no answer and fails like a difference.
equiv_run = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(SYN_LIBS_WC) $(SYN_MACRO_LIBS)

# ----------------------------------------------------------------------------
# Router (laypnr under the stock OpenROAD flow)
# ----------------------------------------------------------------------------
LAYPNR      ?= $(shell command -v laypnr)
PNR_CORES   ?= $(shell nproc)

# $(call pnr_run,CONFIG,TOP,NETLIST,WORK_DIR,SETTINGS)
# SETTINGS are flow variables as VAR='VALUE' words, ahead of those of CONFIG.
pnr_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
          DESIGN_NAME=$(2) SYNTH_NETLIST_FILES=$(3) WORK_HOME=$(4) \
          OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) $(5)

# Router arguments of a run that lets wires leave the tracks to reach pins
# between them (field off_track of a layout run)
PNR_OFF_TRACK = DETAILED_ROUTE_ARGS='-spread_off_track -verbose 1 -drc_report_iter_step 5'
