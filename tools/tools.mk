# Proprietary tool settings, included by the Makefile

# Simulator
POPPY ?= poppy
POPPY_FLAGS ?= --timescale 1ns/1ps

# Compile-only pass, so the runner can tell a build error from a failing test
SIM_BUILD_poppy = $(POPPY) sim --lint-only $(POPPY_FLAGS) -F @LIST@ --top @TOP@
SIM_RUN_poppy = $(POPPY) sim $(POPPY_FLAGS) -F @LIST@ --top @TOP@ --seed @SEED@ +SEED=@SEED@ +TEST_NAME=@NAME@

# Extra options for tests marked random-init=MODULE
SIM_RANDOM_BUILD_poppy =
SIM_RANDOM_RUN_poppy = --two-state=random:@SEED@ --two-state-module @MODULE@

SIM ?= poppy

# Synthesis lint for make elab, with the RAM macros kept as black boxes
GATESYN ?= gatesyn
ELAB_FLAGS ?= --rules chip --no-latches

define elab_command
$(GATESYN) lint --top $(1) $(ELAB_FLAGS) \
	$(foreach model,$(2),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
	-F $(3)
endef

# Commands that make check-tools looks for on PATH
PROPRIETARY_TOOLS = $(POPPY) $(GATESYN)

# Synthesis for make synth, at the slow corner of the ASAP7 platform in $FLOW_HOME
SYNTH_THREADS ?= $(shell nproc)

# The exit status goes through a file because the log is also shown as it is written
define synth_command
rm -rf $(4) && mkdir -p $(4)
{ $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) 2>&1; echo $$? > $(4)/exit_status; } | tee $(4)/synth.log
test "$$(cat $(4)/exit_status)" = 0 || { echo "synth: synthesis failed, see $(4)/synth.log"; exit 1; }
python3 tools/synth_summary.py $(4) rtl $(1)
endef

# Unit synthesis, layout and equivalence for make pnr and make lec
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= 3
PNR_SYNTH_THREADS ?= 3

define unit_synth_command
rm -rf $(4) && mkdir -p $(4)
{ $(GATESYN) tools/unit_synth.tcl $(1) $(2) $(3) $(4) $(PNR_SYNTH_THREADS) 2>&1; echo $$? > $(4)/exit_status; } | tee $(4)/synth.log
test "$$(cat $(4)/exit_status)" = 0 || { echo "pnr: synthesis of $(1) failed, see $(4)/synth.log"; exit 1; }
! grep -E '^(Warning|ERROR).*\[SDC-' $(4)/synth.log || { echo "pnr: a constraint of $(3) was not applied"; exit 1; }
endef

# The flow runs in a make of its own, so this make's command line variables
# are kept away from it
define pnr_flow_command
rm -rf $(3) && mkdir -p $(3)
@echo "pnr: laying out $(1) into $(3), log in $(3)/flow.log"
MAKEFLAGS= $(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(3) UNIT=$(1) UNIT_NETLIST=$(2) \
	OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) finish > $(3)/flow.log 2>&1 \
	|| { tail -n 20 $(3)/flow.log; echo "pnr: layout of $(1) failed, see $(3)/flow.log"; exit 1; }
endef

define lec_command
GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) python3 tools/unit_lec.py $(1) $(2) $(3) $(4)/results/asap7/$(1)/base/6_final.v $(5) $(4)/lec
endef

# Gate-level runs take the kit's cell models with their timing checks off
GLS_FLAGS_poppy = -nospecify
