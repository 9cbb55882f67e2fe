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
SIM_CMD = $(SIMULATOR) sim -f rtl/mws_{variant}.f -f rtl/mws_macro_model.f -f rtl/mws_checkers.f \
          -f dv/tb/tb.f $(MODEL_SOURCES) --top tb -G VARIANT={variant_index} --seed {seed} \
          +test={test} +seed={seed} +cases=dv/tests/cases {plusargs}

# Random start state for the reset tests
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module mws_core

# Elaboration checks: latches, loops, undriven and multiply driven nets
ELAB_CMD = $(SYNTHESIS) lint --top mws_top_$(1) --rules chip --no-latches \
           --ours rtl/ram/fakeregfile_128x64.sv -f rtl/mws_$(1).f

TOOL_CHECK = command -v $(SIMULATOR) >/dev/null && command -v $(SYNTHESIS) >/dev/null
