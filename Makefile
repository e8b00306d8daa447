# Birdwing-TSB build

include tools/tools.mk

TOP := bw_tsb_top
BUILD_DIR := build

RTL_LIST := rtl/bw_tsb.f
SVA_LIST := rtl/bw_tsb_sva.f
SDC := syn/bw_tsb_top.sdc
MODEL_LIST := rtl/bw_sim_models.f
MODEL_FILES := $(addprefix rtl/,$(shell grep -v '^\s*\(#\|$$\)' $(MODEL_LIST)))
WAIVERS := lint/verilator.vlt

TESTS ?=
JOBS ?= $(shell nproc)
EQUIV_ROWS ?= 14 17 20 22 25 39 40 43 53 59 61 62 64 66 70 78 80 93
TEST_TIMEOUT ?= 600
BUILD_TIMEOUT ?= 1800

VERILATOR ?= verilator
SLANG ?= slang

# Open-source simulator for make test SIM=verilator
VERILATOR_BUILD_JOBS ?= 4
VERILATOR_CXX_OPT ?= -O1

# Keep each module its own C++ class, so the 24 receivers and the other
# repeated units are compiled once. This cuts the C++ build by about a sixth.
SIM_BUILD_verilator = $(VERILATOR) --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
	-fno-inline -j $(VERILATOR_BUILD_JOBS) -MAKEFLAGS "OPT_FAST=$(VERILATOR_CXX_OPT) OPT_GLOBAL=$(VERILATOR_CXX_OPT)" \
	-F @LIST@ --top-module @TOP@ -Mdir @BUILD@/obj -o sim
SIM_RUN_verilator = @BUILD@/obj/sim +verilator+seed+@SEED@ +SEED=@SEED@ +TEST_NAME=@NAME@
SIM_RANDOM_BUILD_verilator = --x-initial unique --x-assign unique
SIM_RANDOM_RUN_verilator = +verilator+rand+reset+2

# Line and cover-point coverage under Verilator, on the tests named in
# COVERAGE_TESTS. Toggle coverage stays off.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TESTS ?= dv/coverage/tests.list
COVERAGE_EXCLUSIONS ?= dv/coverage/exclusions.tsv
COVERAGE_UNREACHED ?= dv/coverage/unreached.tsv
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_TIMEOUT ?= 1800

SIM_BUILD = $(SIM_BUILD_$(SIM))
SIM_RUN = $(SIM_RUN_$(SIM))
SIM_RANDOM_BUILD = $(SIM_RANDOM_BUILD_$(SIM))
SIM_RANDOM_RUN = $(SIM_RANDOM_RUN_$(SIM))

# Units laid out at full size, each from its own constraints in syn/
PNR_UNITS := bw_timebase bw_apb_bridge bw_admission bw_trigger_matcher bw_monitor bw_config bw_page_assembly bw_uplink_sched bw_link_rx bw_watermark bw_formatter bw_slice_table bw_hit_router bw_buffer_mgr
UNIT ?= $(PNR_UNITS)
PNR_DIR := $(BUILD_DIR)/pnr
SYNTH_UNITS_DIR := $(BUILD_DIR)/synth-units

# Gate-level tests of the synthesized top, with the kit's functional cell models
GLS_NETLIST := $(BUILD_DIR)/synth/$(TOP).v
GLS_LIST := dv/gls/tests.list
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(addprefix $(GLS_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GLS_FILES = $(GLS_FLAGS_$(SIM)) $(GLS_CELLS) $(CURDIR)/$(GLS_NETLIST)
GLS_TIMEOUT ?= 3600

.PHONY: all check-tools lint lint-verilator lint-slang elab synth pnr lec gls test test-verilator-units full-load overload trig-rate coverage mutants equiv formal clean

all: lint elab test

check-tools:
	@for tool in $(VERILATOR) $(SLANG) $(PROPRIETARY_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "check-tools: $$tool is not on PATH"; exit 1; }; \
	done
	@echo "check-tools: all tools found"

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator on the design"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(WAIVERS) -F $(MODEL_LIST) -F $(RTL_LIST)
	@echo "lint: Verilator on the design and checkers"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(WAIVERS) -F $(MODEL_LIST) -F $(RTL_LIST) -F $(SVA_LIST)

lint-slang:
	@echo "lint: slang on the design"
	$(SLANG) -q -Werror --top $(TOP) -F $(MODEL_LIST) -F $(RTL_LIST)
	@echo "lint: slang on the design and checkers"
	$(SLANG) -q -Werror --top $(TOP) -F $(MODEL_LIST) -F $(RTL_LIST) -F $(SVA_LIST)

elab:
	@echo "elab: synthesis lint of $(TOP)"
	$(call elab_command,$(TOP),$(MODEL_FILES),$(RTL_LIST))

synth:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME must name the OpenROAD-flow-scripts folder"; exit 1; }
	@echo "synth: $(TOP) at the slow corner into $(BUILD_DIR)/synth"
	$(call synth_command,$(TOP),$(RTL_LIST),$(SDC),$(BUILD_DIR)/synth)

# The report check and the budget check between units rewrite their tables
# in the sign-off guide
pnr: $(addprefix pnr-,$(UNIT))
	python3 syn/check_signoff.py --doc doc/signoff.rst $(SYNTH_UNITS_DIR) $(addprefix $(PNR_DIR)/,$(UNIT))
	python3 syn/check_budgets.py --units "$(UNIT)" --pnr-dir $(PNR_DIR) --synth-dir $(SYNTH_UNITS_DIR) --doc doc/signoff.rst

lec: $(addprefix lec-,$(UNIT))

pnr-%:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME must name the OpenROAD-flow-scripts folder"; exit 1; }
	@echo "pnr: synthesis of $* into $(SYNTH_UNITS_DIR)/$*"
	$(call unit_synth_command,$*,$(RTL_LIST),syn/$*.sdc,$(SYNTH_UNITS_DIR)/$*)
	$(call pnr_flow_command,$*,$(CURDIR)/$(SYNTH_UNITS_DIR)/$*/$*.v,$(CURDIR)/$(PNR_DIR)/$*)
	python3 syn/check_signoff.py $(PNR_DIR)/$*
	$(MAKE) --no-print-directory lec-$*

# The clocks of the proof come from the constraints that the flow wrote out,
# because the unit's own constraints create them through the port budgets.
# The proof leaves the clears and clocks to the structural check after it.
RESET_CHECK_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_*.lib*) \
	$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib) \
	$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib)

lec-%:
	@test -n "$$FLOW_HOME" || { echo "lec: FLOW_HOME must name the OpenROAD-flow-scripts folder"; exit 1; }
	$(call lec_command,$*,$(RTL_LIST),$(PNR_DIR)/$*/results/asap7/$*/base/6_final.sdc,$(PNR_DIR)/$*,$(SYNTH_UNITS_DIR)/$*/stages)
	python3 syn/check_resets.py --netlist $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v \
		--sdc $(PNR_DIR)/$*/results/asap7/$*/base/6_final.sdc --result $(PNR_DIR)/$*/lec/resets.txt \
		--liberty $(RESET_CHECK_LIBS)

$(GLS_NETLIST): $(RTL_LIST) $(wildcard rtl/*.sv) $(SDC)
	$(MAKE) synth

gls: $(GLS_NETLIST)
	@test -n "$$FLOW_HOME" || { echo "gls: FLOW_HOME must name the OpenROAD-flow-scripts folder"; exit 1; }
	@SIM_BUILD='$(SIM_BUILD) $(GLS_FILES)' SIM_RUN='$(SIM_RUN) $(GLS_FILES)' \
	TEST_LIST='$(GLS_LIST)' TEST_BUILD='$(CURDIR)/$(BUILD_DIR)/gls' TESTS='$(TESTS)' \
	JOBS='$(JOBS)' TEST_TIMEOUT='$(GLS_TIMEOUT)' BUILD_TIMEOUT='$(BUILD_TIMEOUT)' \
	dv/run_tests.sh

test:
	@test -n '$(SIM_RUN)' || { echo "test: unknown simulator '$(SIM)'"; exit 1; }
	@SIM_BUILD='$(SIM_BUILD)' SIM_RUN='$(SIM_RUN)' \
	SIM_RANDOM_BUILD='$(SIM_RANDOM_BUILD)' SIM_RANDOM_RUN='$(SIM_RANDOM_RUN)' \
	TESTS='$(TESTS)' JOBS='$(JOBS)' TEST_TIMEOUT='$(TEST_TIMEOUT)' BUILD_TIMEOUT='$(BUILD_TIMEOUT)' \
	dv/run_tests.sh

coverage:
	python3 dv/coverage/coverage.py select $(COVERAGE_TESTS) $(COVERAGE_DIR)
	@SIM_BUILD='$(SIM_BUILD_verilator) $(COVERAGE_FLAGS)' SIM_RUN='$(SIM_RUN_verilator)' \
	SIM_RANDOM_BUILD='$(SIM_RANDOM_BUILD_verilator)' SIM_RANDOM_RUN='$(SIM_RANDOM_RUN_verilator)' \
	TEST_LIST='$(COVERAGE_DIR)/tests.list' TEST_BUILD='$(CURDIR)/$(COVERAGE_DIR)/test' TESTS= \
	JOBS='$(JOBS)' TEST_TIMEOUT='$(COVERAGE_TIMEOUT)' BUILD_TIMEOUT='$(BUILD_TIMEOUT)' \
	dv/run_tests.sh
	python3 dv/coverage/coverage.py report $(COVERAGE_DIR) $(COVERAGE_EXCLUSIONS) $(COVERAGE_UNREACHED)

mutants:
	python3 dv/mutants/mutants.py run

equiv:
	python3 dv/mutants/equiv/prove.py $(EQUIV_ROWS)

# Proofs of dv/formal, at most FORMAL_JOBS at once
FORMAL_BUILD ?= $(CURDIR)/$(BUILD_DIR)/formal
FORMAL_JOBS ?= 3
FORMAL_PROOFS ?=

formal:
	python3 dv/formal/run_formal.py --build '$(FORMAL_BUILD)' --jobs $(FORMAL_JOBS) $(FORMAL_PROOFS)

test-verilator-units:
	$(MAKE) test SIM=verilator TESTS='^tb_bw_' TEST_BUILD=$(CURDIR)/$(BUILD_DIR)/test-verilator

full-load:
	$(MAKE) test TEST_LIST=dv/tests/full_load.list TEST_BUILD=$(CURDIR)/$(BUILD_DIR)/full-load

overload:
	$(MAKE) test TEST_LIST=dv/tests/overload.list TEST_BUILD=$(CURDIR)/$(BUILD_DIR)/overload TEST_TIMEOUT=1800

trig-rate:
	$(MAKE) test TEST_LIST=dv/tests/trig_rate.list TEST_BUILD=$(CURDIR)/$(BUILD_DIR)/trig-rate TEST_TIMEOUT=3600

clean:
	rm -rf $(BUILD_DIR)
