# Beamformer tests: unit benches and top-level cases in Verilator and the simulator

BF_TOP ?= pst_bf_top
BF_RTL_F ?= rtl/pst_bf_top.f
BF_TB_F := dv/bf/tb/tb.f
BF_CASE_DIR := dv/tests/cases/bf

# The testbench's cycle watchdog catches a hung case, so this wall-clock limit only stops a
# runaway
BF_CASE_TIMEOUT ?= 7200

# The generic FIFO is shared with the tracker, so its checker comes along
BF_SHARED_CHECKERS := dv/checkers/pst_fifo_checker.sv
BF_SHARED_BINDS := dv/checkers/pst_fifo_bind.sv
BF_CHECKERS := $(BF_SHARED_CHECKERS) $(filter-out %_bind.sv,$(wildcard dv/checkers/pst_bf_*.sv)) \
  $(BF_SHARED_BINDS) $(wildcard dv/checkers/pst_bf_*_bind.sv)
BF_TB_DEPS := $(wildcard rtl/*.sv rtl/*.f dv/bf/tb/*) $(BF_CHECKERS)
BF_MODEL_DEPS := $(wildcard dv/model/bf_*.py dv/model/pst_bf_*.py)

BF_UNIT_TESTS := $(patsubst dv/bf/unit/%/,%,$(sort $(dir $(wildcard dv/bf/unit/*/))))
BF_CASES := $(basename $(notdir $(wildcard $(BF_CASE_DIR)/*.json)))

# Sizes
#
# A case that measures a figure of the full design carries "size": "full" and runs on 128 lanes in
# Verilator only. Every other case runs on 16 lanes, the other sizes left full, in Verilator and
# the simulator. The generator and checker take the same sizes as the testbench.
BF_SIZES ?= ELEMENTS=16
BF_FIRST_CASES ?= throughput full_eight_angles
bf_full_found := $(basename $(notdir $(shell grep -lE '"size"[[:space:]]*:[[:space:]]*"full"' \
  $(wildcard $(BF_CASE_DIR)/*.json) /dev/null)))
BF_FULL_CASES := $(foreach c,$(BF_FIRST_CASES),$(filter $(c),$(bf_full_found))) \
  $(filter-out $(BF_FIRST_CASES),$(bf_full_found))
BF_REDUCED_CASES := $(filter-out $(BF_FULL_CASES),$(BF_CASES))

bf_sims = $(or $(SIMS),verilator simulator)
bf_cases_in = $(if $(filter verilator,$(1)),$(BF_CASES),$(BF_REDUCED_CASES))
BF_TEST_RESULTS = $(foreach s,$(bf_sims), \
  $(foreach t,$(BF_UNIT_TESTS),$(BUILD)/tests/$(s)/bf/unit/$(t).result) \
  $(foreach t,$(call bf_cases_in,$(s)),$(BUILD)/tests/$(s)/bf/case/$(t).result))
BF_FULL_RESULTS = $(if $(filter verilator,$(bf_sims)),$(BF_FULL_CASES:%=$(BUILD)/tests/verilator/bf/case/%.result))
BF_COVERAGE_RESULTS = $(BF_UNIT_TESTS:%=$(BUILD)/tests/verilator/bf/unit/%.result) \
  $(BF_REDUCED_CASES:%=$(BUILD)/tests/verilator/bf/case/%.result)

bf-test: $$(BF_FULL_RESULTS) $$(filter-out $$(BF_FULL_RESULTS),$$(BF_TEST_RESULTS))
	@$(RUN_TEST) --summary $(KNOWN_ISSUES) $^

# Unit benches, named after their unit with or without the pst_bf_ prefix
bf_unit_base = $(patsubst pst_bf_%,%,$(1))
bf_unit_dut = $(firstword $(foreach m,pst_bf_$(call bf_unit_base,$(1)) $(1), \
  $(if $(wildcard rtl/$(m).sv),$(m))))
bf_unit_checkers = $(wildcard $(foreach k,checker bind,dv/checkers/pst_bf_$(call bf_unit_base,$(1))_$(k).sv))
bf_unit_missing = $(filter-out $(shell sed -e 's|^\./||' dv/bf/unit/$(1)/tb.f 2>/dev/null), \
  $(call bf_unit_checkers,$(1)))
bf_unit_gen = $(if $(wildcard dv/bf/unit/$(1)/gen.py),python3 dv/bf/unit/$(1)/gen.py --out $(2) --seed $(SEED))

# $(call bf_case_gen,CASE,OUT,SIZES) and the same for the checker
bf_case_gen = python3 dv/model/bf_gen.py $(BF_CASE_DIR)/$(1).json --out $(2) --sizes "$(3)"
bf_case_check = python3 dv/model/bf_check.py $(BF_CASE_DIR)/$(1).json --out $(2) --sizes "$(3)"

$(BUILD)/filelists/bf_top.f: FORCE
	@mkdir -p $(@D)
	@tmp=$@.$$$$; printf '%s\n' '-f $(BF_RTL_F)' $(BF_CHECKERS) '-f $(BF_TB_F)' > $$tmp; \
	if cmp -s $$tmp $@; then rm $$tmp; else mv $$tmp $@; fi

# Verilator models
#
# The reduced model serves every functional case, built with coverage unless TEST_COVERAGE is
# empty. Its 16 lanes give some 18 MB of C++ in functions so large that the default -Os takes far
# longer than the runs save, so it is split into small functions and compiled at -O1, with its
# run-once code at -O0.
BF_VL_SPLIT := --output-split-cfuncs 800
BF_VL_MAKE := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
BF_VL_SIZES := $(addprefix -G,$(BF_SIZES))
BF_VL_FLAGS = $(VL_FLAGS) $(BF_VL_SIZES) $(BF_VL_SPLIT)
BF_VL_COVERAGE_FLAGS = $(VL_COVERAGE_FLAGS) $(BF_VL_SIZES) $(BF_VL_SPLIT)

# Full model
#
# The full model runs only the cases of the full size and is built once for all of them. Verilator
# writes most of a lane's logic once per instance, because it reads the lane's inputs straight from
# the signals that drive them, so a flat build of the 128 lanes gave 215 MB of C++. We verilate the
# lane as a hierarchical block instead: its code is written once, with its bound checkers, and every
# instance calls that one library. The model is then some 17 MB, small enough for -O2 without the
# function split.
#
# Verilator 5.052 puts the block's library in place of its instances only when it is given a
# parameter file, which it writes itself only for type parameters. The lane has none, so we pass an
# empty file. Without it the top keeps its own copy of the lane and the library is built for
# nothing. The build fails if the top still holds a lane class, because that model would be
# correct but several times slower.
#
# On a busy machine the throughput case ran longer on two model threads than on one, so the full
# model runs on one thread and its cases run side by side instead.
BF_FULL_THREADS ?= 1
BF_FULL_BLOCK := dv/bf/bf_lane_block.vlt
BF_FULL_BLOCK_PARAMS := dv/bf/bf_lane_block_params.sv
BF_FULL_VL_FLAGS = $(VL_FLAGS) --threads $(BF_FULL_THREADS) --hierarchical $(BF_FULL_BLOCK) \
  --hierarchical-params-file $(BF_FULL_BLOCK_PARAMS)
BF_FULL_VL_MAKE := OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2

$(BUILD)/verilator/bf/top/model.status: $(BUILD)/filelists/bf_top.f $(BF_TB_DEPS)
	@$(call vl_model,$(BF_VL_FLAGS),$<,tb_bf_top,$(BF_VL_MAKE))

# The full model's file list is written when make reads this file, not by a forced rule. A forced
# prerequisite runs first and make goes on to start other models meanwhile, which left the longest
# build waiting behind up to ten shorter ones under make -j. Each make writes its own temporary
# file because CI reads this file in several makes at once.
BF_FULL_LIST := $(BUILD)/filelists/bf_full.f
$(shell mkdir -p $(dir $(BF_FULL_LIST)) && tmp=$(BF_FULL_LIST).$$$$ && \
  printf '%s\n' '-f $(BF_RTL_F)' $(BF_CHECKERS) '-f $(BF_TB_F)' > $$tmp && \
  if cmp -s $$tmp $(BF_FULL_LIST); then rm $$tmp; else mv $$tmp $(BF_FULL_LIST); fi)

$(BUILD)/verilator/bf/full/model.status: $(BF_FULL_LIST) $(BF_TB_DEPS) $(BF_FULL_BLOCK) $(BF_FULL_BLOCK_PARAMS)
	@$(call vl_model,$(BF_FULL_VL_FLAGS),$<,tb_bf_top,$(BF_FULL_VL_MAKE))
	@if compgen -G '$(@D)/obj/Vtb_bf_top_pst_bf_lane__*' > /dev/null; then echo failed > $@; \
	  echo "model $(@D): the top carries its own copy of the lane, so the lane block was not used"; fi

$(BUILD)/coverage/bf/top/model.status: $(BUILD)/filelists/bf_top.f $(BF_TB_DEPS)
	@$(call vl_model,$(BF_VL_COVERAGE_FLAGS),$<,tb_bf_top,$(BF_VL_MAKE))

$(BUILD)/verilator/bf/unit/%/model.status: $(BF_TB_DEPS) $$(wildcard dv/bf/unit/$$*/*)
	@$(call vl_model,$(VL_FLAGS),dv/bf/unit/$*/tb.f,tb_$*)

$(BUILD)/coverage/bf/unit/%/model.status: $(BF_TB_DEPS) $$(wildcard dv/bf/unit/$$*/*)
	@$(call vl_model,$(VL_COVERAGE_FLAGS),dv/bf/unit/$*/tb.f,tb_$*)

# Unit tests

$(BUILD)/tests/verilator/bf/unit/%.result: $(BUILD)/$(vl_build)/bf/unit/%/model.status
	@$(RUN_TEST) $@ $* MODEL=$< 'MISSING=$(call bf_unit_missing,$*)' \
	  'GEN=$(call bf_unit_gen,$*,$(basename $@))' \
	  'SIM=$(<D)/obj/Vtb_$* +dir=$(basename $@) $(VL_RUN) $(call vl_coverage_file,$(basename $@))'

$(BUILD)/tests/simulator/bf/unit/%.result: $(BF_TB_DEPS) $$(wildcard dv/bf/unit/$$*/*)
	@$(RUN_TEST) $@ $* 'MISSING=$(call bf_unit_missing,$*)' \
	  'BUILD=$(call sim_build,dv/bf/unit/$*/tb.f,tb_$*)' \
	  'GEN=$(call bf_unit_gen,$*,$(basename $@))' \
	  'SIM=$(call sim_run,dv/bf/unit/$*/tb.f,tb_$*,$(SEED),$(call bf_unit_dut,$*),+dir=$(basename $@))'

# Cases

$(BUILD)/tests/verilator/bf/case/%.result: $(BF_CASE_DIR)/%.json \
  $(BUILD)/$(vl_build)/bf/top/model.status $(BF_MODEL_DEPS)
	@TEST_TIMEOUT=$(BF_CASE_TIMEOUT) $(RUN_TEST) $@ $* MODEL=$(BUILD)/$(vl_build)/bf/top/model.status \
	  'GEN=$(call bf_case_gen,$*,$(basename $@),$(BF_SIZES))' \
	  'SIM=$(BUILD)/$(vl_build)/bf/top/obj/Vtb_bf_top +dir=$(basename $@) $(VL_RUN) $(call vl_coverage_file,$(basename $@))' \
	  'CHECK=$(call bf_case_check,$*,$(basename $@),$(BF_SIZES))'

$(BF_FULL_CASES:%=$(BUILD)/tests/verilator/bf/case/%.result): $(BUILD)/tests/verilator/bf/case/%.result: \
  $(BF_CASE_DIR)/%.json $(BUILD)/verilator/bf/full/model.status $(BF_MODEL_DEPS)
	@TEST_TIMEOUT=$(BF_CASE_TIMEOUT) $(RUN_TEST) $@ $* MODEL=$(BUILD)/verilator/bf/full/model.status \
	  'GEN=$(call bf_case_gen,$*,$(basename $@),)' \
	  'SIM=$(BUILD)/verilator/bf/full/obj/Vtb_bf_top +dir=$(basename $@) $(VL_RUN)' \
	  'CHECK=$(call bf_case_check,$*,$(basename $@),)'

$(BUILD)/tests/simulator/bf/case/%.result: $(BF_CASE_DIR)/%.json $(BUILD)/filelists/bf_top.f \
  $(BF_TB_DEPS) $(BF_MODEL_DEPS)
	@TEST_TIMEOUT=$(BF_CASE_TIMEOUT) $(RUN_TEST) $@ $* \
	  'BUILD=$(call sim_build,$(BUILD)/filelists/bf_top.f,tb_bf_top,$(BF_SIZES))' \
	  'GEN=$(call bf_case_gen,$*,$(basename $@),$(BF_SIZES))' \
	  'SIM=$(call sim_run,$(BUILD)/filelists/bf_top.f,tb_bf_top,$(SEED),$(BF_TOP),+dir=$(basename $@),$(BF_SIZES))' \
	  'CHECK=$(call bf_case_check,$*,$(basename $@),$(BF_SIZES))'

.PHONY: bf-test
