# Beamformer layout, equivalence and gate-level checks, included by the Makefile

include tools/bf_gate.mk

# Designs
# The smallest pst_bf_top still holds far more than 40,000 cells, because a lane alone is some
# 24,000, so the units are laid out one by one at the full size, and each RAM of the channel buffer
# and of the band accumulator is a macro there. The reduced top is synthesized only, for the
# gate-level case and its equivalence proof.
BF_PNR_DESIGNS ?= bf_lane bf_csr bf_seq bf_rdma bf_chbuf bf_seed bf_sum bf_wdma
BF_GATE_SIZES := ELEMENTS=4 BAND_SAMPLES=16 WINDOW_WORDS=8 MAX_LINES=8 MAX_SAMPLES=64

bf_top_bf_lane := pst_bf_lane
bf_top_bf_csr := pst_bf_csr
bf_top_bf_seq := pst_bf_seq
bf_top_bf_rdma := pst_bf_rdma
bf_top_bf_chbuf := pst_bf_chbuf
bf_top_bf_seed := pst_bf_seed
bf_top_bf_sum := pst_bf_sum
bf_top_bf_wdma := pst_bf_wdma
bf_top_bf_top := $(BF_TOP)
bf_params_bf_top := $(BF_GATE_SIZES)
bf_keep_bf_top := $(BF_UNIT_MODULES)

# Every layout and equivalence run is started under this command, which can hold a lock shared with
# other heavy jobs (BF_HEAVY_RUN="flock FILE")
BF_HEAVY_RUN ?=

BF_PNR_CONFIG := syn/bf_config.mk
BF_PNR_SDC := syn/bf_pnr.sdc
BF_PNR_DEPS := $(BF_PNR_CONFIG) $(BF_PNR_SDC) syn/bf_pre_cts.tcl syn/reset_timing.tcl syn/final_figures.tcl tools/pnr.mk
BF_MACRO_LIBS := $(foreach m,$(BF_MACROS),$(LIB_DIR)/$(m).lib)

BF_PNR_SYNTH_NETLISTS := $(foreach d,$(BF_PNR_DESIGNS) bf_top,$(BUILD)/pnr/$(d)/synth.v)
BF_PNR_ROUTED_NETLISTS := $(foreach d,$(BF_PNR_DESIGNS),$(BUILD)/pnr/$(d)/route.v)
BF_PNR_FIGURES := $(foreach d,$(BF_PNR_DESIGNS),$(BUILD)/pnr/$(d)/figures.txt)

pnr: bf-pnr

bf-pnr: $(addprefix pnr-,$(BF_PNR_DESIGNS)) bf-pnr-equivalence bf-pnr-gate

bf-pnr-synth: $(BF_PNR_SYNTH_NETLISTS)

$(addprefix pnr-,$(BF_PNR_DESIGNS)): pnr-%: $(BUILD)/pnr/%/figures.txt
	@cat $<

# Synthesis for layout
$(BF_PNR_SYNTH_NETLISTS): $(BUILD)/pnr/%/synth.v: $(RTL_DEPS) $(BF_PNR_SDC) tools/pnr_synth.tcl tools/pnr.mk
	@mkdir -p $(@D)
	@rm -rf $(@D)/stages
	@echo "synthesis for layout of $*: $(@D)/synth.log"
	@if $(call pnr_synth_run,$(@D),$(BF_RTL_F),$(bf_top_$*),$(BF_PNR_SDC),$(BF_SYNTH_LIBS),$(bf_keep_$*),$(SYNTH_DONT_USE),rst_n,$(bf_params_$*)) \
	  > $(@D)/synth.log 2>&1; then :; else tail -n 20 $(@D)/synth.log; rm -f $@; exit 1; fi
	@findings=$$($(call pnr_synth_findings,$(@D)/synth.log)); \
	if [ -n "$$findings" ]; then echo "$$findings"; rm -f $@; echo "synthesis for layout of $*: findings above"; exit 1; fi

# Layout, in two calls of the flow as for the tracker. The first only copies the netlist, so it
# runs without the heavy-run command.
bf_flow_vars = PNR_DESIGN=$(1) PNR_TOP=$(bf_top_$(1)) PNR_NETLIST=$(abspath $(BUILD)/pnr/$(1)/synth.v)

$(BF_PNR_ROUTED_NETLISTS): $(BUILD)/pnr/%/route.v: $(BUILD)/pnr/%/synth.v $(BF_PNR_DEPS)
	@rm -rf $(@D)/flow
	@echo "layout of $*: $(@D)/flow.log"
	@if $(call pnr_flow_run,$(BF_PNR_CONFIG),$(@D)/flow,synth,$(call bf_flow_vars,$*)) > $(@D)/flow.log 2>&1 && \
	  $(BF_HEAVY_RUN) $(call pnr_flow_run,$(BF_PNR_CONFIG),$(@D)/flow,finish,$(call bf_flow_vars,$*) \
	    -o $(call pnr_flow_results,$*)/1_2_yosys.v -o $(call pnr_flow_results,$*)/1_2_yosys.sdc) \
	    >> $(@D)/flow.log 2>&1; then :; else tail -n 30 $(@D)/flow.log; exit 1; fi
	@cp $(call pnr_flow_results,$*)/6_final.v $@

$(BF_PNR_FIGURES): $(BUILD)/pnr/%/figures.txt: $(BUILD)/pnr/%/route.v scripts/pnr_figures.py
	@python3 scripts/pnr_figures.py --design $* --flow $(@D)/flow > $@.tmp || { cat $@.tmp; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

# Equivalence
# Each routed unit, and the reduced top from synthesis, against the RTL at the same sizes. The
# reference reads the inverted reset synchronizer, as the tracker's does, and the proof of that
# copy is shared with the tracker. The time is taken inside the heavy-run command, so a wait for
# its lock is not counted.
BF_EQ_DIR := $(BUILD)/bf-equivalence
BF_EQ_NETLISTS ?= bf_top/synth $(foreach d,$(BF_PNR_DESIGNS),$(d)/route)
BF_EQ_RESULTS := $(foreach n,$(BF_EQ_NETLISTS),$(BF_EQ_DIR)/$(subst /,-,$(n)).result)
BF_EQ_REF_F := $(BF_EQ_DIR)/ref.f
BF_EQ_REFS := $(foreach d,$(sort $(foreach n,$(BF_EQ_NETLISTS),$(call eq_design,$(subst /,-,$(n))))), \
  $(BF_EQ_DIR)/$(d)/ref.v)

bf-pnr-equivalence: $(BUILD)/equivalence/reset_sync.result $(BF_EQ_RESULTS)
	@passed=0; failed=0; \
	for r in $^; do \
	  name=$$(basename $${r%.result}); \
	  echo "$$(cat $$r) $$name ($$(cat $${r%.result}/seconds) s)"; \
	  if [ "$$(cat $$r)" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "bf-pnr-equivalence: $$passed proved, $$failed failed"; [ $$failed -eq 0 ]

$(BF_EQ_REF_F): $(BF_RTL_F) $(EQ_SYNC)
	@mkdir -p $(@D)
	@sed -e 's|^rtl/pst_reset_sync\.sv$$|$(EQ_SYNC)|' $< > $@.tmp
	@grep -qx '$(EQ_SYNC)' $@.tmp || { rm -f $@.tmp; echo "$<: no rtl/pst_reset_sync.sv to replace"; exit 1; }
	@mv $@.tmp $@

$(BF_EQ_REFS): $(BF_EQ_DIR)/%/ref.v: $(RTL_DEPS) $(BF_EQ_REF_F) tools/gate.mk
	@mkdir -p $(@D)
	@if ! $(call eq_ref_run,$@,$(BF_EQ_REF_F),$(bf_top_$*),$(bf_params_$*),$(BF_MACRO_LIBS),$(BF_MACROS),$(bf_keep_$*)) \
	  > $(@D)/ref.log 2>&1; then cat $(@D)/ref.log; rm -f $@; exit 1; fi
	@findings=$$($(call eq_ref_findings,$@.findings)); \
	if [ -n "$$findings" ]; then echo "$$findings"; rm -f $@; echo "reference of $*: findings above"; exit 1; fi

$(BF_EQ_RESULTS): $(BF_EQ_DIR)/%.result: $$(BF_EQ_DIR)/$$(call eq_design,$$*)/ref.v \
  $(BUILD)/pnr/$$(call eq_design,$$*)/$$(call eq_kind,$$*).v tools/gate.mk
	@rm -rf $(basename $@) $@
	@mkdir -p $(basename $@)/in
	@ln $< $(basename $@)/in/ref.v
	@ln $<.boxes $(basename $@)/in/ref.v.boxes
	@ln $(word 2,$^) $(basename $@)/in/net.v
	@cp -rl $(BUILD)/pnr/$(call eq_design,$*)/stages $(basename $@)/in/stages
	@$(call eq_job,$(basename $@),$(bf_top_$(call eq_design,$*)),$(BF_SYNTH_LIBS),clk)
	@echo "equivalence of $*: $(basename $@)/run.log"
	@if $(BF_HEAVY_RUN) bash -c 'start=$$(date +%s); $(call eq_run,$(basename $@)); code=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(abspath $(basename $@))/seconds; exit $$code' \
	  > $(basename $@)/run.log 2>&1; then code=0; else code=$$?; fi; \
	$(call eq_verdict,$$code) > $@; echo "$$(cat $@) $*"

# Gate level
# One case of the reduced top, first on the RTL at the same sizes and then on its netlist from
# synthesis, in the beamformer's own testbench, and the reset check from X on the netlist. The
# netlist's top is renamed, and dv/gate/bf_netlist_top.sv takes its place as pst_bf_top with the
# testbench's size parameters.
BF_GATE_DIR := $(BUILD)/gate/bf
BF_GATE_CASE ?= dv/gate/bf_reduced_small.json
BF_GATE_NETLIST := $(BF_GATE_DIR)/netlist.v
BF_GATE_DEPS := $(wildcard dv/gate/bf_*) $(BF_TB_DEPS) $(BF_MODEL_DEPS) tools/gate.mk tools/bf_gate.mk
bf_gate_gen = python3 dv/model/bf_gen.py $(BF_GATE_CASE) --out $(1) --sizes "$(BF_GATE_SIZES)"
bf_gate_check = python3 dv/model/bf_check.py $(BF_GATE_CASE) --out $(1) --sizes "$(BF_GATE_SIZES)"
BF_GATE_RESULTS := $(BF_GATE_DIR)/rtl-case.result $(BF_GATE_DIR)/synth-case.result \
  $(BF_GATE_DIR)/synth-reset.result

bf-pnr-gate: $(BF_GATE_RESULTS)
	@$(RUN_TEST) --summary /dev/null $^

$(BF_GATE_NETLIST): $(BUILD)/pnr/bf_top/synth.v
	@mkdir -p $(@D)
	@sed -e 's/^module $(BF_TOP)(/module $(BF_TOP)_netlist(/' $< > $@.tmp
	@grep -q '^module $(BF_TOP)_netlist(' $@.tmp || { rm -f $@.tmp; echo "$<: no module $(BF_TOP)"; exit 1; }
	@mv $@.tmp $@

$(BF_GATE_DIR)/rtl-case.result: $(BF_GATE_DEPS) $(RTL_DEPS)
	@$(RUN_TEST) $@ bf_gate 'GEN=$(call bf_gate_gen,$(basename $@))' \
	  'SIM=$(call bf_gate_rtl_run,dv/gate/bf_rtl.f,tb_bf_top,$(SEED),$(BF_GATE_SIZES),+dir=$(basename $@) +case=bf_gate)' \
	  'CHECK=$(call bf_gate_check,$(basename $@))'

$(BF_GATE_DIR)/synth-case.result: $(BF_GATE_NETLIST) $(BF_GATE_DEPS)
	@$(RUN_TEST) $@ bf_gate 'GEN=$(call bf_gate_gen,$(basename $@))' \
	  'SIM=$(call bf_gate_sim_run,$<,dv/gate/bf_tb.f,tb_bf_top,$(SEED),$(BF_GATE_SIZES),+dir=$(basename $@) +case=bf_gate)' \
	  'CHECK=$(call bf_gate_check,$(basename $@))'

# Four states and no random start, so every flop that reset does not set stays X
$(BF_GATE_DIR)/synth-reset.result: $(BF_GATE_NETLIST) $(BF_GATE_DEPS)
	@$(RUN_TEST) $@ bf_reset 'SIM=$(call bf_gate_sim_run,$<,dv/gate/bf_reset.f,tb_bf_reset,$(SEED),,)'

.PHONY: bf-pnr bf-pnr-synth $(addprefix pnr-,$(BF_PNR_DESIGNS)) bf-pnr-equivalence bf-pnr-gate
