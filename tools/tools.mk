# Commands of the team's simulator and synthesis tool

SIM_TOOL   ?= poppy
SYNTH_TOOL ?= gatesyn

# Simulator

# $(call sim_build,FILELIST,TOP,PARAMS) compiles only, so a build error is told apart from a failing
# run. PARAMS is a list of NAME=VALUE parameters of the top.
sim_build = $(SIM_TOOL) sim --lint-only -f $(1) --top $(2) $(addprefix -G ,$(3))

# $(call sim_run,FILELIST,TOP,SEED,DUT,PLUSARGS,PARAMS) compiles and runs, with DUT started from a
# random state. Each run is one make job, so it keeps to one thread; left to itself the simulator
# starts a thread per core, which cost more CPU time on a small case and oversubscribes the cores
# under make -j. A failed assertion does not stop the simulator, so a run ends after some errors, as
# in Verilator.
sim_run = $(SIM_TOOL) sim --threads 1 --build-threads 1 -f $(1) --top $(2) --seed $(3) --cache $(BUILD)/simulator/cache --stop-after-errors 20 \
  $(if $(4),--two-state=random:$(3) --two-state-module $(4)) $(addprefix -G ,$(6)) $(5)

# Synthesis lint

# The RAM macros' own models are read as trusted text, so only the design is judged.
# $(call elab_run,FILELIST,TOP,PARAMS,MACRO_MODELS)
elab_run = $(SYNTH_TOOL) lint --top $(2) --rules chip --no-latches -D PST_SYNTHESIS \
  $(addprefix --ours ,$(4)) $(addprefix -G,$(3)) -f $(1)

# Every warning or error outside the macro models is a finding
# $(call elab_findings,LOG)
elab_findings = grep -E '^(Warning|ERROR|Error)' $(1) | grep -v -F '$(PLATFORM_DIR)/' || true

# Synthesis

# $(call synth_run,OUTDIR,FILELIST,TOP,SDC,LIBS,KEEP_MODULES,DONT_USE,RESET[,PARAMS,BOXES,AIM])
# PARAMS are NAME=VALUE sizes of the top. BOXES are MODULE=SUMMARY pairs of modules built in a run of
# their own, whose timing models are among LIBS. AIM is the share of the period to build for.
synth_run = $(SYNTH_TOOL) tools/synth.tcl $(1) $(2) $(3) $(4) "$(5)" "$(6)" $(SYNTH_THREADS) "$(7)" $(8) \
  "$(9)" "$(10)" "$(11)"

tool-versions:
	@$(SIM_TOOL) --version
	@$(SYNTH_TOOL) --version | head -n 1

.PHONY: tool-versions
