# Beamformer tests: unit benches and top-level cases in Verilator and the simulator

BF_TOP ?= pst_bf_top
BF_RTL_F ?= rtl/pst_bf_top.f
BF_TB_F := dv/bf/tb/tb.f
BF_CASE_DIR := dv/tests/cases/bf

# The testbench's cycle watchdog catches a hung case, so this wall-clock limit only stops a
# runaway. Four full frames take about 20 minutes in Verilator on a loaded machine.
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

# Full frames carry "verilator_only": true. The targets are measured in Verilator, and a frame
# takes far longer in the simulator.
BF_VERILATOR_ONLY := $(basename $(notdir $(shell grep -lE '"verilator_only"[[:space:]]*:[[:space:]]*true' \
  $(wildcard $(BF_CASE_DIR)/*.json) /dev/null)))

bf_sims = $(or $(SIMS),verilator simulator)
bf_cases_in = $(if $(filter simulator,$(1)),$(filter-out $(BF_VERILATOR_ONLY),$(BF_CASES)),$(BF_CASES))
BF_TEST_RESULTS = $(foreach s,$(bf_sims), \
  $(foreach t,$(BF_UNIT_TESTS),$(BUILD)/tests/$(s)/bf/unit/$(t).result) \
  $(foreach t,$(call bf_cases_in,$(s)),$(BUILD)/tests/$(s)/bf/case/$(t).result))

bf-test: $$(BF_TEST_RESULTS)
	@$(RUN_TEST) --summary $(KNOWN_ISSUES) $^

# Unit benches, named after their unit with or without the pst_bf_ prefix
bf_unit_base = $(patsubst pst_bf_%,%,$(1))
bf_unit_dut = $(firstword $(foreach m,pst_bf_$(call bf_unit_base,$(1)) $(1), \
  $(if $(wildcard rtl/$(m).sv),$(m))))
bf_unit_checkers = $(wildcard $(foreach k,checker bind,dv/checkers/pst_bf_$(call bf_unit_base,$(1))_$(k).sv))
bf_unit_missing = $(filter-out $(shell sed -e 's|^\./||' dv/bf/unit/$(1)/tb.f 2>/dev/null), \
  $(call bf_unit_checkers,$(1)))
bf_unit_gen = $(if $(wildcard dv/bf/unit/$(1)/gen.py),python3 dv/bf/unit/$(1)/gen.py --out $(2) --seed $(SEED))
bf_case_gen = python3 dv/model/bf_gen.py $(BF_CASE_DIR)/$(1).json --out $(2)
bf_case_check = python3 dv/model/bf_check.py $(BF_CASE_DIR)/$(1).json --out $(2)

$(BUILD)/filelists/bf_top.f: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' '-f $(BF_RTL_F)' $(BF_CHECKERS) '-f $(BF_TB_F)' > $@.tmp
	@if cmp -s $@.tmp $@; then rm $@.tmp; else mv $@.tmp $@; fi

# One Verilator model of the top serves every case. Its 128 lanes give some 100 MB of C++, which
# takes over an hour to compile at the default optimization, so the model is compiled at -O1 and
# its run-once code at -O0. Cycle counts do not depend on it.
# Its C++ is split into small functions so that many compiler jobs share it.
BF_VL_JOBS ?= 8
BF_VL_FLAGS = $(VL_FLAGS) --build-jobs $(BF_VL_JOBS) --output-split-cfuncs 800 \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

$(BUILD)/verilator/bf/top/model.status: $(BUILD)/filelists/bf_top.f $(BF_TB_DEPS)
	@$(call vl_model,$(BF_VL_FLAGS),$<,tb_bf_top)

$(BUILD)/verilator/bf/unit/%/model.status: $(BF_TB_DEPS) $$(wildcard dv/bf/unit/$$*/*)
	@$(call vl_model,$(VL_FLAGS),dv/bf/unit/$*/tb.f,tb_$*)

$(BUILD)/tests/verilator/bf/unit/%.result: $(BUILD)/verilator/bf/unit/%/model.status
	@$(RUN_TEST) $@ $* MODEL=$< 'MISSING=$(call bf_unit_missing,$*)' \
	  'GEN=$(call bf_unit_gen,$*,$(basename $@))' \
	  'SIM=$(<D)/obj/Vtb_$* +dir=$(basename $@) $(VL_RUN)'

$(BUILD)/tests/simulator/bf/unit/%.result: $(BF_TB_DEPS) $$(wildcard dv/bf/unit/$$*/*)
	@$(RUN_TEST) $@ $* 'MISSING=$(call bf_unit_missing,$*)' \
	  'BUILD=$(call sim_build,dv/bf/unit/$*/tb.f,tb_$*)' \
	  'GEN=$(call bf_unit_gen,$*,$(basename $@))' \
	  'SIM=$(call sim_run,dv/bf/unit/$*/tb.f,tb_$*,$(SEED),$(call bf_unit_dut,$*),+dir=$(basename $@))'

$(BUILD)/tests/verilator/bf/case/%.result: $(BF_CASE_DIR)/%.json \
  $(BUILD)/verilator/bf/top/model.status $(BF_MODEL_DEPS)
	@TEST_TIMEOUT=$(BF_CASE_TIMEOUT) $(RUN_TEST) $@ $* MODEL=$(BUILD)/verilator/bf/top/model.status \
	  'GEN=$(call bf_case_gen,$*,$(basename $@))' \
	  'SIM=$(BUILD)/verilator/bf/top/obj/Vtb_bf_top +dir=$(basename $@) $(VL_RUN)' \
	  'CHECK=$(call bf_case_check,$*,$(basename $@))'

$(BUILD)/tests/simulator/bf/case/%.result: $(BF_CASE_DIR)/%.json $(BUILD)/filelists/bf_top.f \
  $(BF_TB_DEPS) $(BF_MODEL_DEPS)
	@TEST_TIMEOUT=$(BF_CASE_TIMEOUT) $(RUN_TEST) $@ $* 'BUILD=$(call sim_build,$(BUILD)/filelists/bf_top.f,tb_bf_top)' \
	  'GEN=$(call bf_case_gen,$*,$(basename $@))' \
	  'SIM=$(call sim_run,$(BUILD)/filelists/bf_top.f,tb_bf_top,$(SEED),$(BF_TOP),+dir=$(basename $@))' \
	  'CHECK=$(call bf_case_check,$*,$(basename $@))'

.PHONY: bf-test
