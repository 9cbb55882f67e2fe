# =============================================================================
# Makefile
# Lint, test and elaboration targets of Malvasia-WS and Malvasia-LSU
# =============================================================================

include tools/flow.mk

VARIANTS      := a b
BUILD         := build
MODEL_SOURCES := dv/model/mws_model.c dv/model/mws_asm.c dv/model/mws_gen.c dv/model/mws_dpi.c
LINT_FILES     = -f rtl/mws_$(1).f -f rtl/mws_macro_model.f

# BLOCK=ws or BLOCK=lsu limits lint, elab, test and the model self-tests to one
# block. Without it both blocks are taken.
BLOCK             ?= all
LSU_MODEL_SOURCES := dv/lsu/model/mws_lsu_model.c dv/lsu/model/mws_lsu_gen.c dv/lsu/model/mws_lsu_dpi.c
LSU_LINT_FILES    := -f rtl/mws_lsu.f -f rtl/mws_lsu_macro_model.f

ifeq ($(filter $(BLOCK),all ws lsu),)
  $(error BLOCK must be one of: all ws lsu)
endif
WS_ON  := $(filter $(BLOCK),all ws)
LSU_ON := $(filter $(BLOCK),all lsu)

# Verilator waivers, each with its reason:
#   DECLFILENAME  interfaces and the macro model are named by their role, not their file
LINT_WAIVERS  := -Wno-DECLFILENAME

.PHONY: all lint elab test model model-selftest-lsu lint-lsu elab-lsu coverage formal formal-planted synth pnr pnr-netlists pnr-layout pnr-check check-variant equiv equiv-rtl equiv-glue equiv-pnr equiv-planted gls mutants mutants-prove mutants-draw model-selftest check-tools $(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS))

all: lint test elab

check-tools:
	@$(TOOL_CHECK) || { echo "missing simulator or synthesis tool"; exit 1; }
	@command -v verilator >/dev/null || { echo "missing verilator"; exit 1; }
	@command -v slang >/dev/null || { echo "missing slang"; exit 1; }

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build
# -----------------------------------------------------------------------------
lint: $(if $(WS_ON),$(addprefix lint-,$(VARIANTS))) $(if $(LSU_ON),lint-lsu)

$(addprefix lint-,$(VARIANTS)): lint-%: check-tools
	verilator --lint-only -Wall $(LINT_WAIVERS) rtl/lint.vlt $(call LINT_FILES,$*) --top-module mws_top_$*
	slang --quiet $(call LINT_FILES,$*) --top mws_top_$*

lint-lsu: check-tools
	verilator --lint-only -Wall $(LINT_WAIVERS) rtl/lint.vlt $(LSU_LINT_FILES) --top-module mws_lsu_top
	slang --quiet $(LSU_LINT_FILES) --top mws_lsu_top

# -----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab: $(if $(WS_ON),$(addprefix elab-,$(VARIANTS))) $(if $(LSU_ON),elab-lsu)

$(addprefix elab-,$(VARIANTS)): elab-%: check-tools
	$(call ELAB_CMD,$*)

elab-lsu: check-tools
	$(LSU_ELAB_CMD)

# -----------------------------------------------------------------------------
# Self-checking top-level tests
# -----------------------------------------------------------------------------
test: check-tools $(if $(WS_ON),model-selftest) $(if $(LSU_ON),model-selftest-lsu)
	MWS_SIM_CMD='$(SIM_CMD)' MWS_SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' \
	  MWS_UNIT_SIM_CMD='$(UNIT_SIM_CMD)' MWS_JOINT_SIM_CMD='$(JOINT_SIM_CMD)' \
	  MWS_LSU_SIM_CMD='$(LSU_SIM_CMD)' MWS_LSU_SIM_RANDOM_INIT='$(LSU_SIM_RANDOM_INIT)' \
	  python3 dv/run_tests.py --build $(BUILD)/test --block $(BLOCK) $(if $(ONLY),--only '$(ONLY)') \
	  $(if $(VARIANT),--variant $(VARIANT)) $(if $(TEST_JOBS),--jobs $(TEST_JOBS))

# -----------------------------------------------------------------------------
# Coverage: Verilator line, branch and cover point figures
# -----------------------------------------------------------------------------
# The report is printed even when a run failed, and the target then fails.
# BLOCK=ws or BLOCK=lsu measures one block, and both are measured without it.
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	python3 dv/coverage/coverage_run.py --build $(BUILD)/coverage --jobs $(COVERAGE_JOBS) \
	  --block $(BLOCK) --model $(MODEL_SOURCES) --lsu-model $(LSU_MODEL_SOURCES) \
	  $(if $(ONLY),--only '$(ONLY)'); \
	status=$$?; \
	python3 dv/coverage/coverage_report.py --build $(BUILD)/coverage --block $(BLOCK) && exit $$status

# -----------------------------------------------------------------------------
# Mutation testing on scratch copies of the RTL
# -----------------------------------------------------------------------------
# make mutants runs the table of Malvasia-WS, then that of Malvasia-LSU once a
# unit of the LSU is enabled. MUTANTS_TABLE and IDS refer to the table of the
# block that BLOCK names, or to that of Malvasia-WS without BLOCK, and then IDS
# leaves the LSU table out. IDS picks LSU rows whether or not their unit is
# enabled.
ifeq ($(BLOCK),lsu)
  MUTANTS_TABLE ?= dv/mutants/lsu_mutants.tsv
else
  MUTANTS_TABLE ?= dv/mutants/mutants.tsv
endif
MUTANTS_JOBS        ?= 4
LSU_MUTANTS_TABLE   := $(if $(filter lsu,$(BLOCK)),$(MUTANTS_TABLE),dv/mutants/lsu_mutants.tsv)
LSU_MUTANTS_ON      := $(if $(and $(IDS),$(filter all,$(BLOCK))),,$(LSU_ON))
LSU_MUTANTS_ENABLED := dv/mutants/lsu_enabled_units.txt

mutants: check-tools
ifneq ($(WS_ON),)
	MWS_SIM_CMD='$(SIM_CMD)' MWS_SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' \
	  MWS_UNIT_SIM_CMD='$(UNIT_SIM_CMD)' \
	  python3 dv/mutants/run.py --table $(MUTANTS_TABLE) --build $(BUILD)/mutants \
	  --jobs $(MUTANTS_JOBS) --enabled dv/mutants/enabled_units.txt $(if $(IDS),--ids $(IDS)) \
	  $(if $(RECORD),--record)
endif
ifneq ($(LSU_MUTANTS_ON),)
	@units=$$(sed -n 's/#.*//; /[^[:space:]]/p' $(LSU_MUTANTS_ENABLED)) || exit 1; \
	if [ -z "$(IDS)$$units" ]; then echo "No LSU unit is enabled yet, so no LSU mutant row is run."; exit 0; fi; \
	MWS_LSU_SIM_CMD='$(LSU_SIM_CMD)' MWS_LSU_SIM_RANDOM_INIT='$(LSU_SIM_RANDOM_INIT)' \
	  MWS_UNIT_SIM_CMD='$(UNIT_SIM_CMD)' \
	  python3 dv/mutants/run.py --block lsu --table $(LSU_MUTANTS_TABLE) --build $(BUILD)/lsu_mutants \
	  --jobs $(MUTANTS_JOBS) $(if $(IDS),--ids $(IDS),--enabled $(LSU_MUTANTS_ENABLED)) $(if $(RECORD),--record)
endif

# Equivalence proofs of the surviving mutants listed in dv/mutants/equivalence.txt
# and, for Malvasia-LSU, in dv/mutants/lsu_equivalence.txt (up to about ten
# minutes each, not run in CI). IDS refers to the block that BLOCK names, as
# for mutants.
mutants-prove:
ifneq ($(WS_ON),)
	python3 dv/mutants/prove_equivalent.py --build $(BUILD)/equivalence --jobs $(MUTANTS_JOBS) \
	  $(IDS)
endif
ifneq ($(LSU_MUTANTS_ON),)
	python3 dv/mutants/prove_equivalent.py --block lsu --build $(BUILD)/equivalence \
	  --jobs $(MUTANTS_JOBS) $(IDS)
endif

# BLOCK=lsu draws into the table of Malvasia-LSU, and MUTANT_UNITS limits the
# draw to some units
mutants-draw:
	python3 dv/mutants/draw.py $(if $(filter lsu,$(BLOCK)),--block lsu) --table $(MUTANTS_TABLE) \
	  $(if $(COUNT),--count $(COUNT)) $(if $(APPEND),--append) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Reference model on its own: hand-computed results, then each case and random
# scenario fed back through the checker with planted errors that must be caught
MODEL_CASES := $(basename $(notdir $(wildcard dv/tests/cases/*.s)))
MODEL_RANDOM := random_mix random_dense random_loads random_faults random_reset random_stress

model-selftest:
	@mkdir -p $(BUILD)/model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -o $(BUILD)/model/mws_model_selftest \
	  dv/model/mws_model_selftest.c $(MODEL_SOURCES) -lm
	$(BUILD)/model/mws_model_selftest
	$(BUILD)/model/mws_model_selftest --mutate $(MODEL_CASES) $(MODEL_RANDOM)
	$(BUILD)/model/mws_model_selftest --variant B --mutate $(MODEL_CASES) $(MODEL_RANDOM)

# Malvasia-LSU reference model on its own: hand-computed cases, then planted
# errors in random traffic that its checks must report
model-selftest-lsu:
	@mkdir -p $(BUILD)/model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -DMWS_LSU_NO_SVDPI -o $(BUILD)/model/mws_lsu_model_selftest \
	  dv/lsu/model/mws_lsu_model_selftest.c $(LSU_MODEL_SOURCES)
	$(BUILD)/model/mws_lsu_model_selftest

# -----------------------------------------------------------------------------
# Protocol models of Malvasia-LSU, not run in CI (needs rumur)
# -----------------------------------------------------------------------------
model:
	@command -v rumur >/dev/null || { echo "missing rumur"; exit 1; }
	bash dv/lsu/murphi/run_models.sh $(BUILD)/murphi

# -----------------------------------------------------------------------------
# Implementation blocks
# -----------------------------------------------------------------------------
# The targets from synth to gls take the two variants of the core (a, b) and
# Malvasia-LSU (lsu), in turn but for the layouts of make pnr, which share one
# queue. VARIANT=a or VARIANT=b takes one variant, BLOCK=ws both and BLOCK=lsu
# the LSU alone. UNIT needs one of them.
ifeq ($(BLOCK),lsu)
  IMPL_BLOCKS = lsu
else ifneq ($(VARIANT),)
  IMPL_BLOCKS = $(VARIANT)
else ifeq ($(BLOCK),ws)
  IMPL_BLOCKS = $(VARIANTS)
else
  IMPL_BLOCKS = $(VARIANTS) lsu
endif
IMPL_TARGETS = synth pnr-check equiv equiv-rtl equiv-glue equiv-pnr equiv-planted gls

# Make arguments of block $$block, in a recipe's shell
IMPL_ARGS = case $$block in lsu) args="BLOCK=lsu";; *) args="BLOCK=ws VARIANT=$$block";; esac

# Target $(1) for each block of IMPL_BLOCKS in turn, going on past a failed one
define EACH_IMPL
@failed=""; for block in $(IMPL_BLOCKS); do \
  $(IMPL_ARGS); \
  $(MAKE) --no-print-directory $(1) $$args || failed="$$failed $$block"; \
done; test -z "$$failed" || { echo "$(1) failed:$$failed"; exit 1; }
endef

ifeq ($(BLOCK),lsu)
  SYN_NAME         = lsu
  SYN_TOP          = mws_lsu_top
  SYN_UNITS        = $(LSU_SYN_KEEP_UNITS)
  GLUE             = mws_lsu_glue
  MACRO_LEF        = fakeram7_256x32.lef
  EQUIV_MACRO_LIBS = $(LSU_SYN_MACRO_LIBS)
else
  SYN_NAME         = $(VARIANT)
  SYN_TOP          = mws_top_$(VARIANT)
  SYN_UNITS        = $(SYN_KEEP_UNITS)
  GLUE             = mws_glue
  MACRO_LEF        = fakeregfile_128x64.lef
endif

check-variant:
	$(if $(filter-out 1,$(words $(IMPL_BLOCKS))),$(error this target takes one block: VARIANT=a, VARIANT=b or BLOCK=lsu))
	$(if $(filter-out $(VARIANTS),$(VARIANT)),$(error VARIANT must be one of: $(VARIANTS)))
	$(if $(filter-out $(UNITS),$(UNIT)),$(error UNIT must be one of: $(UNITS)))

# -----------------------------------------------------------------------------
# Synthesis at the slow corner
# -----------------------------------------------------------------------------
ifeq ($(words $(IMPL_BLOCKS)),1)
synth: check-tools check-variant
ifeq ($(BLOCK),lsu)
	$(call LSU_SYNTH_CMD,$(BUILD)/syn/lsu)
else
	$(call SYNTH_CMD,$(VARIANT),$(BUILD)/syn/$(VARIANT))
endif
endif

# -----------------------------------------------------------------------------
# Layout unit by unit, not run in CI (PNR_TARGET picks the last stage)
# -----------------------------------------------------------------------------
# Each block is far above 40,000 cells, above which layout runs unit by unit
# (Malvasia-WS Microarchitecture, section 15), so make pnr lays out every
# unit of each block on its own, and the cells of its top module outside the
# units as one more unit (mws_glue, mws_lsu_glue). PNR_JOBS layouts run at
# once, largest netlist first. Then, for each block, it runs the sign-off
# checks on every layout, the three proofs that together take each routed
# block to the RTL, and the netlist simulation. UNIT=mws_fetch lays out one
# unit and runs its checks and its routed-netlist proof alone. A layout
# starts over when its netlist or a layout setting has changed since it
# began.
PNR_JOBS     ?= 3
UNITS         = $(SYN_UNITS) $(GLUE)
GLUE_LEFS     = $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                $(FLOW_HOME)/platforms/asap7/lef/$(MACRO_LEF)
SYN_NETLIST   = $(BUILD)/syn/$(SYN_NAME)/$(SYN_TOP).v
unit_netlist  = $(BUILD)/syn/$(SYN_NAME)/units/$(1).v
block_dir     = $(BUILD)/pnr/$(SYN_NAME)/$(1)
block_final   = $(call block_dir,$(1))/results/asap7/$(1)/base/6_final.v
PNR_BLOCKS    = $(if $(UNIT),$(UNIT),$(UNITS))
PNR_SETTINGS  = syn/config.mk syn/mws.sdc $(sort $(wildcard syn/*.tcl))

# Units of block $(1) and the layouts of IMPL_BLOCKS as BLOCK:UNIT:NETLIST
impl_units = $(if $(UNIT),$(UNIT),$(if $(filter lsu,$(1)),$(LSU_SYN_KEEP_UNITS) mws_lsu_glue,$(SYN_KEEP_UNITS) mws_glue))
LAYOUTS    = $(foreach block,$(IMPL_BLOCKS),$(foreach unit,$(call impl_units,$(block)),$(block):$(unit):$(BUILD)/syn/$(block)/units/$(unit).v))

# Steps after the layouts, for each block
PNR_STEPS  = pnr-check $(if $(UNIT),equiv-pnr,equiv gls)

$(SYN_NETLIST):
	@echo "missing $@: run make synth $(if $(filter lsu,$(BLOCK)),BLOCK=lsu,VARIANT=$(VARIANT)) first"; exit 1

$(BUILD)/syn/$(SYN_NAME)/units/%.v: $(SYN_NETLIST) syn/unit_netlist.py
	@mkdir -p $(dir $@)
	python3 syn/unit_netlist.py --netlist $(SYN_NETLIST) --unit $* --out $@ \
	  $(if $(filter $(GLUE),$*),$(foreach lef,$(GLUE_LEFS),--lef $(lef)))

pnr: check-tools
	$(if $(UNIT),$(if $(filter-out 1,$(words $(IMPL_BLOCKS))),$(error UNIT needs VARIANT=a, VARIANT=b or BLOCK=lsu)))
	@for block in $(IMPL_BLOCKS); do \
	  $(IMPL_ARGS); \
	  $(MAKE) --no-print-directory pnr-netlists $$args || exit 1; \
	done
	@mkdir -p $(BUILD)/pnr/logs; failed=""; \
	python3 syn/run_layouts.py --make "$(MAKE)" --target pnr-layout --jobs $(PNR_JOBS) \
	  --logs $(BUILD)/pnr/logs $(LAYOUTS) || failed="layouts"; \
	for block in $(IMPL_BLOCKS); do \
	  $(IMPL_ARGS); \
	  for step in $(PNR_STEPS); do \
	    $(MAKE) --no-print-directory $$step $$args $(if $(UNIT),UNIT=$(UNIT)) || failed="$$failed $$step:$$block"; \
	  done; \
	done; \
	test -z "$$failed" || { echo "pnr failed: $$failed"; exit 1; }

# Unit netlists of one block
pnr-netlists: check-variant $(foreach unit,$(PNR_BLOCKS),$(call unit_netlist,$(unit)))
	@:

# Layout of UNIT alone, without the sign-off checks. Its inputs are recorded
# in the layout's folder, which make pnr-check compares: the digests of the
# netlist and settings, and the variables given on the command line or taken
# from the environment in place of a default of syn/config.mk, which the check
# refuses.
# The flow counts its final stage done once the stage's log exists, even when
# the stage failed before the sign-off report was complete, so that log is
# removed then and the stage runs again.
PNR_INPUTS      = $(call block_dir,$(UNIT))/inputs.sha256
pnr_stage_dir   = $(call block_dir,$(UNIT))/$(1)/asap7/$(UNIT)/base
PNR_RUN_VARS    = BLOCK VARIANT UNIT BUILD PNR_JOBS PNR_CORES PNR_TARGET SYN_THREADS \
                  EQUIV_THREADS EQUIV_BUDGET GLS_TESTS PLANTED_UNIT PLANTED_CELL TEST_JOBS
CONFIG_DEFAULTS := $(shell sed -n 's/^export *\([A-Z_]*\) *?=.*/\1/p' syn/config.mk)
LAYOUT_OVERRIDES = $(strip $(filter-out $(addsuffix =%,$(PNR_RUN_VARS)),$(MAKEOVERRIDES)) \
                   $(foreach name,$(CONFIG_DEFAULTS),$(if $(filter environment%,$(origin $(name))),$(name)=$($(name)))))

pnr-layout: check-tools check-variant $(if $(UNIT),$(call unit_netlist,$(UNIT)))
	$(if $(UNIT),,$(error pnr-layout needs UNIT))
	@mkdir -p $(BUILD)/pnr/$(SYN_NAME)
	@sha256sum $(call unit_netlist,$(UNIT)) $(PNR_SETTINGS) > $(BUILD)/pnr/$(SYN_NAME)/$(UNIT).inputs
	@printf 'settings %s\n' '$(subst ','"'"',$(or $(LAYOUT_OVERRIDES),none))' >> $(BUILD)/pnr/$(SYN_NAME)/$(UNIT).inputs
	@if test -d $(call block_dir,$(UNIT)) && ! cmp -s $(BUILD)/pnr/$(SYN_NAME)/$(UNIT).inputs $(PNR_INPUTS); then \
	  echo "inputs of $(UNIT) changed: layout starts over"; rm -rf $(call block_dir,$(UNIT)); fi
	@mkdir -p $(call block_dir,$(UNIT))
	@mv $(BUILD)/pnr/$(SYN_NAME)/$(UNIT).inputs $(PNR_INPUTS)
	@log=$(call pnr_stage_dir,logs)/6_report.log; report=$(call pnr_stage_dir,reports)/6_signoff.rpt; \
	odb=$(call pnr_stage_dir,results)/6_final.odb; \
	if test -f $$log && { ! grep -qx "section end" $$report 2>/dev/null \
	    || ! test -f $$odb || test $$report -ot $$odb; }; then \
	  echo "final stage of $(UNIT) did not finish: it runs again"; rm -f $$log; fi
	$(call PNR_CMD,$(UNIT),$(call unit_netlist,$(UNIT)),$(call block_dir,$(UNIT)))

# -----------------------------------------------------------------------------
# Layout sign-off, equivalence and netlist simulation, not run in CI
# -----------------------------------------------------------------------------
ifeq ($(words $(IMPL_BLOCKS)),1)

# Every unit of the block, or UNIT alone
pnr-check: check-variant $(foreach block,$(PNR_BLOCKS),$(call unit_netlist,$(block)))
	python3 syn/check_layout.py --sdc syn/mws.sdc $(foreach file,$(PNR_SETTINGS),--setting $(file)) \
	  $(if $(UNIT),,--netlist $(SYN_NETLIST) --top $(SYN_TOP) --glue $(GLUE)) \
	  $(foreach block,$(PNR_BLOCKS),$(call block_dir,$(block)):$(block):$(call unit_netlist,$(block)))

# The routed netlist is proved link by link: the synthesized netlist against
# the RTL, its top module against the glue and the units wired as
# syn/unit_netlist.py writes them, and each routed block against its
# synthesized module
equiv: equiv-rtl equiv-glue equiv-pnr

equiv-rtl: check-tools check-variant
ifeq ($(BLOCK),lsu)
	$(call LSU_EQUIV_CMD,$(SYN_NETLIST),$(BUILD)/equiv/lsu-rtl,$(BUILD)/syn/lsu/stages)
else
	$(call EQUIV_CMD,$(VARIANT),$(SYN_NETLIST),$(BUILD)/equiv/$(VARIANT)-rtl,$(BUILD)/syn/$(VARIANT)/stages)
endif

# The units are black boxes in this proof, so it covers the glue cells and the
# nets between them, the units and the ports of the top
GLUE_PROOF = $(BUILD)/equiv/$(SYN_NAME)-glue

# Top module, unit stubs and the top rebuilt around the glue, into folder $(1)
glue_proof_files = python3 syn/unit_netlist.py --netlist $(SYN_NETLIST) --unit $(GLUE) --proof $(1) \
                   $(foreach lef,$(GLUE_LEFS),--lef $(lef))

equiv-glue: check-tools check-variant $(call unit_netlist,$(GLUE))
	rm -rf $(GLUE_PROOF) && mkdir -p $(GLUE_PROOF)/in
	$(call glue_proof_files,$(GLUE_PROOF)/in)
	cp $(call unit_netlist,$(GLUE)) $(GLUE_PROOF)/in/glue.v
	$(call EQUIV_GLUE_CMD,$(GLUE_PROOF),$(SYN_TOP))

# Target $(1) for each unit of $(2) in turn, going on past a failed one
define EACH_BLOCK
@failed=""; for block in $(2); do \
  $(MAKE) --no-print-directory $(1) UNIT=$$block || failed="$$failed $$block"; \
done; test -z "$$failed" || { echo "$(1) failed:$$failed"; exit 1; }
endef

# The routed netlist of each unit against its synthesized module
equiv-pnr: check-tools check-variant $(if $(filter 1,$(words $(PNR_BLOCKS))),$(call unit_netlist,$(PNR_BLOCKS)))
ifeq ($(words $(PNR_BLOCKS)),1)
	$(call EQUIV_PAIR_CMD,$(PNR_BLOCKS),$(call unit_netlist,$(PNR_BLOCKS)),$(call block_final,$(PNR_BLOCKS)),$(BUILD)/equiv/$(SYN_NAME)-pnr/$(PNR_BLOCKS))
else
	$(call EACH_BLOCK,equiv-pnr,$(PNR_BLOCKS))
endif

# A test of the proof itself: the synthesized module of one unit against a copy
# with one planted gate fault (syn/plant_fault.py), which must end with a
# counterexample. With PLANTED_UNIT=mws_glue (mws_lsu_glue) the fault is
# planted in a copy of the glue and the glue proof is run.
ifeq ($(BLOCK),lsu)
  PLANTED_UNIT ?= mws_lsu_smem
endif
PLANTED_UNIT ?= mws_fault_queue
PLANTED_DIR   = $(BUILD)/equiv/$(SYN_NAME)-planted/$(PLANTED_UNIT)

PLANT_FAULT   = python3 syn/plant_fault.py --netlist $(call unit_netlist,$(PLANTED_UNIT)) \
                --top $(PLANTED_UNIT) $(if $(PLANTED_CELL),--instance '$(PLANTED_CELL)')

equiv-planted: check-tools check-variant $(call unit_netlist,$(PLANTED_UNIT))
	rm -rf $(PLANTED_DIR) && mkdir -p $(PLANTED_DIR)/in
ifeq ($(PLANTED_UNIT),$(GLUE))
	$(call glue_proof_files,$(PLANTED_DIR)/in)
	$(PLANT_FAULT) --out $(PLANTED_DIR)/in/glue.v
	$(call EQUIV_GLUE_CMD,$(PLANTED_DIR),$(SYN_TOP),--expect-difference)
else
	$(PLANT_FAULT) --out $(PLANTED_DIR)/planted.v
	$(call EQUIV_PAIR_CMD,$(PLANTED_UNIT),$(call unit_netlist,$(PLANTED_UNIT)),$(PLANTED_DIR)/planted.v,$(PLANTED_DIR)/proof,--expect-difference)
endif

# Each run must exit 0 and print the testbench's PASS line and the netlist
# monitor's
GLS_TESTS ?= smoke:1 smoke:2
GLS_DIR    = $(BUILD)/gls/$(SYN_NAME)
gls_run    = $(if $(filter lsu,$(BLOCK)),$(call LSU_GLS_CMD,$(1),$(2),$(3),$(4)),$(call GLS_CMD,$(VARIANT),$(1),$(2),$(3),$(4)))

gls: check-tools check-variant
	$(if $(strip $(GLS_TESTS)),,$(error GLS_TESTS is empty))
	python3 dv/gls/gls_wrapper.py $(if $(filter lsu,$(BLOCK)),--block lsu,--variant $(VARIANT)) \
	  --netlist $(SYN_NETLIST) --out $(GLS_DIR)
	@failed=0; for run in $(GLS_TESTS); do \
	  test=$${run%:*}; seed=$${run#*:}; log=$(GLS_DIR)/$$test-$$seed.log; \
	  if $(call gls_run,$(GLS_DIR),$$log,$$test,$$seed) \
	      && grep -q "^TEST $$test seed $$seed: PASS" $$log && grep -q "^GLS result: PASS" $$log; then \
	    echo "PASS  $$test seed $$seed"; grep -E '^GLS (netlist|cycles|control)' $$log; \
	  else \
	    echo "FAIL  $$test seed $$seed: see $$log"; failed=1; \
	  fi; \
	done; exit $$failed

else

# Several blocks: each in turn
$(IMPL_TARGETS): check-tools
	$(if $(UNIT),$(error UNIT needs VARIANT=a, VARIANT=b or BLOCK=lsu))
	$(call EACH_IMPL,$@)

endif

# -----------------------------------------------------------------------------
# Formal: every proof of dv/formal, each task judged by its status file
# -----------------------------------------------------------------------------
# Proofs of Malvasia-WS: collectors (opc), load tags (ldtag), result buffers
# and bank writes (wb), fault queue (fq). Proofs of Malvasia-LSU: line tracker
# and AXI manager (lsutrack), load assembly (lsuasm), bank scheduler
# (lsusched). BLOCK picks the block as for the other targets. formal-planted
# runs each proof on a scratch copy of its unit with a planted fault and fails
# unless the proof fails.
WS_FORMAL_PROOFS  := opc ldtag wb fq
LSU_FORMAL_PROOFS := lsutrack lsuasm lsusched
FORMAL_PROOFS     ?= $(if $(WS_ON),$(WS_FORMAL_PROOFS)) $(if $(LSU_ON),$(LSU_FORMAL_PROOFS))
FORMAL_JOBS       ?= 4

formal:
	@command -v sby >/dev/null || { echo "missing sby"; exit 1; }
	rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	python3 dv/formal/run_proofs.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) $(FORMAL_PROOFS)

formal-planted:
	@command -v sby >/dev/null || { echo "missing sby"; exit 1; }
	rm -rf $(BUILD)/formal/planted && mkdir -p $(BUILD)/formal
	python3 dv/formal/run_proofs.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --planted \
	  $(FORMAL_PROOFS)

clean:
	rm -rf $(BUILD)
