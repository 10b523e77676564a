SHELL := /bin/bash
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

# DESIGN
TOP := mrc_top
UNIT ?= $(TOP)
RTL_LIST := rtl/mrc.f
MACRO_LIST := dv/macros.f
MACRO_NAMES := fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64
MD_TOP := mrc_md_top
MD_RTL_LIST := rtl/mrc_md.f

# TESTBENCH
TB_TOP := tb
TB_LIST := dv/tb.f
MODEL_LIST := dv/model.list
TEST_LIST := dv/tests/list
KNOWN_ISSUES := dv/tests/known_issues
UNIT_TB_TOP := mrc_leaf_tb
UNIT_TB_LIST := dv/tests/unit/unit.f
UNIT_TEST_LIST := dv/tests/unit/list
MD_TB_TOP := mrc_md_tb
MD_TB_LIST := dv/md_tb.f
MD_MODEL_LIST := dv/md_model.list
MD_TEST_LIST := dv/tests/md_list
MD_KNOWN_ISSUES := dv/tests/md_known_issues
BENCHES := blk sqrt div div_iter fit md_lane
# C sources of a testbench of dv/unit that calls a model
BENCH_C_md_lane := dv/model/mrc_md_model.c
RUN_TESTS := python3 dv/run_tests.py
TEST_TIMEOUT ?= 1800

# JOB SLOTS
# Under make -jN every runner and build below takes its jobs from make's own N slots, so one
# make call shares one budget across all its targets. JOBS and MUTANT_JOBS then only cap a
# target, at N unless given, and the proofs take slots as they come. Without -j, JOBS,
# MUTANT_JOBS and FORMAL_JOBS set the jobs of each target alone.
shared_slots = $(findstring jobserver-auth,$(MAKEFLAGS))
slot_count = $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),2)
JOBS ?= $(if $(shared_slots),$(slot_count),2)

# PDK
# The slow corner of the RVT cells, with the macros last because the first
# Liberty file sets the time unit (picoseconds).
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS := \
  $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS := $(foreach macro,$(MACRO_NAMES),$(LIB_DIR)/$(macro).lib)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC := syn/constraints.sdc
SYNTH_PARAMS ?=

BUILD_DIR := build
VERILATOR_DIR := $(BUILD_DIR)/verilator
VERILATOR_FLAGS := --binary --timing --assert -O2 -CFLAGS -O2 --timescale 1ns/1ps -Wno-fatal -j 2
MODEL_CFLAGS := -O2 -fPIC

include tools/tools.mk

.PHONY: help lint lint-verilator lint-slang test test-model test-unit test-bench test-top test-md-top \
  test-verilator test-verilator-unit test-verilator-top coverage elab synth gates mutants formal \
  formal-arb formal-ledger formal-md times clean

help:
	@echo "make lint            Verilator -Wall and slang on $(RTL_LIST) and $(MD_RTL_LIST)"
	@echo "make test            the model self-test, unit tests, the testbenches of dv/unit"
	@echo "                     and the top-level tests of both engines in the simulator"
	@echo "make test-verilator  the same tests built with Verilator"
	@echo "make coverage        line and branch coverage of the RTL and the test plan's"
	@echo "                     cover points over each engine's top-level list, built with Verilator"
	@echo "make elab            synthesis lint of both tops: no latches, loops,"
	@echo "                     undriven or multiply driven nets"
	@echo "make synth           synthesis of $(TOP) and $(MD_TOP) at the ASAP7 slow corner"
	@echo "make synth UNIT=m    synthesis of one module alone, with the same SDC"
	@echo "                     (SYNTH_PARAMS='NAME=VALUE ...' sets its parameters)"
	@echo "make pnr             each unit synthesized, placed and routed at both corners,"
	@echo "                     and its routed netlist proved equal to its RTL"
	@echo "make pnr-md          the same for the units of $(MD_TOP) alone"
	@echo "make gates           the netlists of make synth in the simulator: full_load of"
	@echo "                     each engine, smoke of $(TOP), and a reset from an unknown state"
	@echo "make mutants         every fault of dv/mutants/mutants.tsv on a copy of the RTL"
	@echo "make formal          induction proofs of the arbiter, the ledger and the mode-decision"
	@echo "                     engine at two ports and four streams (dv/formal/README.rst)"
	@echo "make times           record the CPU time of each test, mutant and proof run under"
	@echo "                     $(BUILD_DIR)/ in dv/times.tsv, which sets the order they start in"
	@echo "Logs and reports go to $(BUILD_DIR)/. JOBS=$(JOBS) tests run at once, or under make -j"
	@echo "as many as make's job slots allow, up to JOBS."

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall lint/verilator.vlt -f $(RTL_LIST) -f $(MACRO_LIST) \
	  --top-module $(TOP)
	verilator --lint-only -Wall lint/verilator.vlt -f $(MD_RTL_LIST) --top-module $(MD_TOP)

lint-slang:
	slang -Wextra -Werror -f lint/slang.f -f $(RTL_LIST) -f $(MACRO_LIST) --top $(TOP)
	slang -Wextra -Werror -f lint/slang.f -f $(MD_RTL_LIST) --top $(MD_TOP)

# SIMULATION
# Each suite builds once, then runs every listed test from that build.
model_sources = $(shell cat $(MODEL_LIST))

test: test-top test-md-top test-model test-unit test-bench

# The reference model's own self-test, built as C and as C++.
test-model:
	$(MAKE) -C dv/model/test BUILD=$(abspath $(BUILD_DIR))/model-selftest

test-unit: $(UNIT_TB_LIST) $(UNIT_TEST_LIST)
	$(RUN_TESTS) --suite unit --list $(UNIT_TEST_LIST) --logs $(BUILD_DIR)/test/unit \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --build "$(call sim_build,$(UNIT_TB_LIST),$(UNIT_TB_TOP),)" \
	  --run "$(call sim_run,$(UNIT_TB_LIST),$(UNIT_TB_TOP),)"

# Each testbench of dv/unit has its own top and file list, its own list of seeds and, where it
# has one, its own list of known issues.
bench_targets := $(addprefix test-bench-,$(BENCHES))

.PHONY: $(bench_targets)

test-bench: $(bench_targets)

$(bench_targets): test-bench-%:
	$(RUN_TESTS) --suite $* --list dv/unit/$*/list --known-issues dv/unit/$*/known_issues \
	  --logs $(BUILD_DIR)/test/$* --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --build "$(call sim_build,dv/unit/$*/$*.f,mrc_$*_tb,$(BENCH_C_$*))" \
	  --run "$(call sim_run,dv/unit/$*/$*.f,mrc_$*_tb,$(BENCH_C_$*))"

test-top: $(TB_LIST) $(MODEL_LIST) $(TEST_LIST)
	$(RUN_TESTS) --suite top --list $(TEST_LIST) --known-issues $(KNOWN_ISSUES) \
	  --logs $(BUILD_DIR)/test/top --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --plusarg-option "+random_start=$(SIM_RANDOM_START)" \
	  --build "$(call sim_build,$(TB_LIST),$(TB_TOP),$(model_sources))" \
	  --run "$(call sim_run,$(TB_LIST),$(TB_TOP),$(model_sources))"

# The mode-decision engine's top-level tests against its own model.
md_model_sources = $(shell cat $(MD_MODEL_LIST))

test-md-top: $(MD_TB_LIST) $(MD_MODEL_LIST) $(MD_TEST_LIST)
	$(RUN_TESTS) --suite md-top --list $(MD_TEST_LIST) --known-issues $(MD_KNOWN_ISSUES) \
	  --logs $(BUILD_DIR)/test/md-top --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --plusarg-option "+random_start=$(MD_SIM_RANDOM_START)" \
	  --build "$(call sim_build,$(MD_TB_LIST),$(MD_TB_TOP),$(md_model_sources))" \
	  --run "$(call sim_run,$(MD_TB_LIST),$(MD_TB_TOP),$(md_model_sources))"

# VERILATOR
# The C model is compiled as C on its own, because Verilator would compile a
# .c source as C++ and the DPI names would no longer link.
verilator_run = $(1) +verilator+seed+{seed} +seed={seed} +test={test} {plusargs}

# Top-level tests start from zeros, as in the simulator, and only +random_start tests from a
# random state.
VERILATOR_RANDOM_START := +verilator+rand+reset+2

test-verilator: test-verilator-unit test-verilator-top

test-verilator-unit: $(UNIT_TB_LIST) $(UNIT_TEST_LIST)
	mkdir -p $(VERILATOR_DIR)
	$(RUN_TESTS) --suite verilator-unit --list $(UNIT_TEST_LIST) \
	  --logs $(BUILD_DIR)/test/verilator-unit --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --build "verilator $(VERILATOR_FLAGS) -f $(UNIT_TB_LIST) --top-module $(UNIT_TB_TOP) \
	    -Mdir $(VERILATOR_DIR)/unit -o V$(UNIT_TB_TOP)" \
	  --run "$(call verilator_run,$(VERILATOR_DIR)/unit/V$(UNIT_TB_TOP)) $(VERILATOR_RANDOM_START)"

test-verilator-top: $(TB_LIST) $(MODEL_LIST) $(TEST_LIST)
	rm -rf $(VERILATOR_DIR)/model
	mkdir -p $(VERILATOR_DIR)/model
	for source in $(model_sources); do \
	  gcc $(MODEL_CFLAGS) -c $$source -o $(VERILATOR_DIR)/model/$$(basename $$source).o || exit 1; \
	done
	$(RUN_TESTS) --suite verilator-top --list $(TEST_LIST) --known-issues $(KNOWN_ISSUES) \
	  --logs $(BUILD_DIR)/test/verilator-top --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --plusarg-option "+random_start=$(VERILATOR_RANDOM_START)" \
	  --build "verilator $(VERILATOR_FLAGS) -f $(TB_LIST) $(abspath $(VERILATOR_DIR))/model/*.o \
	    --top-module $(TB_TOP) -Mdir $(VERILATOR_DIR)/top -o V$(TB_TOP)" \
	  --run "$(call verilator_run,$(VERILATOR_DIR)/top/V$(TB_TOP))"

# COVERAGE
# Lines and branches are counted in rtl/ only, and the covergroups of the test plan in the
# testbench. The model is built once. Its fast path is compiled at -O1, which runs the tests
# about four times faster than -O0 for a fraction of the -O2 build time, and the set-up code at
# -O0. Sixteen output groups spread the C++ over the build jobs. Verilator's run-time library
# is compiled at -O2, because its timing scheduler takes about a third of a run's time.
# Verilator would run its own make with -j of its own, outside make's job slots, so the model
# is verilated first and then built by a make that shares them.
# A test's data counts when it reaches its end, known issues included. Verilator writes no data
# after a fatal error, so an error ends a run only at the thousandth, and the check runs even
# when a test fails so that its report is never lost.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TARGET := 90
COVERAGE_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user -O2 \
  --timescale 1ns/1ps -Wno-fatal --output-groups 16
COVERAGE_CXX := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2
# The mode-decision engine is built, run and checked the same way by coverage-md, in a folder of
# its own so that it runs beside the rate-control build under make -j, with its own list,
# exclusions and cover points, and its figures are checked apart. Its +random_start test runs
# from zeros here, because a random state before reset runs arms of the inverse transform that
# no input reaches, and they would count as hit.
COVERAGE_MD_DIR := $(BUILD_DIR)/coverage-md
COVERAGE_MD_UNITS := mrc_md_port mrc_md_lane mrc_md_cost mrc_md_regs

.PHONY: coverage-rc coverage-md

coverage: coverage-rc coverage-md

# $(call coverage_run,SUITE,TEST_LIST,KNOWN_ISSUES,DIR,TB_LIST,TB_TOP,C_SOURCES,RANDOM_START,
# CHECK_OPTIONS) builds one testbench for coverage in DIR, runs its list and checks the merged data.
define coverage_run
rm -rf $(4)
mkdir -p $(4)/model $(4)/data
for source in $(7); do \
  gcc $(MODEL_CFLAGS) -c $$source -o $(4)/model/$$(basename $$source).o || exit 1; \
done
$(RUN_TESTS) --suite $(1) --list $(2) --known-issues $(3) \
  --logs $(4)/logs --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  --plusarg-option "+random_start=$(8)" \
  --build "verilator $(COVERAGE_FLAGS) dv/coverage/rtl_only.vlt -f $(5) \
    $(abspath $(4))/model/*.o --top-module $(6) -Mdir $(4)/obj \
    -o V$(6) && make -C $(4)/obj -f V$(6).mk $(COVERAGE_CXX) \
    $(if $(shared_slots),,-j$(JOBS))" \
  --run "$(4)/obj/V$(6) +verilator+seed+{seed} +verilator+error+limit+1000 \
    +verilator+coverage+file+$(4)/data/{test}.{seed}.dat +seed={seed} \
    +test={test} {plusargs}"; \
  tests=$$?; \
  python3 dv/coverage/coverage_check.py --list $(2) --data-dir $(4)/data $(9) \
    --out $(4)/report --target $(COVERAGE_TARGET); \
  check=$$?; \
  exit $$(( tests || check ))
endef

coverage-rc: $(TB_LIST) $(MODEL_LIST) $(TEST_LIST)
	$(call coverage_run,coverage,$(TEST_LIST),$(KNOWN_ISSUES),$(COVERAGE_DIR),$(TB_LIST),$(TB_TOP),$(model_sources),$(VERILATOR_RANDOM_START),--exclusions dv/coverage/exclusions --covergroups dv/tb/tb_coverage.svh --rtl rtl)

coverage-md: $(MD_TB_LIST) $(MD_MODEL_LIST) $(MD_TEST_LIST)
	$(call coverage_run,md-coverage,$(MD_TEST_LIST),$(MD_KNOWN_ISSUES),$(COVERAGE_MD_DIR),$(MD_TB_LIST),$(MD_TB_TOP),$(md_model_sources),,--exclusions dv/coverage/md_exclusions --covergroups dv/tb/md/md_tb_coverage.svh --rtl $(MD_RTL_LIST) --units $(COVERAGE_MD_UNITS))

# SYNTHESIS
elab:
	mkdir -p $(BUILD_DIR)/elab
	$(call synth_lint,$(RTL_LIST),$(TOP)) 2>&1 | tee $(BUILD_DIR)/elab/elab.log; \
	  exit $${PIPESTATUS[0]}
	$(call synth_lint,$(MD_RTL_LIST),$(MD_TOP)) 2>&1 | tee $(BUILD_DIR)/elab/elab_md.log; \
	  exit $${PIPESTATUS[0]}

# Without UNIT on the command line both tops are synthesized. A module of the
# mode-decision engine is read from its own file list.
SYNTH_UNITS := $(if $(filter command line,$(origin UNIT)),$(UNIT),$(TOP) $(MD_TOP))
synth_list = $(if $(filter mrc_md_%,$(1)),$(MD_RTL_LIST),$(RTL_LIST))

synth: $(addprefix synth-,$(SYNTH_UNITS))

synth-%:
	mkdir -p $(BUILD_DIR)/synth/$*
	$(call synth_run,$(call synth_list,$*),$*,$(BUILD_DIR)/synth/$*) 2>&1 \
	  | tee $(BUILD_DIR)/synth/$*/synth.log; exit $${PIPESTATUS[0]}

# LAYOUT
# The design is past the size of one layout, so each unit is laid out alone from
# syn/config.mk and syn/constraints.sdc, three of them at a reduced size, and
# mrc_fit and its engine hold laid-out units as blocks. Every unit is
# synthesized, laid out and proved equal to its RTL, and syn/check_layout.py
# then reads the reports of all of them (doc/layout.rst). The units of the
# mode-decision engine are read from its own file list (synth_list).
# PNR_TOP_<unit> names the module of a unit that is not named after it.
# PNR_BLACKBOXES_<unit> are modules that the unit holds as blocks, and
# PNR_BLOCKS_<unit> gives the unit laid out for each of their instances
# (instance=unit). Such units add the flow's abstract views to their own run.
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/config.mk
PNR_UNITS := mrc_blk mrc_ctx mrc_ledger mrc_regs mrc_arb mrc_alloc mrc_fit_queue \
  mrc_fit_average mrc_fit_terms mrc_fit_buffer mrc_fit_zpass mrc_fit_sigma_pass mrc_fit_predict \
  mrc_fit_predict_mad mrc_fit_ratio mrc_fit_log mrc_fit_divide mrc_fit_engine mrc_fit
PNR_MD_UNITS := mrc_md_lane mrc_md_port mrc_md_cost mrc_md_regs
PNR_UNITS += $(PNR_MD_UNITS)
PNR_CHECK_UNITS ?= $(PNR_UNITS)
PNR_PARAMS_mrc_arb := NUM_STREAMS=16
PNR_PARAMS_mrc_ledger := NUM_PORTS=1 NUM_STREAMS=4 LEDGER_DEPTH=256
PNR_TOP_mrc_fit_predict_mad := mrc_fit_predict
PNR_PARAMS_mrc_fit_predict_mad := X_W=16
PNR_TOP_mrc_fit_divide := mrc_div_count
PNR_PARAMS_mrc_fit_divide := DIVIDEND_W=30 DIVISOR_W=5
PNR_PARAMS_mrc_md_regs := NUM_STREAMS=16
PNR_BLACKBOXES_mrc_fit_engine := mrc_fit_predict
PNR_BLOCKS_mrc_fit_engine := u_mad_predict=mrc_fit_predict_mad u_vod_predict=mrc_fit_predict
PNR_BLACKBOXES_mrc_fit := mrc_fit_engine
PNR_BLOCKS_mrc_fit := u_engine=mrc_fit_engine
PNR_FLOW_TARGETS_mrc_fit_predict := generate_abstract
PNR_FLOW_TARGETS_mrc_fit_predict_mad := generate_abstract
PNR_FLOW_TARGETS_mrc_fit_engine := generate_abstract
NUM_CORES ?= 4
pnr_targets := $(addprefix pnr-,$(PNR_UNITS))
pnr_unit_top = $(or $(PNR_TOP_$*),$*)
pnr_unit_list = $(call synth_list,$(pnr_unit_top))
pnr_unit_netlist = $(PNR_DIR)/$*/synth/$(pnr_unit_top).v
pnr_routed_netlist = $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base
pnr_block_unit = $(word 2,$(subst =, ,$(1)))
pnr_block_view = $(word 1,$(subst =, ,$(1)))=$(call pnr_results,$(call pnr_block_unit,$(1)))

.PHONY: pnr pnr-md $(pnr_targets) pnr-check

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k $(pnr_targets) || status=$$?; \
	$(MAKE) --no-print-directory pnr-check || status=$$?; \
	exit $$status

pnr-md:
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_MD_UNITS)) || status=$$?; \
	$(MAKE) --no-print-directory pnr-check PNR_CHECK_UNITS='$(PNR_MD_UNITS)' || status=$$?; \
	exit $$status

$(foreach unit,$(PNR_UNITS),$(eval pnr-$(unit): \
  $(foreach block,$(PNR_BLOCKS_$(unit)),pnr-$(call pnr_block_unit,$(block)))))

$(pnr_targets): pnr-%:
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*/synth
	date +%s > $(PNR_DIR)/$*/start.time
	$(call synth_run,$(pnr_unit_list),$(pnr_unit_top),$(PNR_DIR)/$*/synth) \
	  stages=$(PNR_DIR)/$*/synth/stages slack_fails=0 \
	  $(foreach parameter,$(PNR_PARAMS_$*),'parameter=$(parameter)') \
	  $(foreach box,$(PNR_BLACKBOXES_$*),'blackbox=$(box)') > $(PNR_DIR)/$*/synth/synth.log 2>&1
	$(if $(PNR_BLOCKS_$*),python3 syn/block_views.py --netlist $(pnr_unit_netlist) \
	  --module $(PNR_BLACKBOXES_$*) --out $(PNR_DIR)/$*/blocks \
	  $(foreach block,$(PNR_BLOCKS_$*),$(call pnr_block_view,$(block))))
	$(call layout_run,$(PNR_CONFIG),$(pnr_unit_top),$(pnr_unit_netlist),$(PNR_DIR)/$*/flow,$*,\
	  $(PNR_FLOW_TARGETS_$*)) > $(PNR_DIR)/$*/flow.log 2>&1
	$(call equiv_run,$(pnr_unit_top),$(PNR_PARAMS_$*),$(pnr_routed_netlist),\
	  $(PNR_DIR)/$*/synth/stages,$(PNR_DIR)/$*/equiv,$(PNR_BLACKBOXES_$*),$(pnr_unit_list)) \
	  > $(PNR_DIR)/$*/equiv.log 2>&1; \
	  status=$$?; echo $$status > $(PNR_DIR)/$*/equiv.status; \
	  date +%s > $(PNR_DIR)/$*/end.time; exit $$status

pnr-check:
	python3 syn/check_layout.py --flow-dir $(PNR_DIR) $(PNR_CHECK_UNITS)

# GATE-LEVEL SIMULATION
# The netlist of make synth runs the smoke and full-load tests against the model,
# and a small testbench resets it from an unknown state. Unit checkers bind to RTL modules
# that a flat netlist lacks, so only the checker on the ports of mrc_top runs.
# The mode-decision engine's netlist runs full_load against its model, with none of its
# checkers, and a testbench of its own resets it from an unknown state.
GATE_DIR := $(BUILD_DIR)/gates
GATE_NETLIST := $(BUILD_DIR)/synth/$(TOP)/$(TOP).v
MD_GATE_NETLIST := $(BUILD_DIR)/synth/$(MD_TOP)/$(MD_TOP).v
GATE_TIMEOUT ?= 7200

.PHONY: gates gates-reset gates-test gates-md-reset gates-md-test

gates: gates-reset gates-test gates-md-reset gates-md-test

$(GATE_NETLIST): $(shell cat $(RTL_LIST)) $(SDC)
	$(MAKE) --no-print-directory synth UNIT=$(TOP)

gates-reset: $(GATE_NETLIST)
	$(RUN_TESTS) --suite gates-reset --list dv/gates/reset_list --logs $(GATE_DIR)/reset \
	  --timeout $(GATE_TIMEOUT) \
	  --run "$(call sim_gates,dv/gates/reset_x.f,mrc_reset_x_tb,$(GATE_NETLIST))"

gates-test: $(GATE_NETLIST) $(MODEL_LIST)
	$(RUN_TESTS) --suite gates-test --list dv/gates/list --logs $(GATE_DIR)/test \
	  --timeout $(GATE_TIMEOUT) --build "$(call sim_dpi,$(TB_TOP),$(model_sources))" \
	  --run "$(call sim_gates,dv/gates/gates.f,$(TB_TOP),$(GATE_NETLIST),$(model_sources))"

$(MD_GATE_NETLIST): $(shell cat $(MD_RTL_LIST)) $(SDC)
	$(MAKE) --no-print-directory synth UNIT=$(MD_TOP)

gates-md-reset: $(MD_GATE_NETLIST)
	$(RUN_TESTS) --suite gates-md-reset --list dv/gates/md_reset_list --logs $(GATE_DIR)/md-reset \
	  --timeout $(GATE_TIMEOUT) \
	  --run "$(call sim_gates,dv/gates/md_reset_x.f,mrc_md_reset_x_tb,$(MD_GATE_NETLIST))"

gates-md-test: $(MD_GATE_NETLIST) $(MD_MODEL_LIST)
	$(RUN_TESTS) --suite gates-md-test --list dv/gates/md_list --logs $(GATE_DIR)/md-test \
	  --timeout $(GATE_TIMEOUT) --build "$(call sim_dpi,$(MD_TB_TOP),$(md_model_sources))" \
	  --run "$(call sim_gates,dv/gates/md_gates.f,$(MD_TB_TOP),$(MD_GATE_NETLIST),$(md_model_sources))"

# MUTATION
# Each row of the table is applied to its own copy under build/mutants/.
# MUTANT_ROWS='M31 M32' runs only those rows.
MUTANT_JOBS ?= $(if $(shared_slots),$(slot_count),2)
MUTANT_TIMEOUT ?= 600
MUTANT_ROWS ?=
mutant_suite = --suite $(1) "$(call sim_build,$(2),$(3),$(4))" "$(call sim_run,$(2),$(3),$(4))"

mutants: $(TB_LIST) $(MODEL_LIST) $(TEST_LIST) $(MD_TB_LIST) $(MD_MODEL_LIST) $(MD_TEST_LIST)
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_ROWS),--only $(MUTANT_ROWS)) \
	  --plusarg-option "+random_start=$(SIM_RANDOM_START)" \
	  $(call mutant_suite,top,$(TB_LIST),$(TB_TOP),$(model_sources)) \
	  $(call mutant_suite,md-top,$(MD_TB_LIST),$(MD_TB_TOP),$(md_model_sources)) \
	  $(foreach bench,$(BENCHES),$(call mutant_suite,$(bench),dv/unit/$(bench)/$(bench).f,mrc_$(bench)_tb,$(BENCH_C_$(bench))))

# FORMAL
# SymbiYosys resolves the files of a proof from the working directory, so
# each proof runs inside dv/formal. The tasks start longest first by dv/times.tsv,
# so that those running at once finish close together. Every task runs even
# when another fails, and the table of results is printed at the end.
FORMAL_DIR := $(abspath $(BUILD_DIR)/formal)
FORMAL_JOBS ?= 2
FORMAL_TASKS := mrc_arb.prove mrc_ledger.entries mrc_ledger.entries_small mrc_ledger.slots \
  mrc_ledger.members mrc_ledger.owed mrc_ledger.owed_alloc mrc_ledger.balance_state mrc_ledger.balance \
  mrc_md_cost.latency mrc_md_top.prove mrc_md_top.reach
formal_targets := $(addprefix formal-,$(FORMAL_TASKS))
# abc can hang when TERM is unset and TMPDIR is long, as on a CI machine.
formal_run = cd dv/formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$(1)_$(2) $(1).sby $(2)

.PHONY: $(formal_targets) formal-summary

formal:
	@status=0; \
	$(MAKE) --no-print-directory -k $(if $(shared_slots),,-j$(FORMAL_JOBS)) \
	  $(addprefix formal-,$(shell python3 dv/schedule.py formal $(FORMAL_TASKS))) || status=$$?; \
	$(MAKE) --no-print-directory formal-summary; \
	exit $$status

formal-arb: $(filter formal-mrc_arb.%,$(formal_targets))

formal-ledger: $(filter formal-mrc_ledger.%,$(formal_targets))

formal-md: $(filter formal-mrc_md_%,$(formal_targets))

$(formal_targets): formal-%:
	rm -rf $(FORMAL_DIR)/$(subst .,_,$*)
	mkdir -p $(FORMAL_DIR)
	$(call formal_run,$(basename $*),$(patsubst .%,%,$(suffix $*)))

# A task that left no status file did not finish and shows as MISSING.
formal-summary:
	@printf '%-24s %-6s %-6s %-10s %s\n' task mode depth result seconds
	@for task in $(subst .,_,$(FORMAL_TASKS)); do \
	  dir=$(FORMAL_DIR)/$$task; \
	  result=MISSING; \
	  [ -f $$dir/status ] && read -r result code cpu < $$dir/status; \
	  mode=$$(sed -n 's/^mode //p' $$dir/config.sby 2>/dev/null); \
	  depth=$$(sed -n 's/^depth //p' $$dir/config.sby 2>/dev/null); \
	  wall=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$dir/logfile.txt 2>/dev/null); \
	  printf '%-24s %-6s %-6s %-10s %s\n' $$task "$$mode" "$$depth" $$result "$$wall"; \
	done

# TIMES
times:
	python3 dv/record_times.py --build $(BUILD_DIR)

clean:
	rm -rf $(BUILD_DIR)
