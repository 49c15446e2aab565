# ============================================================================
# Makefile : lint, tests, elaboration and synthesis
# ============================================================================

SHELL         := /bin/bash
.DEFAULT_GOAL := help

BUILD         := build
PYTHON        ?= python3
VERILATOR     ?= verilator
SLANG         ?= slang
VERIBLE_FMT   ?= verible-verilog-format
RUN_TIMEOUT   ?= 1200

include tools/tools.mk

# ============================================================================
# Unit tests
# ============================================================================
UNIT_TESTS  :=
EXTRA_TESTS :=
include $(sort $(wildcard dv/unit/*/test.mk))

# Verilator writes the C++ of a test build, and its compile runs as a make
# of its own under this one, so the compile jobs of every build share the
# job slots of make -j. The C++ is written in VERILATOR_GROUPS files of each
# kind, enough to keep every core of the machine busy on a large build.
NPROC            := $(shell nproc 2> /dev/null || echo 2)
DRY_RUN          := $(findstring n,$(firstword -$(MAKEFLAGS)))
VERILATOR_GROUPS ?= $(NPROC)
# The C++ is compiled at -O0 unless NAME_VMAKE says otherwise. A unit test
# build compiled in a third of its processor time at -O0 against the
# default -Os, and its runs take a second or two either way.
VERILATOR_VMAKE  ?= OPT_FAST=-O0
TB_WAIVERS       := dv/tb_waivers.vlt
VERILATOR_TEST   := $(VERILATOR) --cc --exe --main --timing --assert -Wall \
                    --x-initial unique --x-assign unique --timescale 1ns/1ps \
                    --output-groups $(VERILATOR_GROUPS) $(TB_WAIVERS)
VERILATOR_RAND  := +verilator+rand+reset+2
# Every Verilator test build counts lines, branches and cover properties of
# the RTL, and every run writes its counts for make coverage
VERILATOR_COV   ?= --coverage-line --coverage-user -Wno-SIDEEFFECT dv/coverage/coverage.vlt

# Run-time objects of Verilator, compiled once from a small model and copied
# into every test build whose settings and run-time files are the same. A
# build that differs, or NAME_VMAKE that changes more than OPT_FAST or
# OPT_SLOW, compiles its own.
VRT_DIR   := $(BUILD)/verilator/runtime
VRT_STAMP := $(VRT_DIR)/.stamp
vrt_key    = cat $(1)/V*.mk | grep -E '^(VERILATOR_ROOT|VM_(SC|PROFC|C11|TIMING|COVERAGE|TRACE[A-Z_]*|VPI)) = |^  (verilated|-D)' | sort
vrt_share  = $(if $(filter-out OPT_FAST=% OPT_SLOW=%,$(2)),,if cmp -s <($(call vrt_key,$(1))) $(VRT_DIR)/key; \
             then cp $(VRT_DIR)/obj/verilated*.o $(1)/; fi;)

$(VRT_STAMP):
	@rm -rf $(VRT_DIR) && mkdir -p $(VRT_DIR)
	@printf 'module vrt_top;\n  initial #1 $$finish;\nendmodule\n' > $(VRT_DIR)/vrt_top.sv
	@$(VERILATOR_TEST) $(VERILATOR_COV) $(VRT_DIR)/vrt_top.sv --top-module vrt_top --Mdir $(VRT_DIR)/obj \
	  > $(VRT_DIR)/build.log 2>&1 || echo "FAIL verilator run-time objects ($(VRT_DIR)/build.log)"
	@if [[ -z "$(DRY_RUN)" && -f $(VRT_DIR)/obj/Vvrt_top.mk ]]; then \
	  $(MAKE) --no-print-directory -C $(VRT_DIR)/obj -f Vvrt_top.mk \
	  $$(sed -n 's/^  \(verilated[a-z_]*\) *\\\?$$/\1.o/p' $(VRT_DIR)/obj/Vvrt_top_classes.mk) >> $(VRT_DIR)/build.log 2>&1 \
	  && $(call vrt_key,$(VRT_DIR)/obj) > $(VRT_DIR)/key \
	  || echo "FAIL verilator run-time objects ($(VRT_DIR)/build.log)"; fi
	@touch $@

unit_list  = dv/unit/$(1)/$(1).f
unit_dir   = $(BUILD)/test/$(1)
# Tests that differ only in plusargs run on the binary of the test named by NAME_VSHARE
# NAME_VOPTS adds Verilator options to the build of one test, NAME_VMAKE
# variables to the make of its C++
unit_vbuild = $(or $($(1)_VSHARE),$(1))
unit_vdir   = $(call unit_dir,$(call unit_vbuild,$(1)))/verilator
unit_scope = $(if $(filter undefined,$(origin $(1)_DUT)),$($(1)_TOP).dut,$($(1)_DUT))
# Seeds of a test in each simulator. NAME_SEEDS are all of its seeds, and
# each runs once. Verilator runs the first seed, or NAME_VSEEDS where set,
# and the simulator the others, or NAME_PSEEDS where set. A test of one seed
# runs it in both.
unit_vseeds = $(or $($(1)_VSEEDS),$(firstword $($(1)_SEEDS)))
unit_pseeds = $(or $($(1)_PSEEDS),$(filter-out $(call unit_vseeds,$(1)),$($(1)_SEEDS)),$($(1)_SEEDS))

include dv/tb/test.mk

# Fixed-point model targets, outside CI
include dv/model/model.mk

# These helpers are expanded twice (call, then eval), hence the doubled escapes.
# A run passes when the simulator exits 0 and the testbench printed PASS.
# $(call record,LOG,STATUS,LABEL)
define record
if [[ $$$$rc -eq 0 ]] && grep -q '^PASS' $(1); then echo PASS > $(2); \
else echo FAIL > $(2); fi; echo "$$$$(cat $(2)) $(3) ($(1))"
endef

# $(call check_status,FILES)
define check_status
bad=0; for f in $(1); do [[ "$$$$(cat $$$$f 2>/dev/null)" == PASS ]] || bad=1; done; exit $$$$bad
endef

# A test that names a check in NAME_POST gets +dump=RUN.dump, and after a
# clean run the check is called with the run's path (RUN, without extension)
# and its output goes to the run's log. The run fails when the check fails.
post_args  = $(if $($(1)_POST),+dump=$(call unit_dir,$(1))/$(2).dump)
post_check = $(if $($(1)_POST),if [[ $$$$rc -eq 0 ]]; then $(call $(1)_POST,$(call unit_dir,$(1))/$(2)) \
             >> $(call unit_dir,$(1))/$(2).log 2>&1 || rc=1; fi;)

define seed_rules
.PHONY: prun-$(1)-$(2) vrun-$(1)-$(2)
prun-$(1)-$(2): $($(1)_PRE)
	@mkdir -p $(call unit_dir,$(1))
	@rm -f $(call unit_dir,$(1))/sim-$(2).status $(call unit_dir,$(1))/sim-$(2).dump
	@rc=0; timeout $$(RUN_TIMEOUT) $(call sim_run,$(call unit_list,$(1)),$($(1)_TOP),$(2),$(call unit_scope,$(1)),$($(1)_PLUSARGS) $(call post_args,$(1),sim-$(2))) \
	  > $(call unit_dir,$(1))/sim-$(2).log 2>&1 || rc=$$$$?; \
	$(call post_check,$(1),sim-$(2)) \
	$(call record,$(call unit_dir,$(1))/sim-$(2).log,$(call unit_dir,$(1))/sim-$(2).status,simulator $(1) seed $(2))

vrun-$(1)-$(2): vbuild-$(call unit_vbuild,$(1)) $($(1)_PRE)
	@mkdir -p $(call unit_dir,$(1))
	@rm -f $(call unit_dir,$(1))/verilator-$(2).status $(call unit_dir,$(1))/verilator-$(2).dump \
	  $(call unit_dir,$(1))/verilator-$(2).dat
	@rc=0; if [[ -x $(call unit_vdir,$(1))/sim ]]; then \
	  timeout $(RUN_TIMEOUT) $(call unit_vdir,$(1))/sim $(VERILATOR_RAND) +verilator+seed+$(2) \
	  +verilator+coverage+file+$(call unit_dir,$(1))/verilator-$(2).dat $($(1)_PLUSARGS) $(call post_args,$(1),verilator-$(2)) \
	  > $(call unit_dir,$(1))/verilator-$(2).log 2>&1 || rc=$$$$?; \
	else echo "no binary, see $(call unit_vdir,$(1))/build.log" > $(call unit_dir,$(1))/verilator-$(2).log; rc=1; fi; \
	$(call post_check,$(1),verilator-$(2)) \
	$(call record,$(call unit_dir,$(1))/verilator-$(2).log,$(call unit_dir,$(1))/verilator-$(2).status,verilator $(1) seed $(2))
endef

# $(call vgen_recipe,TEST): Verilator writes the C++ of a test build
define vgen_recipe
@mkdir -p $(call unit_dir,$(1))/verilator
@rm -f $(call unit_dir,$(1))/verilator/sim $(call unit_dir,$(1))/verilator/verilated
@if [[ -n "$($(1)_VREFUSE)" ]]; then \
  echo "not built: $($(1)_VREFUSE)" > $(call unit_dir,$(1))/verilator/build.log; \
  echo "FAIL verilator build $(1): $($(1)_VREFUSE)"; \
elif $(VERILATOR_TEST) $(VERILATOR_COV) $($(1)_VOPTS) $($(1)_VDEFINES) -f $(call unit_list,$(1)) --top-module $($(1)_TOP) \
  --Mdir $(call unit_dir,$(1))/verilator/obj -o ../sim \
  > $(call unit_dir,$(1))/verilator/build.log 2>&1; then \
  touch $(call unit_dir,$(1))/verilator/verilated; \
else echo "FAIL verilator build $(1) ($(call unit_dir,$(1))/verilator/build.log)"; fi
endef

define unit_rules
.PHONY: test-$(1) vtest-$(1) vgen-$(1) vbuild-$(1)
$(foreach seed,$($(1)_SEEDS),$(eval $(call seed_rules,$(1),$(seed))))

# make vgen-NAME only writes the C++. make vbuild-NAME writes it and
# compiles it in the same job, with the run-time objects made first where
# no build has made them yet. Make starts a target whose prerequisites were
# still running only after it has started every other job it can, so a
# compile that waited for its verilation as a prerequisite started late in
# CI. The compile runs as a make of its own under this one, and make runs
# every recipe line that names $$(MAKE) even under make -n, so those lines
# check DRY_RUN themselves.
vgen-$(1):
	$$(call vgen_recipe,$(1))

vbuild-$(1):
	$$(call vgen_recipe,$(1))
	@if [[ -z "$(DRY_RUN)" && -f $(call unit_dir,$(1))/verilator/verilated && ! -f $(VRT_STAMP) ]]; then \
	  mkdir -p $(dir $(VRT_DIR)) && flock $(VRT_DIR).lock $(MAKE) -s --no-print-directory $(VRT_STAMP); fi
	@if [[ -z "$(DRY_RUN)" && -f $(call unit_dir,$(1))/verilator/verilated ]]; then \
	  $(call vrt_share,$(call unit_dir,$(1))/verilator/obj,$($(1)_VMAKE)) \
	  $(MAKE) --no-print-directory -C $(call unit_dir,$(1))/verilator/obj -f V$($(1)_TOP).mk $(VERILATOR_VMAKE) $($(1)_VMAKE) \
	  >> $(call unit_dir,$(1))/verilator/build.log 2>&1 \
	  || echo "FAIL verilator build $(1) ($(call unit_dir,$(1))/verilator/build.log)"; fi

test-$(1): $(foreach seed,$(call unit_pseeds,$(1)),prun-$(1)-$(seed))
	@$(call check_status,$(foreach seed,$(call unit_pseeds,$(1)),$(call unit_dir,$(1))/sim-$(seed).status))

vtest-$(1): $(foreach seed,$(call unit_vseeds,$(1)),vrun-$(1)-$(seed))
	@$(call check_status,$(foreach seed,$(call unit_vseeds,$(1)),$(call unit_dir,$(1))/verilator-$(seed).status))
endef

$(foreach test,$(UNIT_TESTS),$(eval $(call unit_rules,$(test))))

# Registered like the others but kept out of the test target
$(foreach test,$(EXTRA_TESTS),$(eval $(call unit_rules,$(test))))

# Runs that fail today and are kept, one per line as TEST/RUN with a reason
KNOWN_FAILURES := dv/known_failures.txt

ALL_RUNS   := $(foreach test,$(UNIT_TESTS),$(foreach seed,$(call unit_pseeds,$(test)),prun-$(test)-$(seed)) \
                $(foreach seed,$(call unit_vseeds,$(test)),vrun-$(test)-$(seed)))
ALL_STATUS := $(foreach test,$(UNIT_TESTS),$(foreach seed,$(call unit_pseeds,$(test)),$(call unit_dir,$(test))/sim-$(seed).status) \
                $(foreach seed,$(call unit_vseeds,$(test)),$(call unit_dir,$(test))/verilator-$(seed).status))

# ============================================================================
# Model tests
# ============================================================================
MODEL_TESTS := $(wildcard dv/model/tests)
ifneq ($(MODEL_TESTS),)
ALL_STATUS += $(BUILD)/test/pytest/pytest.status
endif

.PHONY: pytest
pytest:
ifneq ($(MODEL_TESTS),)
	@mkdir -p $(BUILD)/test/pytest
	@rm -f $(BUILD)/test/pytest/pytest.status
	@rc=0; $(PYTHON) -m pytest -q -p no:cacheprovider dv/model > $(BUILD)/test/pytest/pytest.log 2>&1 || rc=$$?; \
	if [[ $$rc -eq 0 ]]; then echo PASS; else echo FAIL; fi > $(BUILD)/test/pytest/pytest.status; \
	echo "$$(cat $(BUILD)/test/pytest/pytest.status) model tests ($(BUILD)/test/pytest/pytest.log)"
else
	@echo "dv/model/tests is absent, model tests not run"
endif

.PHONY: test
test: $(ALL_RUNS) pytest
	@pass=0; fail=0; known=0; \
	for f in $(ALL_STATUS); do \
	  run=$${f#$(BUILD)/test/}; run=$${run%.status}; \
	  if [[ "$$(cat $$f 2>/dev/null)" == PASS ]]; then pass=$$((pass + 1)); \
	  elif grep -qx "$$run" <(sed 's/[[:space:]]*#.*//' $(KNOWN_FAILURES)); then \
	    known=$$((known + 1)); echo "known failure: $${f%.status}.log"; \
	  else fail=$$((fail + 1)); echo "failed: $${f%.status}.log"; fi; \
	done; \
	echo "$$known runs failed as listed in $(KNOWN_FAILURES)"; \
	echo "$$pass passed, $$fail failed"; \
	[[ $$fail -eq 0 ]]

# ============================================================================
# Mutants
# ============================================================================
include dv/mutants/mutants.mk

# ============================================================================
# Coverage and formal proofs
# ============================================================================
include dv/coverage/coverage.mk
include dv/formal/formal.mk

# ============================================================================
# Lint
# ============================================================================
# Every rtl/NAME.f is one build. Its tops are listed here as NAME:TOP; a build
# without an entry has the top NAME.
LINT_BUILDS ?= bxb_prims:bxb_rst_sync \
               bxb_prims:bxb_clk_gate \
               bxb_prims:bxb_ram_1r1w \
               bxb_prims:bxb_ram_sp \
               bxb_prims:bxb_fifo \
               bxb_prims:bxb_skid

RTL_BUILDS   := $(basename $(notdir $(wildcard rtl/*.f)))
RTL_WAIVERS  := $(wildcard rtl/*.vlt)
build_tops    = $(or $(patsubst $(1):%,%,$(filter $(1):%,$(LINT_BUILDS))),$(1))
LINT_TARGETS := $(foreach build,$(RTL_BUILDS),$(foreach top,$(call build_tops,$(build)),lint-$(build)-$(top)))

define lint_rules
.PHONY: lint-$(1)-$(2)
lint-$(1)-$(2):
	@mkdir -p $(BUILD)/lint/$(1)-$(2)
	@$(VERILATOR) --lint-only --quiet -Wall $(RTL_WAIVERS) -f rtl/$(1).f --top-module $(2) \
	  --Mdir $(BUILD)/lint/$(1)-$(2)/obj
	@$(SLANG) -q -Werror -f rtl/$(1).f --top $(2)
	@echo "lint $(1) $(2): clean"
endef

$(foreach build,$(RTL_BUILDS),$(foreach top,$(call build_tops,$(build)),$(eval $(call lint_rules,$(build),$(top)))))

# The bxb_top lint reads bxb_dec and bxb_cnp at the configuration of their
# own builds, so make lint leaves those two builds to it; make
# lint-bxb_dec-bxb_dec and lint-bxb_cnp-bxb_cnp still run them alone.
LINT_IN_TOP := lint-bxb_cnp-bxb_cnp lint-bxb_dec-bxb_dec

.PHONY: lint
lint: $(filter-out $(LINT_IN_TOP),$(LINT_TARGETS))

# ============================================================================
# Elaboration check
# ============================================================================
ELAB_TARGETS := $(foreach build,$(RTL_BUILDS),elab-$(build))

define elab_rules
.PHONY: elab-$(1)
elab-$(1):
	@mkdir -p $(BUILD)/elab
	@$(call elab_run,rtl/$(1).f,$(call build_tops,$(1))) > $(BUILD)/elab/$(1).log 2>&1 \
	  || { cat $(BUILD)/elab/$(1).log; echo "elab $(1): refused"; exit 1; }
	@echo "elab $(1): clean"
endef

$(foreach build,$(RTL_BUILDS),$(eval $(call elab_rules,$(build))))

.PHONY: elab
elab: $(ELAB_TARGETS)

# ============================================================================
# Synthesis
# ============================================================================
SYN_TOP     ?= bxb_top
SYN_F       ?= rtl/$(SYN_TOP).f
SYN_SDC     ?= syn/bxb.sdc
SYN_THREADS ?= 2
# Modules left as black boxes in make synth, such as SYN_BLACKBOX=bxb_cnp_lane
SYN_BLACKBOX ?=

# Units of the top that stay apart in the netlist, for figures per unit
SYN_UNITS := bxb_regs bxb_codetab bxb_load bxb_ratemat bxb_intrinsic bxb_dma \
             bxb_dec bxb_sched bxb_msgmem bxb_perm bxb_vnu bxb_cnp
SYN_KEEP  ?= $(SYN_UNITS)

# Each black box is timed by a Liberty model with the port budgets that its
# own run gets from the SDC, written from its ports by syn/box_model.py into
# the run's folder. $(call box_models,FILE_LIST,BOXES,OUT_DIR) writes them,
# $(call box_libs,BOXES,OUT_DIR) names them.
define box_models
@mkdir -p $(3)/models
@$(call synth_ports,$(1),$(2),$(3)/models/ports.json) > $(3)/models/ports.log 2>&1 \
  || { cat $(3)/models/ports.log; echo "synthesis: no ports of $(2)"; exit 1; }
@$(foreach box,$(2),$(PYTHON) syn/box_model.py $(SYN_SDC) $(3)/models/ports.json $(box) $(3)/models/$(box).lib &&) true
endef

box_libs = $(foreach box,$(1),$(2)/models/$(box).lib)

# $(call synth_build,TOP,FILE_LIST,OUT_DIR,KEPT_MODULES,BLACK_BOXES[,PORT_MODULES[,TOP_PARAMETERS[,UNTIMED]]])
# Runs synthesis and fails only where it cannot run. UNTIMED leaves the black
# boxes without models.
define synth_build
@test -f $(2) || { echo "synthesis: $(2) is missing"; exit 1; }
@rm -rf $(3) && mkdir -p $(3)
$(if $(5),$(if $(8),,$(call box_models,$(2),$(5),$(3))))
@echo "synthesis of $(1) from $(2)$(if $(5), with $(5) as black boxes)"
@$(call synth_run,$(1),$(2),$(SYN_SDC),$(3),$(4),$(5),$(6),$(7),$(if $(8),,$(call box_libs,$(5),$(3))),$(8)) \
  > $(3)/synth.log 2>&1 || { cat $(3)/synth.log; exit 1; }
endef

# $(call synth_recipe,TOP,FILE_LIST): also fails on negative slack
define synth_recipe
$(call synth_build,$(1),$(2),$(BUILD)/syn/$(1),$(if $(filter bxb_top,$(1)),$(SYN_KEEP)))
@grep -E '^(cells|registers|area) ' $(BUILD)/syn/$(1)/results.rpt
@$(call synth_slack,$(BUILD)/syn/$(1))
endef

# The whole block does not fit the build machine while the CNP keeps its
# entry rings in flops, so by default it is synthesized in parts from the
# same file list and SDC: the top with the VNU and CNP lanes as black boxes,
# then one VNU lane and one CNP lane alone, each standing for its 16
# identical copies. SYN_WHOLE=1 takes the whole block in one run. Units of
# the top part named in SYN_PORT_UNITS keep the RTL's ports, as they do in
# the run that make equiv-synth makes for its proof of the top part.
SYN_WHOLE      ?= 0
SYN_PORT_UNITS ?=
SYN_BOXES     := bxb_vnu_lane bxb_cnp_lane
SYN_PARTS     := bxb_top bxb_vnu_lane bxb_cnp_lane
SYN_COPIES    := bxb_vnu_lane:16 bxb_cnp_lane:16
SYN_PART_DIR   = $(BUILD)/syn/parts
part_report    = $(SYN_PART_DIR)/$(1)$(patsubst $(1)%,%,$(filter $(1):%,$(SYN_COPIES)))

.PHONY: synth synth-parts synth-ecn
ifeq ($(SYN_TOP)$(SYN_WHOLE),bxb_top0)
synth: synth-parts
else
synth:
	$(call synth_build,$(SYN_TOP),$(SYN_F),$(BUILD)/syn/$(SYN_TOP),$(if $(filter bxb_top,$(SYN_TOP)),$(SYN_KEEP)),$(SYN_BLACKBOX))
	@$(PYTHON) syn/syn_report.py $(BUILD)/syn/$(SYN_TOP) | tee $(BUILD)/syn/$(SYN_TOP)/summary.txt; exit $${PIPESTATUS[0]}
	@$(call synth_slack,$(BUILD)/syn/$(SYN_TOP))
endif

define synth_part_rule
.PHONY: synth-part-$(1)
synth-part-$(1):
	$$(call synth_build,$(1),rtl/bxb_top.f,$$(SYN_PART_DIR)/$(1),$$(if $$(filter bxb_top,$(1)),$$(filter-out $$(SYN_BOXES),$$(SYN_KEEP))),$$(if $$(filter bxb_top,$(1)),$$(SYN_BOXES)),$$(if $$(filter bxb_top,$(1)),$$(SYN_PORT_UNITS)))
	@$$(call synth_slack,$$(SYN_PART_DIR)/$(1)) > $$(SYN_PART_DIR)/$(1)/slack.txt 2>&1 \
	  && echo PASS > $$(SYN_PART_DIR)/$(1)/slack.status || echo FAIL > $$(SYN_PART_DIR)/$(1)/slack.status
	@echo "$$$$(cat $$(SYN_PART_DIR)/$(1)/slack.status) $(1): $$$$(head -n 1 $$(SYN_PART_DIR)/$(1)/slack.txt)"
endef

$(foreach part,$(SYN_PARTS),$(eval $(call synth_part_rule,$(part))))

# The summary is printed before the slack verdict, so a failing run still
# shows it. A report that the summary cannot read fails as well.
synth-parts: $(addprefix synth-part-,$(SYN_PARTS))
	@$(PYTHON) syn/syn_report.py $(foreach part,$(SYN_PARTS),$(call part_report,$(part))) \
	  | tee $(SYN_PART_DIR)/summary.txt; rc=$${PIPESTATUS[0]}; \
	for part in $(SYN_PARTS); do \
	  [[ "$$(cat $(SYN_PART_DIR)/$$part/slack.status 2> /dev/null)" == PASS ]] || rc=1; done; exit $$rc

synth-ecn:
	$(call synth_recipe,bxb_ecn,rtl/bxb_ecn.f)

# Every unit of the block alone, from the top's file list and SDC, so each
# one meets the port budgets by itself. The decoder, VNU and CNP leave their
# lanes as black boxes, which the part runs time on their own. Their lane
# pins stay untimed here, because a port wired straight to a lane pin takes
# the same border time as the pin and has no time of its own; the top part
# of make synth times the lane pins by the models of box_models.
SYN_UNIT_LIST := bxb_regs bxb_codetab bxb_load bxb_ratemat bxb_intrinsic bxb_dma \
                 bxb_dec bxb_sched bxb_msgmem bxb_perm bxb_vnu bxb_cnp bxb_enc
SYN_UNIT_BOXES = $(if $(filter bxb_dec,$(1)),$(SYN_BOXES),$(if $(filter bxb_vnu,$(1)),bxb_vnu_lane,$(if $(filter bxb_cnp,$(1)),bxb_cnp_lane)))
SYN_UNIT_DIR  := $(BUILD)/syn/units

# Aims other than the usual 0.85, as UNIT:AIM. bxb_perm alone meets its
# estimate at 0.85 but missed the netlist slack by 0.2 ps (div_in_h into
# the division matrix), because synthesis stops improving a path once its
# estimate meets the aim.
SYN_UNIT_AIMS ?= bxb_perm:0.80
unit_aim       = $(patsubst $(1):%,%,$(filter $(1):%,$(SYN_UNIT_AIMS)))

# A unit that cannot be synthesized leaves no report, which the table fails on
define synth_unit_rule
.PHONY: synth-unit-$(1)
synth-unit-$(1):
	@rm -rf $$(SYN_UNIT_DIR)/$(1) && mkdir -p $$(SYN_UNIT_DIR)/$(1)
	@echo "synthesis of $(1) alone$$(if $$(call SYN_UNIT_BOXES,$(1)), with $$(call SYN_UNIT_BOXES,$(1)) as black boxes)"
	@$$(call synth_run,$(1),rtl/bxb_top.f,$$(SYN_SDC),$$(SYN_UNIT_DIR)/$(1),,$$(call SYN_UNIT_BOXES,$(1)),,,,$$(if $$(call SYN_UNIT_BOXES,$(1)),untimed),$$(call unit_aim,$(1))) \
	  > $$(SYN_UNIT_DIR)/$(1)/synth.log 2>&1 || echo "synthesis of $(1) failed ($$(SYN_UNIT_DIR)/$(1)/synth.log)"
endef

$(foreach unit,$(SYN_UNIT_LIST),$(eval $(call synth_unit_rule,$(unit))))

.PHONY: synth-units synth-units-report
synth-units: $(addprefix synth-unit-,$(SYN_UNIT_LIST))
	@$(MAKE) --no-print-directory synth-units-report

synth-units-report:
	@$(PYTHON) syn/syn_report.py --units $(addprefix $(SYN_UNIT_DIR)/,$(SYN_UNIT_LIST)) \
	  | tee $(SYN_UNIT_DIR)/summary.txt; exit $${PIPESTATUS[0]}

# ============================================================================
# Equivalence of the synthesized netlist
# ============================================================================
# The parts of make synth are proved one after the other (VNU lane, top, CNP
# lane), and the top keeps the lanes as black boxes, compared at their pins.
# The top part does not fit the proof's memory in one job, so it is
# synthesized again for the proof alone, with the units of EQUIV_TOP_UNITS
# keeping the RTL's ports. Each unit is then proved alone, with the units
# inside it as black boxes, and last the top with its units as black boxes.
# Kept ports cost the top part its slack, so that run is not judged on
# slack, and the netlist and figures of make synth stay as they are. A part
# or unit that gives no answer fails like a difference and is listed at the
# end.
EQUIV_PARTS      := bxb_vnu_lane bxb_top bxb_cnp_lane
EQUIV_PART_DIR    = $(BUILD)/equiv/parts
EQUIV_TOP_UNITS  ?= $(SYN_UNITS)
EQUIV_SYN_DIR     = $(BUILD)/equiv/syn/bxb_top
EQUIV_TOP_WHOLE   = $(if $(strip $(EQUIV_TOP_UNITS)),0,1)
equiv_netlist_dir = $(if $(filter bxb_top,$(1)),$(EQUIV_SYN_DIR),$(SYN_PART_DIR)/$(1))

.PHONY: equiv-synth equiv-summary
ifeq ($(SYN_TOP)$(SYN_WHOLE),bxb_top0)
equiv-synth:
	@rc=0; for part in $(EQUIV_PARTS); do \
	  $(MAKE) --no-print-directory equiv-part-$$part || rc=1; done; \
	$(MAKE) --no-print-directory equiv-summary; exit $$rc
else
equiv-synth: synth
	@$(call equiv_run,$(SYN_TOP),$(SYN_F),$(BUILD)/syn/$(SYN_TOP)/$(SYN_TOP).v,$(BUILD)/syn/$(SYN_TOP)/stages,$(BUILD)/equiv/$(SYN_TOP)/synth,$(SYN_BLACKBOX))
endif

# Synthesis of the top part for its proof, which is not judged on slack, so
# its lanes stay untimed
.PHONY: equiv-netlist-bxb_top
equiv-netlist-bxb_top:
	$(call synth_build,bxb_top,rtl/bxb_top.f,$(EQUIV_SYN_DIR),$(filter-out $(SYN_BOXES),$(SYN_KEEP)),$(SYN_BOXES),$(EQUIV_TOP_UNITS),,untimed)
	@grep -E '^(cells|registers) ' $(EQUIV_SYN_DIR)/results.rpt

# equiv-part-NAME synthesizes the part and proves it, equiv-proof-NAME proves
# the netlist that the last synthesis of the part left
define equiv_part_rule
.PHONY: equiv-part-$(1) equiv-proof-$(1)
equiv-part-$(1): $(if $(filter bxb_top,$(1)),equiv-netlist-bxb_top,synth-part-$(1))
	@$$(MAKE) --no-print-directory equiv-proof-$(1)

equiv-proof-$(1):
ifeq ($(1)$$(EQUIV_TOP_WHOLE),bxb_top0)
	@$$(call equiv_units_run,$(1),rtl/bxb_top.f,$$(EQUIV_SYN_DIR)/$(1).v,$$(EQUIV_SYN_DIR)/stages,$$(EQUIV_PART_DIR)/$(1),$$(EQUIV_TOP_UNITS),$$(SYN_BOXES))
else
	@$$(call equiv_run,$(1),rtl/bxb_top.f,$$(call equiv_netlist_dir,$(1))/$(1).v,$$(call equiv_netlist_dir,$(1))/stages,$$(EQUIV_PART_DIR)/$(1),$$(if $$(filter bxb_top,$(1)),$$(SYN_BOXES)))
endif
endef

$(foreach part,$(EQUIV_PARTS),$(eval $(call equiv_part_rule,$(part))))

equiv-summary:
	@bad=0; for part in $(EQUIV_PARTS); do \
	  $(call equiv_passed,$(EQUIV_PART_DIR)/$$part) && result=PASS || { result=FAIL; bad=1; }; \
	  echo "$$result $$part"; { $(call equiv_summary,$(EQUIV_PART_DIR)/$$part); } | sed 's/^/  /'; \
	done; exit $$bad

# ============================================================================
# Layout
# ============================================================================
# The runs are listed in syn/pnr_runs.mk. A run synthesizes its top from its
# file list, lays it out with the stock flow from syn/config.mk and the same
# SDC, then proves the routed netlist equal to its RTL. Each step adds its
# wall time in seconds to times.txt, the flow writes its exit status to
# flow.txt and the proof its verdict to equiv.txt, all read by
# syn/pnr_summary.py.
include syn/pnr_runs.mk

PNR_BUILD     = $(abspath $(BUILD)/pnr)
PNR_TABLE     = $(PYTHON) syn/pnr_summary.py $(PNR_BUILD) $(foreach run,$(1),$(run):$($(run).top))
pnr_netlist   = $(PNR_BUILD)/$(1)/results/asap7/$($(1).top)/base/6_final.v
# A run at a reduced configuration reads its wrapper (field wrap) after its files
pnr_files     = $(if $($(1).wrap),$(PNR_BUILD)/$(1)/files.f,$($(1).files))
pnr_check_run = [[ -n "$(filter $(1),$(PNR_RUNS))" ]] || { echo "layout: no run $(1) in syn/pnr_runs.mk"; exit 1; }
elapsed       = echo "$(1) $$(( $$(date +%s) - start ))" >> $(PNR_BUILD)/$(2)/times.txt

# Flow variables of a run: every field in capitals
pnr_settings  = $(foreach field,$(filter-out $(1).top $(1).files $(1).wrap $(1).aim,$(filter $(1).%,$(.VARIABLES))),$(patsubst $(1).%,%,$(field))='$($(field))')

# Every run, then the table, which fails on any run that left no reports or
# missed a bound. The runs are independent, so make -j lays out several at
# once, each with PNR_CORES threads. The longest runs start first, so that
# the message memory does not begin when the short runs are done.
PNR_LONG  := sched msgmem codetab regs perm vnu_lane enc
PNR_ORDER  = $(foreach run,$(PNR_LONG),$(filter $(run),$(PNR_RUNS))) $(filter-out $(PNR_LONG),$(PNR_RUNS))

.PHONY: pnr pnr-table equiv
pnr:
	@rc=0; $(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_ORDER)) || rc=1; \
	$(MAKE) --no-print-directory pnr-table || rc=1; exit $$rc

# The table of the runs as they stand, without running them
pnr-table:
	@mkdir -p $(PNR_BUILD)
	@$(call PNR_TABLE,$(PNR_RUNS)) | tee $(PNR_BUILD)/summary.txt; exit $${PIPESTATUS[0]}

# A failed flow leaves the proof undone and the run's table failing
pnr-%:
	@$(call pnr_check_run,$*)
	@rm -rf $(PNR_BUILD)/$* && mkdir -p $(PNR_BUILD)/$*/syn
	@$(if $($*.wrap),cat $($*.files) > $(call pnr_files,$*) && echo $($*.wrap) >> $(call pnr_files,$*))
	@echo "layout run $*: synthesis of $($*.top) from $(call pnr_files,$*)"
	@start=$$(date +%s); \
	$(call synth_run,$($*.top),$(call pnr_files,$*),$(SYN_SDC),$(PNR_BUILD)/$*/syn,,,,,,,$($*.aim)) > $(PNR_BUILD)/$*/syn/synth.log 2>&1 \
	  || { tail -40 $(PNR_BUILD)/$*/syn/synth.log; exit 1; }; \
	$(call elapsed,synthesis,$*)
	@$(call synth_slack,$(PNR_BUILD)/$*/syn)
	@echo "layout run $*: flow in $(PNR_BUILD)/$*$(if $(call pnr_settings,$*), with $(call pnr_settings,$*))"
	@start=$$(date +%s); rc=0; \
	$(call pnr_run,$(abspath syn/config.mk),$($*.top),$(PNR_BUILD)/$*/syn/$($*.top).v,$(PNR_BUILD)/$*,$(call pnr_settings,$*)) \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || rc=$$?; \
	$(call elapsed,layout,$*); \
	if [[ $$rc -eq 0 ]]; then echo pass; else echo "fail $$rc"; fi > $(PNR_BUILD)/$*/flow.txt; \
	if [[ $$rc -ne 0 ]]; then tail -20 $(PNR_BUILD)/$*/flow.log; echo "layout run $*: the flow failed"; fi
	@-$(MAKE) --no-print-directory equiv-$*
	@$(call PNR_TABLE,$*) | tee $(PNR_BUILD)/$*/summary.txt; exit $${PIPESTATUS[0]}

# Proof of every routed netlist against the RTL of its run, then of the
# synthesized netlist of every part of make synth
equiv:
	@rc=0; $(MAKE) --no-print-directory -k $(addprefix equiv-,$(PNR_ORDER)) || rc=1; \
	$(MAKE) --no-print-directory equiv-synth || rc=1; exit $$rc

equiv-%:
	@$(call pnr_check_run,$*)
	@sed -i '/^equivalence /d' $(PNR_BUILD)/$*/times.txt 2> /dev/null; rm -f $(PNR_BUILD)/$*/equiv.txt
	@start=$$(date +%s); rc=0; \
	if [[ -f $(call pnr_netlist,$*) ]]; then \
	  $(call equiv_run,$($*.top),$(call pnr_files,$*),$(call pnr_netlist,$*),$(PNR_BUILD)/$*/syn/stages,$(PNR_BUILD)/$*/equiv) || rc=$$?; \
	  if [[ $$rc -eq 0 ]]; then echo pass; else echo "fail $$rc"; fi > $(PNR_BUILD)/$*/equiv.txt; \
	else echo "fail, no routed netlist" > $(PNR_BUILD)/$*/equiv.txt; rc=1; fi; \
	$(call elapsed,equivalence,$*); \
	echo "layout run $*: equivalence $$(cat $(PNR_BUILD)/$*/equiv.txt)"; exit $$rc

# Elaboration of every layout wrapper, one top a run, with the rules of make
# elab. The elaboration check skips the $error of a generate block, so slang
# elaborates each wrapper as well. Its warnings are left to make lint, which
# judges the RTL at the configurations of rtl/*.f.
LAYOUT_WRAPPERS := $(basename $(notdir $(wildcard syn/layout/bxb_lay_*.sv)))
LAYOUT_LIST     := $(BUILD)/elab/layout.f

$(LAYOUT_LIST): rtl/bxb_top.f $(wildcard syn/layout/bxb_lay_*.sv)
	@mkdir -p $(@D)
	@cat rtl/bxb_top.f > $@ && printf '%s\n' $(sort $(wildcard syn/layout/bxb_lay_*.sv)) >> $@

define elab_layout_rule
.PHONY: elab-layout-$(1)
elab-layout-$(1): $(LAYOUT_LIST)
	@$$(call elab_run,$(LAYOUT_LIST),$(1)) > $(BUILD)/elab/$(1).log 2>&1 \
	  || { cat $(BUILD)/elab/$(1).log; echo "elab $(1): refused"; exit 1; }
	@$(SLANG) -q -f $(LAYOUT_LIST) --top $(1) > $(BUILD)/elab/$(1).slang.log 2>&1 \
	  || { cat $(BUILD)/elab/$(1).slang.log; echo "elab $(1): refused"; exit 1; }
	@echo "elab $(1): clean"
endef

$(foreach wrapper,$(LAYOUT_WRAPPERS),$(eval $(call elab_layout_rule,$(wrapper))))

.PHONY: elab-layout
elab-layout: $(addprefix elab-layout-,$(LAYOUT_WRAPPERS))

# ============================================================================
# Gate-level simulation
# ============================================================================
# The encoder unit test runs on the synthesized netlist, which is rebuilt
# first, or on the netlist named by GLS_ENC_NETLIST (the routed one, say).
# The netlist module is renamed bxb_enc_gates behind the shell in dv/gls.
ASAP7_CELLS     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_MODELS    := $(sort $(wildcard $(ASAP7_CELLS)/*RVT*.v)) $(ASAP7_CELLS)/empty.v
GLS_ENC_DIR      = $(BUILD)/gls/enc
GLS_ENC_NETLIST ?=
GLS_TIMEOUT     ?= 3600

.PHONY: gls-enc
gls-enc: enc-vectors
ifeq ($(GLS_ENC_NETLIST),)
	$(call synth_recipe,bxb_enc,rtl/bxb_enc.f)
endif
	@mkdir -p $(GLS_ENC_DIR)
	@sed -E 's/^module bxb_enc([ (])/module bxb_enc_gates\1/' \
	  $(or $(GLS_ENC_NETLIST),$(BUILD)/syn/bxb_enc/bxb_enc.v) > $(GLS_ENC_DIR)/bxb_enc_gates.v
	@grep -q '^module bxb_enc_gates' $(GLS_ENC_DIR)/bxb_enc_gates.v \
	  || { echo "FAIL gls-enc: the netlist has no module bxb_enc"; exit 1; }
	@rc=0; timeout $(GLS_TIMEOUT) $(call gls_run,$(ASAP7_MODELS) rtl/macros/fakeregfile_128x64.sv \
	  $(GLS_ENC_DIR)/bxb_enc_gates.v,dv/gls/enc_gls.f,tb_enc,1,+vectors=$(ENC_VECTORS)/enc.vec) > $(GLS_ENC_DIR)/sim.log 2>&1 || rc=$$?; \
	if [[ $$rc -eq 0 ]] && grep -q '^PASS' $(GLS_ENC_DIR)/sim.log \
	  && grep -q 'known on [1-9][0-9]* cycles after reset, unknown on 0$$' $(GLS_ENC_DIR)/sim.log; \
	then echo "PASS gls-enc ($(GLS_ENC_DIR)/sim.log)"; \
	else echo "FAIL gls-enc ($(GLS_ENC_DIR)/sim.log)"; exit 1; fi

# The whole block runs a top-level test on its netlist at CFG_REDUCED (four
# lanes), synthesized in the parts of make synth: the wrapper
# dv/gls/bxb_top_reduced.sv with the lanes as black boxes, then one VNU lane
# and one CNP lane with the parameters that the top netlist gives its boxes.
# The joined netlist runs, behind the shell dv/gls/bxb_top_gates.sv, each
# test:vectors pair of GLS_TOP_RUNS: the reference-code test on the last
# three frames of ref_ebn0 (vectors gls_ref), and the min-max test on its
# own vectors (min-max jobs of all three fields, a written offset_mm, an EMS
# job and two encode jobs). GLS_TOP_REUSE=1 runs the netlists already in
# GLS_TOP_SYN.
GLS_TOP_DIR      = $(BUILD)/gls/top
GLS_TOP_SYN      = $(GLS_TOP_DIR)/syn
GLS_TOP_REUSE   ?= 0
GLS_TOP_RUNS    ?= ref_ebn0:gls_ref minmax:minmax
GLS_TOP_TIMEOUT ?= 5400
GLS_TOP_NETLIST  = $(GLS_TOP_SYN)/bxb_top_reduced/bxb_top_reduced.v
GLS_TOP_LANES    = $(foreach box,$(SYN_BOXES),$(GLS_TOP_SYN)/$(box)/$(box).v)
GLS_TOP_MACROS  := $(filter-out %/$(CLOCK_GATE_CELL).sv,$(MACRO_MODELS))
GLS_TOP_VECTORS  = $(foreach run,$(GLS_TOP_RUNS),$(lastword $(subst :, ,$(run))))

$(foreach vectors,$(filter-out $(TOP_TESTS),$(GLS_TOP_VECTORS)),$(eval $(call top_vectors,$(vectors))))

# $(call gls_lane_synth,LANE): one lane with the parameters of its boxes
define gls_lane_synth
@$(PYTHON) dv/gls/gls_netlist.py params $(GLS_TOP_NETLIST) $(1) > $(GLS_TOP_SYN)/$(1).params
$(call synth_build,$(1),rtl/bxb_top.f,$(GLS_TOP_SYN)/$(1),,,,$$(cat $(GLS_TOP_SYN)/$(1).params))
@grep -E '^(cells|registers|cpu|peak memory) ' $(GLS_TOP_SYN)/$(1)/results.rpt
endef

# The lane runs wait for the top netlist, which gives their parameters. A
# box with a model is written without them, so the top's lanes stay untimed.
.PHONY: gls-top-synth gls-top
gls-top-synth:
	@mkdir -p $(GLS_TOP_SYN)
	@{ cat rtl/bxb_top.f; echo dv/gls/bxb_top_reduced.sv; } > $(GLS_TOP_SYN)/bxb_top_reduced.f
	$(call synth_build,bxb_top_reduced,$(GLS_TOP_SYN)/bxb_top_reduced.f,$(GLS_TOP_SYN)/bxb_top_reduced,$(filter-out $(SYN_BOXES),$(SYN_KEEP)),$(SYN_BOXES),,,untimed)
	@grep -E '^(cells|registers|cpu|peak memory) ' $(GLS_TOP_SYN)/bxb_top_reduced/results.rpt
	$(call gls_lane_synth,bxb_vnu_lane)
	$(call gls_lane_synth,bxb_cnp_lane)

# $(call gls_top_case,TEST,VECTORS): one test on the joined netlist
define gls_top_case
echo "gate-level run of top_$(1) on vectors $(2), log in $(GLS_TOP_DIR)/sim-$(2).log"; \
rc=0; /usr/bin/time -f '%e s, peak memory %M KB' -o $(GLS_TOP_DIR)/sim-$(2).time \
  timeout $(GLS_TOP_TIMEOUT) $(call gls_run,$(ASAP7_MODELS) $(GLS_TOP_MACROS) $(GLS_TOP_DIR)/bxb_top_gates.v \
  $(GLS_TOP_LANES),dv/gls/top_gls.f,tb_top,1,+test=$(1) +vectors=$(TB_VECTOR_DIR)/$(2)) \
  > $(GLS_TOP_DIR)/sim-$(2).log 2>&1 || rc=$$?; \
echo "simulation: $$(tail -n 1 $(GLS_TOP_DIR)/sim-$(2).time)"; \
if [[ $$rc -eq 0 ]] && grep -q '^PASS' $(GLS_TOP_DIR)/sim-$(2).log \
  && grep -q 'known on [1-9][0-9]* cycles after reset, unknown on 0$$' $(GLS_TOP_DIR)/sim-$(2).log; \
then echo "PASS gls-top $(1) ($(GLS_TOP_DIR)/sim-$(2).log)"; \
else echo "FAIL gls-top $(1) ($(GLS_TOP_DIR)/sim-$(2).log)"; bad=1; fi;
endef

gls-top: $(addprefix tb-vectors-,$(GLS_TOP_VECTORS))
ifneq ($(GLS_TOP_REUSE),1)
	@$(MAKE) --no-print-directory gls-top-synth
endif
	@$(PYTHON) dv/gls/gls_netlist.py join --top $(GLS_TOP_NETLIST) --top-module bxb_top_reduced \
	  --name bxb_top_gates --out $(GLS_TOP_DIR)/bxb_top_gates.v \
	  $(foreach box,$(SYN_BOXES),--part $(box):$(GLS_TOP_SYN)/$(box)/$(box).v:$(GLS_TOP_SYN)/$(box).params)
	@bad=0; $(foreach run,$(GLS_TOP_RUNS),$(call gls_top_case,$(firstword $(subst :, ,$(run))),$(lastword $(subst :, ,$(run))))) \
	exit $$bad

# ============================================================================
# Formatting
# ============================================================================
FORMAT_FILES := $(sort $(wildcard rtl/*.sv rtl/macros/*.sv dv/*/*.sv dv/*/*/*.sv syn/layout/*.sv))

.PHONY: format format-check
format:
	@$(VERIBLE_FMT) --inplace $(FORMAT_FILES)

# With --verify the files are only checked, even beside --inplace
format-check:
	@$(VERIBLE_FMT) --verify --inplace $(FORMAT_FILES) \
	  || { echo "format-check: run make format"; exit 1; }
	@echo "format-check: clean"

# ============================================================================
# Housekeeping
# ============================================================================
.PHONY: help clean check-tools
check-tools:
	@missing=0; for tool in $(VERILATOR) verilator_coverage $(SLANG) $(SBY) $(VERIBLE_FMT) $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null 2>&1 || { echo "$$tool is not on PATH"; missing=1; }; \
	done; exit $$missing

help:
	@echo "make lint | test | elab | synth [SYN_WHOLE=1] | synth SYN_TOP=T SYN_F=F | synth-ecn | synth-units"
	@echo "make equiv-synth [SYN_WHOLE=1] | equiv-synth SYN_TOP=T SYN_F=F | equiv-part-NAME | equiv-proof-NAME | equiv-netlist-bxb_top"
	@echo "make pnr | pnr-RUN | pnr-table | equiv | equiv-RUN | elab-layout, RUN in: $(PNR_RUNS)"
	@echo "make gls-enc [GLS_ENC_NETLIST=N] | gls-top [GLS_TOP_REUSE=1]"
	@echo "make format | format-check | clean"
	@echo "make mutants | mutant-ID | mutants-all | mutants-record"
	@echo "make coverage | formal | formal-NAME"
	@echo "make test-NAME (simulator) | vtest-NAME (Verilator), NAME in: $(UNIT_TESTS)"

clean:
	rm -rf $(BUILD)
