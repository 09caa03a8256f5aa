# The simulator's calls for the beamformer's gate-level runs

# Netlist from X with the cell models and no timing. The testbench's size parameters go to the
# wrapper that stands in for the netlist's top.
# $(call bf_gate_sim_run,NETLIST,FILELIST,TOP,SEED,PARAMETERS,PLUSARGS)
bf_gate_sim_run = $(GATE_SIM_TOOL) sim $(GATE_CELL_MODELS) -nospecify $(1) -f $(2) --top $(3) --seed $(4) \
  $(addprefix -G ,$(5)) --cache $(BUILD)/simulator/cache --stop-after-errors 20 $(6)

# The beamformer's RTL at the given sizes in the same testbench
# $(call bf_gate_rtl_run,FILELIST,TOP,SEED,PARAMETERS,PLUSARGS)
bf_gate_rtl_run = $(GATE_SIM_TOOL) sim -f $(BF_RTL_F) -f $(1) --top $(2) --seed $(3) \
  $(addprefix -G ,$(4)) --cache $(BUILD)/simulator/cache --stop-after-errors 20 $(5)
