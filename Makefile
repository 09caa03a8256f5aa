# Pomfret-STE build, checks and synthesis

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:
# No file is intermediate, so none is deleted, and make takes each result in its listed order. With
# every file secondary instead, a result whose model was already built waited until the end of
# make's walk, which left the full-size cases to run last.
.NOTINTERMEDIATE:
.SECONDEXPANSION:
MAKEFLAGS += --no-builtin-rules
export PYTHONDONTWRITEBYTECODE := 1

BUILD ?= build
SEED ?= 1
TEST_TIMEOUT ?= 1200
VL_JOBS ?= 2
SIMS ?= verilator simulator
COVERAGE_MIN ?= 90
UNITS ?=
MUTANT_JOBS ?= 2
MUTANT_SIM ?= simulator
MUTANT_COUNT ?= 30
export TEST_TIMEOUT

include tools/tools.mk
include tools/pnr.mk
include tools/gate.mk

# Design
TOP := pst_top
RTL_F := rtl/pst_top.f
UNIT_MODULES := pst_csr pst_rdma pst_band pst_corr pst_wstat pst_norm pst_peak pst_wdma
REDUCED := ARRAY_ROWS=2 ARRAY_COLS=3 KERNEL_SAMPLES=3 KERNEL_LINES=2 SEARCH_RAMS=6 REF_RAMS=4
CONFIGS := full reduced
params_full :=
params_reduced := $(REDUCED)
top_full := $(TOP)
top_reduced := $(TOP)
rtl_f_full := $(RTL_F)
rtl_f_reduced := $(RTL_F)

# Beamformer
BF_TOP := pst_bf_top
BF_RTL_F := rtl/pst_bf_top.f
BF_UNIT_MODULES := pst_bf_csr pst_bf_seq pst_bf_rdma pst_bf_chbuf pst_bf_seed pst_bf_lane \
  pst_bf_sum pst_bf_wdma
BF_REDUCED := ELEMENTS=8 BAND_SAMPLES=16 MAX_LINES=8 MAX_SAMPLES=64
CONFIGS += bf-full bf-reduced
params_bf-full :=
params_bf-reduced := $(BF_REDUCED)
top_bf-full := $(BF_TOP)
top_bf-reduced := $(BF_TOP)
rtl_f_bf-full := $(BF_RTL_F)
rtl_f_bf-reduced := $(BF_RTL_F)

# ASAP7 slow corner and RAM macros
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
MACROS := fakeram_256x128 fakeram_64x22
SLOW_LIBS := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
# The macro libraries declare nanoseconds, so they go last and the cells' picoseconds set the unit
SYNTH_LIBS := $(SLOW_LIBS) $(foreach m,$(MACROS),$(LIB_DIR)/$(m).lib)
MACRO_MODELS := $(foreach m,$(MACROS),$(PLATFORM_DIR)/verilog/$(m).v)
BF_MACROS := fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256
BF_MACRO_MODELS := $(foreach m,$(BF_MACROS),$(firstword $(wildcard $(PLATFORM_DIR)/verilog/$(m).v \
  $(PLATFORM_DIR)/verilog/$(m).sv)))
BF_SYNTH_LIBS := $(SLOW_LIBS) $(foreach m,$(BF_MACROS),$(LIB_DIR)/$(m).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= 2

# Sources and tests
RTL_DEPS := $(wildcard rtl/*.sv rtl/*.f)
TB_DEPS := $(RTL_DEPS) $(wildcard dv/checkers/* dv/tb/*)
MODEL_DEPS := $(wildcard dv/model/*.py)
KNOWN_ISSUES := dv/known_issues.txt
UNIT_TESTS := $(patsubst dv/unit/%/,%,$(sort $(dir $(wildcard dv/unit/*/))))
CASES := $(basename $(notdir $(wildcard dv/tests/cases/*.json)))
TEST_IDS := $(addprefix unit/,$(UNIT_TESTS)) $(addprefix case/,$(CASES))
test_results = $(foreach s,$(1),$(foreach t,$(TEST_IDS),$(BUILD)/tests/$(s)/$(t).result))
TRACKER_CHECKERS := $(filter-out dv/checkers/pst_bf_%,$(wildcard dv/checkers/*.sv))
CHECKERS := $(filter-out %_bind.sv,$(TRACKER_CHECKERS)) $(filter %_bind.sv,$(TRACKER_CHECKERS))
TB_FILES := $(shell sed -e 's|^\./||' dv/tb/tb.f 2>/dev/null)
RUN_TEST := scripts/run-test

VL_FLAGS := --cc --exe --main --timing --assert -Wno-fatal --x-assign unique --x-initial unique
VL_COVERAGE_FLAGS := $(VL_FLAGS) --coverage-line --coverage-user

# The Verilator runs of make test use the coverage build and leave their data, which make coverage
# merges, so no test runs twice. TEST_COVERAGE= gives the plain build, which the mutant runs take.
TEST_COVERAGE ?= yes
vl_build := $(if $(TEST_COVERAGE),coverage,verilator)
vl_coverage_file = $(if $(TEST_COVERAGE),+verilator+coverage+file+$(1)/coverage.dat)

# Verilator writes the C++ and a make of our own compiles it. Under make -j that make takes its
# jobs from our job server, so the models and the tests share the cores, and a serial make gives
# it VL_JOBS jobs. Verilator's own build would join the files into one per job, which leaves a
# large model on a few long compiles.
vl_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(VL_JOBS))

# The full-size throughput case runs far longer than any other tracker test. Its targets are
# measured in Verilator, so it runs there alone, starts first, and has a model built for run time:
# Verilator's slower optimizations, the C++ at -O2, and X assignments to a fixed value, which
# leave every assertion in place.
SPEED_CASES ?= throughput_full
# It runs about 1,000 s here, near the default limit, and the testbench's cycle watchdog catches a
# hang, so its wall-clock limit only stops a runaway
SPEED_TIMEOUT ?= 3600
VL_SPEED_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -O3 --x-assign fast --x-initial unique
VL_SPEED_MAKE := OPT_FAST=-O2 OPT_GLOBAL=-O2

# The speed model's file list is written when make reads the Makefile, for the reason given with the
# beamformer's full model in dv/bf/bf.mk: a forced prerequisite let nine other models start first
SPEED_LIST := $(BUILD)/filelists/speed_top.f
$(shell mkdir -p $(dir $(SPEED_LIST)) && tmp=$(SPEED_LIST).$$$$ && \
  printf '%s\n' '-f $(RTL_F)' $(filter-out $(TB_FILES),$(CHECKERS)) '-f dv/tb/tb.f' > $$tmp && \
  if cmp -s $$tmp $(SPEED_LIST); then rm $$tmp; else mv $$tmp $(SPEED_LIST); fi)
VL_RUN := +verilator+seed+$(SEED) +verilator+rand+reset+2

all: lint test elab

help:
	@echo "lint      Verilator and slang on the full and reduced builds"
	@echo "test      unit tests and top-level cases in Verilator and the simulator (SIMS=...),"
	@echo "          the full-size throughput and beamformer cases in Verilator only"
	@echo "elab      synthesis lint: latches, loops, undriven and multiply driven nets"
	@echo "synth     full-size synthesis at the ASAP7 slow corner with the RAM macros"
	@echo "formal    every formal/*/*.sby, each task as a job of its own"
	@echo "          (one proof: build/formal/<folder>/<name>.result, one task of it:"
	@echo "          build/formal/<folder>/<name>/<task>.result)"
	@echo "coverage  line and branch coverage of both blocks' tests in Verilator, and cover points"
	@echo "mutants   mutant runs of the units in UNITS=\"...\""
	@echo "bf-synth  full-size synthesis of the beamformer at the ASAP7 slow corner, the lane first"
	@echo "bf-synth-check  the same at 16 elements beside a flat synthesis"
	@echo "bf-mutants  beamformer mutant runs of the units in BF_UNITS=\"...\""
	@echo "bf-test   the beamformer's unit tests and cases only"
	@echo "ci-times  the targets of CI_TARGETS=\"...\" under one job server, with the time each one is done"
	@echo "pnr       layout of the tracker (reduced top, pst_norm, pst_peak) and of the beamformer's units at"
	@echo "          both corners, with their equivalence and gate-level checks"

# Lint

lint: $(foreach c,$(CONFIGS),lint-verilator-$(c) lint-slang-$(c))

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(top_$*) lint/verilator.vlt -f $(rtl_f_$*) \
	  $(addprefix -G,$(params_$*))

lint-slang-%:
	slang -f lint/slang.f -f $(rtl_f_$*) --top $(top_$*) $(addprefix -G ,$(params_$*))

# Synthesis lint

elab: $(foreach c,$(CONFIGS),elab-$(c))

elab-%:
	@mkdir -p $(BUILD)/elab
	@log=$(BUILD)/elab/$*.log; \
	if ! $(call elab_run,$(rtl_f_$*),$(top_$*),$(params_$*),$(MACRO_MODELS) $(BF_MACRO_MODELS)) > $$log 2>&1; then \
	  cat $$log; echo "elab $*: failed"; exit 1; \
	fi; \
	findings=$$($(call elab_findings,$$log)); \
	if [ -n "$$findings" ]; then echo "$$findings"; echo "elab $*: findings above"; exit 1; fi; \
	echo "elab $*: clean"

# Tests

include dv/bf/bf.mk

# The longest runs start first: the beamformer's full-size cases, whose shared model takes the
# longest to build, then the tracker's throughput case
SPEED_RESULTS := $(if $(filter verilator,$(SIMS)),$(SPEED_CASES:%=$(BUILD)/tests/verilator/case/%.result))
TEST_RESULTS := $(BF_FULL_RESULTS) $(SPEED_RESULTS) $(filter-out $(SPEED_RESULTS) \
  $(SPEED_CASES:%=$(BUILD)/tests/simulator/case/%.result),$(call test_results,$(SIMS))) \
  $(filter-out $(BF_FULL_RESULTS),$(BF_TEST_RESULTS))

test: $(TEST_RESULTS) | model-test
	@$(RUN_TEST) --summary $(KNOWN_ISSUES) $^

# The reference models' own checks against hand-worked values
model-test:
	python3 dv/model/test_model.py
	python3 dv/model/test_bf_model.py

unit_base = $(patsubst pst_%,%,$(1))
unit_dut = $(if $(wildcard rtl/pst_$(call unit_base,$(1)).sv),pst_$(call unit_base,$(1)))
unit_checkers = $(wildcard $(foreach k,checker bind,dv/checkers/pst_$(call unit_base,$(1))_$(k).sv))
unit_missing = $(filter-out $(shell sed -e 's|^\./||' dv/unit/$(1)/tb.f 2>/dev/null), \
  $(call unit_checkers,$(1)))
unit_gen = $(if $(wildcard dv/unit/$(1)/gen.py),python3 dv/unit/$(1)/gen.py --out $(2) --seed $(SEED))
case_gen = python3 dv/model/gen.py dv/tests/cases/$(1).json --out $(2)
case_check = python3 dv/model/check.py dv/tests/cases/$(1).json --out $(2)

# A model that does not build leaves a status, so each of its tests reports FAIL build.
# $(call vl_model,FLAGS,FILELIST,TOP,MAKE_VARIABLES)
vl_model = mkdir -p $(@D); start=$$(date +%s); \
  if verilator $(1) -f $(2) --top-module $(3) -Mdir $(@D)/obj > $(@D)/build.log 2>&1 && \
    $(MAKE) --no-print-directory -C $(@D)/obj -f V$(3).mk V$(3) $(vl_jobs) $(4) >> $(@D)/build.log 2>&1; \
  then echo ok > $@; echo "model $(@D): built in $$(( $$(date +%s) - start )) s"; \
  else echo failed > $@; echo "model build failed: $(@D)/build.log"; fi

$(BUILD)/filelists/top.f: FORCE
	@mkdir -p $(@D)
	@tmp=$@.$$$$; printf '%s\n' '-f $(RTL_F)' $(filter-out $(TB_FILES),$(CHECKERS)) '-f dv/tb/tb.f' > $$tmp; \
	if cmp -s $$tmp $@; then rm $$tmp; else mv $$tmp $@; fi

$(BUILD)/verilator/unit/%/model.status: $(TB_DEPS) $$(wildcard dv/unit/$$*/*)
	@$(call vl_model,$(VL_FLAGS),dv/unit/$*/tb.f,tb_$*)

$(BUILD)/verilator/top/model.status: $(BUILD)/filelists/top.f $(TB_DEPS)
	@$(call vl_model,$(VL_FLAGS),$<,tb_top)

# The coverage builds of the top and of the tracker's units have functions so large that at the
# default -Os they took longer than the plain builds several times over (the norm and peak unit
# test's model 1,294 s in a two-core CI run), so they are split into small functions and compiled
# at -O1, their run-once code at -O0, as the beamformer's models are
VL_TOP_COVERAGE_FLAGS := $(VL_COVERAGE_FLAGS) --output-split-cfuncs 800
VL_TOP_COVERAGE_MAKE := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

$(BUILD)/coverage/unit/%/model.status: $(TB_DEPS) $$(wildcard dv/unit/$$*/*)
	@$(call vl_model,$(VL_TOP_COVERAGE_FLAGS),dv/unit/$*/tb.f,tb_$*,$(VL_TOP_COVERAGE_MAKE))

$(BUILD)/coverage/top/model.status: $(BUILD)/filelists/top.f $(TB_DEPS)
	@$(call vl_model,$(VL_TOP_COVERAGE_FLAGS),$<,tb_top,$(VL_TOP_COVERAGE_MAKE))

$(BUILD)/speed/top/model.status: $(SPEED_LIST) $(TB_DEPS)
	@$(call vl_model,$(VL_SPEED_FLAGS),$<,tb_top,$(VL_SPEED_MAKE))

$(BUILD)/tests/verilator/unit/%.result: $(BUILD)/$(vl_build)/unit/%/model.status
	@$(RUN_TEST) $@ $* MODEL=$< 'MISSING=$(call unit_missing,$*)' \
	  'GEN=$(call unit_gen,$*,$(basename $@))' \
	  'SIM=$(<D)/obj/Vtb_$* +dir=$(basename $@) $(VL_RUN) $(call vl_coverage_file,$(basename $@))'

$(BUILD)/tests/simulator/unit/%.result: $(TB_DEPS) $$(wildcard dv/unit/$$*/*)
	@$(RUN_TEST) $@ $* 'MISSING=$(call unit_missing,$*)' \
	  'BUILD=$(call sim_build,dv/unit/$*/tb.f,tb_$*)' \
	  'GEN=$(call unit_gen,$*,$(basename $@))' \
	  'SIM=$(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),$(call unit_dut,$*),+dir=$(basename $@))'

$(BUILD)/tests/verilator/case/%.result: dv/tests/cases/%.json $(BUILD)/$(vl_build)/top/model.status \
  $(MODEL_DEPS)
	@$(RUN_TEST) $@ $* MODEL=$(BUILD)/$(vl_build)/top/model.status \
	  'GEN=$(call case_gen,$*,$(basename $@))' \
	  'SIM=$(BUILD)/$(vl_build)/top/obj/Vtb_top +dir=$(basename $@) $(VL_RUN) $(call vl_coverage_file,$(basename $@))' \
	  'CHECK=$(call case_check,$*,$(basename $@))'

$(SPEED_CASES:%=$(BUILD)/tests/verilator/case/%.result): $(BUILD)/tests/verilator/case/%.result: \
  dv/tests/cases/%.json $(BUILD)/speed/top/model.status $(MODEL_DEPS)
	@TEST_TIMEOUT=$(SPEED_TIMEOUT) $(RUN_TEST) $@ $* MODEL=$(BUILD)/speed/top/model.status \
	  'GEN=$(call case_gen,$*,$(basename $@))' \
	  'SIM=$(BUILD)/speed/top/obj/Vtb_top +dir=$(basename $@) $(VL_RUN)' \
	  'CHECK=$(call case_check,$*,$(basename $@))'

$(BUILD)/tests/simulator/case/%.result: dv/tests/cases/%.json $(BUILD)/filelists/top.f $(TB_DEPS) \
  $(MODEL_DEPS)
	@$(RUN_TEST) $@ $* 'BUILD=$(call sim_build,$(BUILD)/filelists/top.f,tb_top)' \
	  'GEN=$(call case_gen,$*,$(basename $@))' \
	  'SIM=$(call sim_run,$(BUILD)/filelists/top.f,tb_top,$(SEED),$(TOP),+dir=$(basename $@))' \
	  'CHECK=$(call case_check,$*,$(basename $@))'

# Coverage

# The full-size throughput case reaches no line, branch or cover point that the smaller cases miss,
# and it alone would take longer than all of them, so coverage leaves it out. The beamformer's
# coverage runs its reduced cases on the reduced build, and the lines that only the full size
# reaches are excluded with their reason.
COVERAGE_SKIP ?= throughput_full
COVERAGE_WAIVERS := dv/coverage_waivers.txt
COVERAGE_PLANS := tracker=doc/testplan.rst beamformer=doc/bf_testplan.rst
COVERAGE_FILE_LISTS := tracker=$(RTL_F) beamformer=$(BF_RTL_F)
COVERAGE_RESULTS := $(BF_COVERAGE_RESULTS) \
  $(filter-out $(patsubst %,$(BUILD)/tests/verilator/case/%.result,$(COVERAGE_SKIP)), \
  $(call test_results,verilator))

# These are make test's own Verilator results, so under make test coverage each test runs once.
# Only the data of this run's tests is merged, so a skipped or removed test leaves nothing behind,
# and a test that passed without leaving data fails the target.
ifeq ($(TEST_COVERAGE),)
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
$(error coverage: TEST_COVERAGE is empty, so the tests would leave no data)
endif
endif

coverage: $(COVERAGE_RESULTS)
	@$(RUN_TEST) --summary $(KNOWN_ISSUES) $^ || true
	@missing=0; for r in $^; do \
	  if [ "$$(cat $$r)" = PASS ] && [ ! -f $${r%.result}/coverage.dat ]; then \
	    echo "coverage: $${r%.result} passed and left no coverage data"; missing=$$((missing + 1)); fi; \
	done; [ $$missing -eq 0 ]
	@dat=$$(for r in $^; do if [ -f $${r%.result}/coverage.dat ]; then echo $${r%.result}/coverage.dat; fi; done); \
	if [ -z "$$dat" ]; then echo "coverage: no coverage data"; exit 1; fi; \
	verilator_coverage --write $(BUILD)/coverage/coverage.dat $$dat; \
	verilator_coverage --write-info $(BUILD)/coverage/coverage.info $(BUILD)/coverage/coverage.dat; \
	rm -rf $(BUILD)/coverage/annotated; \
	verilator_coverage --annotate $(BUILD)/coverage/annotated --annotate-min 1 \
	  $(BUILD)/coverage/coverage.dat > /dev/null
	@awk -v min=$(COVERAGE_MIN) -v waivers=$(COVERAGE_WAIVERS) -v plans="$(COVERAGE_PLANS)" \
	  -v file_lists="$(COVERAGE_FILE_LISTS)" -f scripts/coverage.awk \
	  $(BUILD)/coverage/coverage.info $(BUILD)/coverage/coverage.dat

# Formal

# Every task of a .sby file is a make job of its own, so a proof's tasks run side by side under
# make's job server and each task's time limit counts from its own start. sby alone starts every
# task of a file at once and counts all their limits from then, also while a task waits for a slot.
FORMAL_SBY := $(wildcard formal/*/*.sby)
FORMAL_PROOFS := $(patsubst formal/%.sby,%,$(FORMAL_SBY))
FORMAL_TASKS := $(shell awk -f scripts/formal_tasks.awk $(FORMAL_SBY))
$(foreach p,$(filter !%,$(FORMAL_TASKS)),$(error formal/$(p:!%=%).sby names no tasks))
FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(BUILD)/formal/%.result)
FORMAL_TASK_RESULTS := $(FORMAL_TASKS:%=$(BUILD)/formal/%.result)
formal_task_results = $(patsubst %,$(BUILD)/formal/%.result,$(filter $(1)/%,$(FORMAL_TASKS)))
formal_task_sby = formal/$(patsubst %/,%,$(dir $(1))).sby

# The longest tasks start first, by their CPU time alone
FORMAL_FIRST := peak/peak/reduced wdma/wdma/take bf_walk/bf_walk/walk wdma/wdma/blocks rdma/rdma/lines \
  rdma/rdma/cover
FORMAL_FIRST_RESULTS := $(patsubst %,$(BUILD)/formal/%.result,$(filter $(FORMAL_TASKS),$(FORMAL_FIRST)))

# A proof that fails and is listed in the known issues as formal/<folder>/<name> is reported with
# its reason and does not fail the target.
formal: $(FORMAL_FIRST_RESULTS) $(FORMAL_RESULTS)
	@if [ -z "$(FORMAL_RESULTS)" ]; then echo "formal: no proof found"; exit 1; fi; \
	passed=0; failed=0; known=0; \
	for r in $(FORMAL_RESULTS); do \
	  id=formal/$${r#$(BUILD)/formal/}; id=$${id%.result}; \
	  reason=$$(awk -v id=$$id '$$1 == id { $$1 = ""; print substr($$0, 2) }' $(KNOWN_ISSUES)); \
	  if [ "$$(cat $$r)" = PASS ]; then passed=$$((passed + 1)); \
	  elif [ -n "$$reason" ]; then known=$$((known + 1)); echo "KNOWN $$id ($$reason)"; \
	  else failed=$$((failed + 1)); echo "FAIL $${r%.result}.log"; fi; \
	done; \
	[ $$known -eq 0 ] || echo "known issues: $$known proofs failed as listed in $(KNOWN_ISSUES)"; \
	echo "formal: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# A proof passes when every one of its tasks passed, and its log lists each task's result and log.
$(FORMAL_RESULTS): $(BUILD)/formal/%.result: $$(call formal_task_results,$$*)
	@status=PASS; : > $(basename $@).log; \
	for r in $^; do \
	  echo "$$(cat $$r) $${r%.result}.log" >> $(basename $@).log; \
	  [ "$$(cat $$r)" = PASS ] || status=FAIL; \
	done; \
	echo $$status > $@

# A .sby file names its sources relative to its own folder. An undecided, timed-out or failed task
# gives a nonzero exit, and each counts as a failure. Every task has a time limit in its .sby file
# of at least five times its CPU time alone and at least five minutes. On a two-core machine a task
# gets about one core, and a prove task's base case and induction may run one after the other.
# FORMAL_TIMEOUT stops a task that runs past its limit, which also fails. Each task's wall and CPU
# time are printed.
FORMAL_TIMEOUT ?= 3000

$(FORMAL_TASK_RESULTS): $(BUILD)/formal/%.result: $$(call formal_task_sby,$$*) $(RTL_DEPS) \
  $(wildcard formal/*/*)
	@mkdir -p $(@D)
	@start=$$(date +%s); rm -f $(basename $@).cpu; \
	if (cd $(<D) && timeout --kill-after=30 $(FORMAL_TIMEOUT) /usr/bin/time -f '%U %S' \
	  -o $(abspath $(basename $@)).cpu sby -f -d $(abspath $(basename $@)) $(<F) $(notdir $*)) \
	  > $(basename $@).log 2>&1; \
	then echo PASS > $@; \
	else code=$$?; echo FAIL > $@; [ $$code -ne 124 ] || echo "formal/$*: stopped after $(FORMAL_TIMEOUT) s"; fi; \
	cpu=$$(awk 'NF == 2 { printf "%.0f", $$1 + $$2 }' $(basename $@).cpu 2>/dev/null || true); \
	echo "$$(cat $@) formal/$* ($$(( $$(date +%s) - start )) s, $${cpu:-?} s CPU)"

# Synthesis

synth: $(BUILD)/synth/$(TOP).v
	@cat $(BUILD)/synth/summary.txt

# The summary is printed also when the run fails on what it found
$(BUILD)/synth/$(TOP).v: $(RTL_DEPS) syn/pst_top.sdc tools/synth.tcl
	@mkdir -p $(@D)
	@rm -f $(@D)/summary.txt
	@echo "synthesis log: $(@D)/synth.log"
	@if $(call synth_run,$(@D),$(RTL_F),$(TOP),syn/pst_top.sdc,$(SYNTH_LIBS),$(UNIT_MODULES),$(SYNTH_DONT_USE),rst_n) \
	  > $(@D)/synth.log 2>&1; then :; \
	else tail -n 20 $(@D)/synth.log; cat $(@D)/summary.txt 2>/dev/null || true; exit 1; fi

# Beamformer synthesis at full size, outside CI
# The 128 lanes are one module, so it is built once. The lane is synthesized alone under its own
# constraints, OpenSTA writes a timing model of that netlist, and the rest of the top is
# synthesized with every lane a black box timed by the model. The lane keeps a margin in synthesis
# (BF_LANE_AIM, a share of the period), because its model is frozen and later steps can't mend it.
# bf-synth-check runs the same at 16 elements beside a flat synthesis of that size.
BF_LANE := pst_bf_lane
BF_LANE_MODULES := pst_bf_lane_prep pst_bf_lane_words pst_bf_lane_walk pst_bf_lane_weight \
  pst_bf_lane_token pst_bf_lane_product
# pst_bf_dist is kept so that each group keeps its own registers. Flattened, the eight groups' equal
# registers were joined into one, whose net then ran to all 128 lanes.
BF_REST_MODULES := $(filter-out $(BF_LANE),$(BF_UNIT_MODULES)) pst_bf_dist
BF_LANE_AIM ?= 0.95
BF_SYNTH_DIR := $(BUILD)/bf-synth
bf_synth_params_full :=
bf_synth_params_e16 := ELEMENTS=16

bf-synth: $(BF_SYNTH_DIR)/full/top/$(BF_TOP).v $(BF_SYNTH_DIR)/full/top/timing.txt
	@echo "== lane"; cat $(BF_SYNTH_DIR)/full/lane/summary.txt
	@echo "== lane in OpenSTA"; cat $(BF_SYNTH_DIR)/full/lane/model_timing.txt
	@echo "== top with the lane models"; cat $(BF_SYNTH_DIR)/full/top/summary.txt
	@echo "== top in OpenSTA"; cat $(BF_SYNTH_DIR)/full/top/timing.txt

# Worst slack of both methods at 16 elements, side by side. A figure that is missing fails.
bf_figure = figure=$$(sed -n 's/^$(2) \(-\{0,1\}[0-9.]*\)\( ps\)\{0,1\}$$/\1/p' $(1) | head -n 1); \
  [ -n "$$figure" ] || { echo "$(1): no line '$(2)'"; exit 1; }

bf_check_row = $(call bf_figure,$(BF_SYNTH_DIR)/e16/flat/$(1),$(2)); flat=$$figure; \
  $(call bf_figure,$(BF_SYNTH_DIR)/e16/top/$(1),$(2)); top=$$figure; \
  $(call bf_figure,$(BF_SYNTH_DIR)/e16/lane/$(3),$(2)); lane=$$figure; \
  printf '%-58s %12.1f %12.1f %12.1f\n' "$(4)" $$flat $$top $$lane

bf-synth-check: $(BF_SYNTH_DIR)/e16/flat/timing.txt $(BF_SYNTH_DIR)/e16/top/timing.txt
	@printf '%-58s %12s %12s %12s\n' "16 elements, slow corner, ps" flat top lane
	@$(call bf_check_row,results.rpt,worst slack,results.rpt,worst slack by synthesis (ideal clock, fan-out wires))
	@$(call bf_check_row,results.rpt,total negative slack,results.rpt,total negative slack by synthesis)
	@$(call bf_check_row,summary.txt,worst slack,summary.txt,worst slack by synthesis's estimate of the layout)
	@$(call bf_check_row,timing.txt,worst slack,model_timing.txt,worst slack by OpenSTA (pin loads, no wires))
	@$(call bf_check_row,timing.txt,total negative slack,model_timing.txt,total negative slack by OpenSTA)

# A summary is printed also when the run fails on what it found
bf_synth_fail = { tail -n 20 $(1)/synth.log; cat $(1)/summary.txt 2>/dev/null || true; exit 1; }

$(BF_SYNTH_DIR)/%/lane/$(BF_LANE).v: $(RTL_DEPS) syn/pst_bf_lane.sdc tools/synth.tcl tools/tools.mk
	@mkdir -p $(@D)
	@rm -f $(@D)/summary.txt
	@echo "lane synthesis log: $(@D)/synth.log"
	@$(call synth_run,$(@D),$(BF_RTL_F),$(BF_LANE),syn/pst_bf_lane.sdc,$(SLOW_LIBS),$(BF_LANE_MODULES),$(SYNTH_DONT_USE),rst_n,$(bf_synth_params_$*),,$(BF_LANE_AIM)) \
	  > $(@D)/synth.log 2>&1 || $(call bf_synth_fail,$(@D))

$(BF_SYNTH_DIR)/%/lane/$(BF_LANE).lib: $(BF_SYNTH_DIR)/%/lane/$(BF_LANE).v syn/bf_lane_model.tcl
	@rm -f $@ $(@D)/model_timing.txt
	@MODEL_LIBS="$(SLOW_LIBS)" MODEL_NETLIST=$< MODEL_TOP=$(BF_LANE) MODEL_SDC=syn/pst_bf_lane.sdc MODEL_LIB=$@ \
	  sta -no_init -no_splash -exit syn/bf_lane_model.tcl > $(@D)/model.log 2>&1 || { tail -n 20 $(@D)/model.log; exit 1; }
	@grep -q 'cell ("$(BF_LANE)")' $@ || { echo "$@: no cell $(BF_LANE)"; exit 1; }

$(BF_SYNTH_DIR)/%/top/$(BF_TOP).v: $(BF_SYNTH_DIR)/%/lane/$(BF_LANE).lib $(RTL_DEPS) syn/pst_bf_top.sdc tools/synth.tcl tools/tools.mk
	@mkdir -p $(@D)
	@rm -f $(@D)/summary.txt
	@echo "synthesis log of the top with the lane models: $(@D)/synth.log"
	@$(call synth_run,$(@D),$(BF_RTL_F),$(BF_TOP),syn/pst_bf_top.sdc,$(BF_SYNTH_LIBS) $(abspath $<),$(BF_REST_MODULES),$(SYNTH_DONT_USE),rst_n,$(bf_synth_params_$*),$(BF_LANE)=$(BF_SYNTH_DIR)/$*/lane/summary.txt) \
	  > $(@D)/synth.log 2>&1 || $(call bf_synth_fail,$(@D))

# The top with its boxes, or the flat design, in OpenSTA
bf_timing_lane = $(if $(filter %/top,$(1)),$(abspath $(BF_SYNTH_DIR)/$(patsubst %/top,%,$(1))/lane/$(BF_LANE).lib))

$(BF_SYNTH_DIR)/%/timing.txt: $(BF_SYNTH_DIR)/%/$(BF_TOP).v syn/bf_top_timing.tcl
	@rm -f $@
	@TIMING_LIBS="$(BF_SYNTH_LIBS) $(call bf_timing_lane,$*)" TIMING_NETLIST=$< TIMING_TOP=$(BF_TOP) \
	  TIMING_SDC=syn/pst_bf_top.sdc TIMING_BOXES="$(if $(call bf_timing_lane,$*),$(BF_LANE))" TIMING_OUT=$@.tmp \
	  sta -no_init -no_splash -exit syn/bf_top_timing.tcl > $(@D)/timing.log 2>&1 || { tail -n 20 $(@D)/timing.log; exit 1; }
	@mv $@.tmp $@

# The whole design in one run, as a check of the method at a size where it fits
$(BF_SYNTH_DIR)/%/flat/$(BF_TOP).v: $(RTL_DEPS) syn/pst_bf_top.sdc tools/synth.tcl tools/tools.mk
	@mkdir -p $(@D)
	@rm -f $(@D)/summary.txt
	@echo "flat synthesis log: $(@D)/synth.log"
	@$(call synth_run,$(@D),$(BF_RTL_F),$(BF_TOP),syn/pst_bf_top.sdc,$(BF_SYNTH_LIBS),$(BF_REST_MODULES) $(BF_LANE),$(SYNTH_DONT_USE),rst_n,$(bf_synth_params_$*)) \
	  > $(@D)/synth.log 2>&1 || $(call bf_synth_fail,$(@D))

# Layout

# The reduced top holds every unit. pst_norm keeps its full-width lanes at any size, so it is also
# laid out alone at the full size, and so is pst_peak, whose lane RAM only maps to a macro there.
PNR_DESIGNS ?= top norm peak
pnr_top_top := $(TOP)
pnr_params_top := $(REDUCED)
pnr_keep_top := $(UNIT_MODULES)
pnr_top_norm := pst_norm
pnr_params_norm :=
pnr_keep_norm :=
pnr_top_peak := pst_peak
pnr_params_peak :=
pnr_keep_peak :=
PNR_CORES ?= 3
PNR_CONFIG := syn/config.mk
PNR_DEPS := $(PNR_CONFIG) syn/pnr.sdc syn/reset_timing.tcl syn/final_figures.tcl tools/pnr.mk

PNR_SYNTH_NETLISTS := $(foreach d,$(PNR_DESIGNS),$(BUILD)/pnr/$(d)/synth.v)
PNR_ROUTED_NETLISTS := $(foreach d,$(PNR_DESIGNS),$(BUILD)/pnr/$(d)/route.v)
PNR_FIGURES := $(foreach d,$(PNR_DESIGNS),$(BUILD)/pnr/$(d)/figures.txt)

pnr: $(foreach d,$(PNR_DESIGNS),pnr-$(d)) pnr-equivalence pnr-gate

pnr-synth: $(PNR_SYNTH_NETLISTS)

$(addprefix pnr-,$(PNR_DESIGNS)): pnr-%: $(BUILD)/pnr/%/figures.txt
	@cat $<

# Synthesis for layout, with the stages folder for the equivalence checker
$(PNR_SYNTH_NETLISTS): $(BUILD)/pnr/%/synth.v: $(RTL_DEPS) syn/pnr.sdc tools/pnr_synth.tcl tools/pnr.mk
	@mkdir -p $(@D)
	@rm -rf $(@D)/stages
	@echo "synthesis for layout of $*: $(@D)/synth.log"
	@if $(call pnr_synth_run,$(@D),$(RTL_F),$(pnr_top_$*),syn/pnr.sdc,$(SYNTH_LIBS),$(pnr_keep_$*),$(SYNTH_DONT_USE),rst_n,$(pnr_params_$*)) \
	  > $(@D)/synth.log 2>&1; then :; else tail -n 20 $(@D)/synth.log; rm -f $@; exit 1; fi
	@findings=$$($(call pnr_synth_findings,$(@D)/synth.log)); \
	if [ -n "$$findings" ]; then echo "$$findings"; rm -f $@; echo "synthesis for layout of $*: findings above"; exit 1; fi

# The flow copies the netlist in its synthesis step. Later make calls of the flow would redo that
# step and every one after it, so they are told that its results are up to date.
pnr_flow_results = $(abspath $(BUILD)/pnr/$(1)/flow)/results/asap7/$(1)/base
pnr_flow_vars = PNR_DESIGN=$(1) PNR_TOP=$(pnr_top_$(1)) PNR_NETLIST=$(abspath $(BUILD)/pnr/$(1)/synth.v)

$(PNR_ROUTED_NETLISTS): $(BUILD)/pnr/%/route.v: $(BUILD)/pnr/%/synth.v $(PNR_DEPS)
	@rm -rf $(@D)/flow
	@echo "layout of $*: $(@D)/flow.log"
	@if $(call pnr_flow_run,$(PNR_CONFIG),$(@D)/flow,synth,$(call pnr_flow_vars,$*)) > $(@D)/flow.log 2>&1 && \
	  $(call pnr_flow_run,$(PNR_CONFIG),$(@D)/flow,finish,$(call pnr_flow_vars,$*) \
	    -o $(call pnr_flow_results,$*)/1_2_yosys.v -o $(call pnr_flow_results,$*)/1_2_yosys.sdc) \
	    >> $(@D)/flow.log 2>&1; then :; else tail -n 30 $(@D)/flow.log; exit 1; fi
	@cp $(call pnr_flow_results,$*)/6_final.v $@

$(PNR_FIGURES): $(BUILD)/pnr/%/figures.txt: $(BUILD)/pnr/%/route.v scripts/pnr_figures.py
	@python3 scripts/pnr_figures.py --design $* --flow $(@D)/flow > $@.tmp || { cat $@.tmp; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

PHONY_PNR := pnr pnr-synth $(addprefix pnr-,$(PNR_DESIGNS))

# Gate level and equivalence

# Each routed netlist, and the reduced top's netlist from synthesis for layout, is proved equal to
# the RTL at the same parameters. The checker runs in the result's own folder with its inputs in
# in/, as hard links because it refuses paths through symbolic links.
# NETLIST_BUILD names another build's layout folder, whose netlists are then taken as they are.
NETLIST_BUILD ?= $(BUILD)/pnr
EQ_NETLISTS ?= top/synth $(foreach d,$(PNR_DESIGNS),$(d)/route)
EQ_RESULTS := $(BUILD)/equivalence/reset_sync.result \
  $(foreach n,$(EQ_NETLISTS),$(BUILD)/equivalence/$(subst /,-,$(n)).result)

# The reference reads the reset synchronizer with its chain inverted, as the netlist's flops hold
# it. That copy is proved equal to the RTL synchronizer on its own, register by register.
EQ_SYNC := dv/equivalence/pst_reset_sync.sv
EQ_REF_F := $(BUILD)/equivalence/ref.f
eq_design = $(firstword $(subst -, ,$(1)))
eq_kind = $(lastword $(subst -, ,$(1)))

pnr-equivalence: $(EQ_RESULTS)
	@passed=0; failed=0; \
	for r in $^; do \
	  name=$$(basename $${r%.result}); \
	  echo "$$(cat $$r) $$name ($$(cat $${r%.result}/seconds) s)"; \
	  if [ "$$(cat $$r)" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "pnr-equivalence: $$passed proved, $$failed failed"; [ $$failed -eq 0 ]

$(EQ_REF_F): $(RTL_F) $(EQ_SYNC)
	@mkdir -p $(@D)
	@sed -e 's|^rtl/pst_reset_sync\.sv$$|$(EQ_SYNC)|' $< > $@.tmp
	@grep -qx '$(EQ_SYNC)' $@.tmp || { rm -f $@.tmp; echo "$<: no rtl/pst_reset_sync.sv to replace"; exit 1; }
	@mv $@.tmp $@

$(BUILD)/equivalence/%/ref.v: $(RTL_DEPS) $(EQ_REF_F) tools/gate.mk
	@mkdir -p $(@D)
	@if ! $(call eq_ref_run,$@,$(EQ_REF_F),$(pnr_top_$*),$(pnr_params_$*),$(foreach m,$(MACROS),$(LIB_DIR)/$(m).lib),$(MACROS),$(pnr_keep_$*)) \
	  > $(@D)/ref.log 2>&1; then cat $(@D)/ref.log; rm -f $@; exit 1; fi
	@findings=$$($(call eq_ref_findings,$@.findings)); \
	if [ -n "$$findings" ]; then echo "$$findings"; rm -f $@; echo "reference of $*: findings above"; exit 1; fi

# A run that does not prove equality leaves FAIL with the checker's reason
$(BUILD)/equivalence/%.result: $$(BUILD)/equivalence/$$(call eq_design,$$*)/ref.v \
  $$(NETLIST_BUILD)/$$(call eq_design,$$*)/$$(call eq_kind,$$*).v tools/gate.mk
	@rm -rf $(basename $@) $@
	@mkdir -p $(basename $@)/in
	@ln $< $(basename $@)/in/ref.v
	@ln $<.boxes $(basename $@)/in/ref.v.boxes
	@ln $(word 2,$^) $(basename $@)/in/net.v
	@cp -rl $(NETLIST_BUILD)/$(call eq_design,$*)/stages $(basename $@)/in/stages
	@$(call eq_job,$(basename $@),$(pnr_top_$(call eq_design,$*)),$(SYNTH_LIBS),clk)
	@echo "equivalence of $*: $(basename $@)/run.log"
	@start=$$(date +%s); \
	if ($(call eq_run,$(basename $@))) > $(basename $@)/run.log 2>&1; then code=0; else code=$$?; fi; \
	echo $$(( $$(date +%s) - start )) > $(basename $@)/seconds; \
	$(call eq_verdict,$$code) > $@; echo "$$(cat $@) $*"

# The inverted synchronizer, lowered to gates by Yosys, against the RTL one
EQ_SYNC_DIR := $(BUILD)/equivalence/reset_sync
EQ_SYNC_LOWER := read_verilog -sv $(EQ_SYNC); hierarchy -top pst_reset_sync; proc; opt; techmap; \
  opt_clean; write_verilog -noattr -noexpr $(EQ_SYNC_DIR)/in/net.v
$(BUILD)/equivalence/reset_sync.result: $(EQ_SYNC) rtl/pst_reset_sync.sv tools/gate.mk
	@rm -rf $(EQ_SYNC_DIR) $@
	@mkdir -p $(EQ_SYNC_DIR)/in
	@echo rtl/pst_reset_sync.sv > $(EQ_SYNC_DIR)/rtl.f
	@if ! $(call eq_ref_run,$(EQ_SYNC_DIR)/in/ref.v,$(EQ_SYNC_DIR)/rtl.f,pst_reset_sync,,,,) \
	  > $(EQ_SYNC_DIR)/ref.log 2>&1; then cat $(EQ_SYNC_DIR)/ref.log; exit 1; fi
	@findings=$$($(call eq_ref_findings,$(EQ_SYNC_DIR)/in/ref.v.findings)); \
	if [ -n "$$findings" ]; then echo "$$findings"; echo "reference of reset_sync: findings above"; exit 1; fi
	@yosys -q -p '$(EQ_SYNC_LOWER)' > $(EQ_SYNC_DIR)/lower.log 2>&1 || { cat $(EQ_SYNC_DIR)/lower.log; exit 1; }
	@$(call eq_sync_job,$(EQ_SYNC_DIR),pst_reset_sync,clk)
	@start=$$(date +%s); \
	if ($(call eq_run,$(EQ_SYNC_DIR))) > $(EQ_SYNC_DIR)/run.log 2>&1; then code=0; else code=$$?; fi; \
	echo $$(( $$(date +%s) - start )) > $(EQ_SYNC_DIR)/seconds; \
	$(call eq_verdict,$$code) > $@; echo "$$(cat $@) reset_sync"

# One case of the reduced top on its netlists, from synthesis for layout and routed, and the reset
# check from X on each. The case is first run on the RTL at the same size, so a fault of the
# testbench or of the resized model shows there and not as a netlist fault.
GATE_DESIGN ?= top
GATE_NETLISTS ?= synth route
GATE_CASE ?= dv/gate/reduced_small.json
GATE_DIR := $(BUILD)/gate/$(GATE_DESIGN)
GATE_DEPS := $(wildcard dv/gate/*) $(TB_DEPS) $(MODEL_DEPS) tools/gate.mk
gate_gen = python3 dv/gate/reduced.py gen --sizes "$(pnr_params_$(GATE_DESIGN))" $(GATE_CASE) --out $(1)
gate_check = python3 dv/gate/reduced.py check --sizes "$(pnr_params_$(GATE_DESIGN))" $(GATE_CASE) --out $(1)
GATE_RESULTS := $(GATE_DIR)/rtl-case.result \
  $(foreach n,$(GATE_NETLISTS),$(GATE_DIR)/$(n)-case.result $(GATE_DIR)/$(n)-reset.result)

pnr-gate: $(GATE_RESULTS)
	@$(RUN_TEST) --summary /dev/null $^

$(GATE_DIR)/rtl-case.result: $(GATE_DEPS) $(RTL_DEPS)
	@$(RUN_TEST) $@ gate 'GEN=$(call gate_gen,$(basename $@))' \
	  'SIM=$(call gate_rtl_run,dv/gate/tb.f,tb_gate,$(SEED),$(pnr_params_$(GATE_DESIGN)),+dir=$(basename $@))' \
	  'CHECK=$(call gate_check,$(basename $@))'

$(GATE_DIR)/%-case.result: $(NETLIST_BUILD)/$(GATE_DESIGN)/%.v $(GATE_DEPS)
	@$(RUN_TEST) $@ gate 'GEN=$(call gate_gen,$(basename $@))' \
	  'SIM=$(call gate_sim_run,$<,dv/gate/tb.f,tb_gate,$(SEED),+dir=$(basename $@))' \
	  'CHECK=$(call gate_check,$(basename $@))'

# Four states and no random start, so every flop that reset does not set stays X
$(GATE_DIR)/%-reset.result: $(NETLIST_BUILD)/$(GATE_DESIGN)/%.v $(GATE_DEPS)
	@$(RUN_TEST) $@ reset 'SIM=$(call gate_sim_run,$<,dv/gate/reset.f,tb_reset,$(SEED),)'

.PHONY: pnr-equivalence pnr-gate

# CI

# Every target's jobs share one job server in one make, so the cores are never oversubscribed and
# no target's jobs wait for a slot that another target holds. make walks the goals in order, so
# test's long chains (the full-size models and their cases) start first. A target leaves a mark
# with the seconds from the start when it is done, and ci-report prints them afterwards. A target
# that failed leaves no mark, and make -k still runs the rest.
CI_TARGETS ?= test coverage formal lint elab
CI_DIR := $(BUILD)/ci

ci-times:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@date +%s > $(CI_DIR)/start
	@code=0; $(MAKE) --no-print-directory -k ci-first || code=$$?; \
	$(MAKE) --no-print-directory -k ci-marks || code=$$?; \
	$(MAKE) --no-print-directory ci-report; exit $$code

# The models of the full-size cases are built before anything else. Under -j, make starts jobs in
# the order it walks the goals and comes back to a result whose model was still building only
# after it has walked every other goal, so the longest cases would otherwise start near the end.
ci-first: $(if $(filter test,$(CI_TARGETS)),$(patsubst %,$(BUILD)/%/model.status,\
  $(if $(BF_FULL_RESULTS),verilator/bf/full) $(if $(SPEED_RESULTS),speed/top)))

ci-marks: $(CI_TARGETS:%=$(CI_DIR)/%.done)

$(CI_TARGETS:%=$(CI_DIR)/%.done): $(CI_DIR)/%.done: %
	@echo $$(( $$(date +%s) - $$(cat $(CI_DIR)/start) )) > $@

ci-report:
	@failed=0; \
	printf '%-12s %12s  %s\n' target "done after" result; \
	for t in $(CI_TARGETS); do \
	  if [ -f $(CI_DIR)/$$t.done ]; then printf '%-12s %10s s  passed\n' $$t $$(cat $(CI_DIR)/$$t.done); \
	  else printf '%-12s %12s  failed\n' $$t -; failed=1; fi; \
	done; \
	[ $$failed -eq 0 ]

# Beamformer layout

include syn/bf_pnr.mk

# Mutants

# Under make -j the script takes its jobs from make's job server (a fifo, which make 4.4 passes to
# every recipe)
mutants:
	python3 scripts/mutants.py run --units "$(UNITS)" --jobs $(MUTANT_JOBS) --sim $(MUTANT_SIM)

mutants-draw:
	python3 scripts/mutants.py draw --count $(MUTANT_COUNT)

bf-mutants:
	python3 scripts/mutants.py --block bf run --units "$(BF_UNITS)" --jobs $(MUTANT_JOBS) --sim $(MUTANT_SIM)

bf-mutants-draw:
	python3 scripts/mutants.py --block bf draw --count $(MUTANT_COUNT)

clean:
	rm -rf $(BUILD)

FORCE:

.PHONY: all help lint elab test model-test coverage formal synth bf-synth bf-synth-check $(PHONY_PNR) mutants mutants-draw \
  bf-mutants bf-mutants-draw ci-times ci-first ci-marks ci-report clean FORCE
