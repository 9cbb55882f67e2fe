# =============================================================================
# flow.mk
# Tool commands behind the make targets
# =============================================================================

SIMULATOR      ?= poppy
SYNTHESIS      ?= gatesyn
EQUIVALENCE    ?= eqcheck
ROUTER         ?= laypnr

# Simulation: compile and run one test, with {variant} {test} {seed} {log} filled in
# by the test runner.
SIM_CMD = $(SIMULATOR) sim -f rtl/mws_macro_model.f -f rtl/mws_rtl.f rtl/top/mws_top_a.sv \
          rtl/top/mws_top_b.sv -f rtl/mws_checkers.f -f dv/tb/tb.f $(MODEL_SOURCES) \
          --top tb --timescale 1ns/1ps -G VARIANT={variant_index} --seed {seed} \
          +test={test} +seed={seed} +cases=dv/tests/cases {plusargs}

# Random start state for the reset tests
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module mws_core

# Elaboration checks: latches, loops, undriven and multiply driven nets
ELAB_CMD = $(SYNTHESIS) lint --top mws_top_$(1) --rules chip --no-latches \
           --ours rtl/ram/fakeregfile_128x64.sv -f rtl/mws_$(1).f

TOOL_CHECK = command -v $(SIMULATOR) >/dev/null && command -v $(SYNTHESIS) >/dev/null

# -----------------------------------------------------------------------------
# Synthesis at the slow corner
# -----------------------------------------------------------------------------
SYN_THREADS   ?= 8
SYN_EFFORT    ?= high
SYN_GOAL      ?= speed
SYN_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS  = asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS = fakeregfile_128x64.lib
SYN_DONT_USE   = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The cell libraries are in ps and the macro library in ns, so the macro library
# goes last to keep ps as the unit of the run and of the constraints.
SYN_LIBS = $(addprefix $(SYN_LIB_DIR)/,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS))

# Synthesis of variant $(1) into folder $(2): netlist, reports and log
define SYNTH_CMD
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
@for lib in $(SYN_LIBS); do test -f $$lib || { echo "missing $$lib"; exit 1; }; done
mkdir -p $(2)
$(SYNTHESIS) tools/synth.tcl -top mws_top_$(1) -files rtl/mws_$(1).f -sdc syn/mws.sdc \
  -out $(2) -threads $(SYN_THREADS) -effort $(SYN_EFFORT) -goal $(SYN_GOAL) -reset rst_n \
  $(foreach lib,$(SYN_LIBS),-lib $(lib)) $(foreach cell,$(SYN_DONT_USE),-dont_use '$(cell)') \
  > $(2)/synth.log 2>&1 || { tail -n 20 $(2)/synth.log; exit 1; }
@grep -E '\[(FLOW-04[0-6]|SDC-00[0-9])\]' $(2)/synth.log || true
@cat $(2)/groups.txt
endef

# Unit testbench: compile and run one, with {files} {top} {seed} filled in by
# the mutant runner.
UNIT_SIM_CMD = $(SIMULATOR) sim -f {files} --top {top} --timescale 1ns/1ps --seed {seed} \
               {params} +seed={seed} +key={seed}

# -----------------------------------------------------------------------------
# Layout under OpenROAD-flow-scripts
# -----------------------------------------------------------------------------
PNR_TARGET ?= finish

# Layout of block $(1) from netlist $(2) into folder $(3). Once the netlist
# and constraints have been copied in, make is told they are up to date, so a
# second call resumes the stages instead of starting over.
PNR_RESULTS = $(abspath $(3))/results/asap7/$(1)/base

define PNR_CMD
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
@test -f $(2) || { echo "missing netlist $(2)"; exit 1; }
@command -v $(ROUTER) >/dev/null || { echo "missing $(ROUTER)"; exit 1; }
mkdir -p $(3)
$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$$(command -v $(ROUTER)) NUM_CORES=$$(nproc) \
  MWS_TOP=$(1) MWS_NETLIST=$(abspath $(2)) \
  $$(for file in $(PNR_RESULTS)/1_2_yosys.v $(PNR_RESULTS)/1_2_yosys.sdc; do \
       test -f $$file && echo "-o $$file"; done) \
  $(PNR_TARGET)
endef
