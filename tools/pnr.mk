# Commands of the team's synthesis tool and router for layout

PNR_SYNTH_TOOL ?= gatesyn
PNR_ROUTER ?= /usr/local/bin/laypnr

# $(call pnr_synth_run,OUTDIR,FILELIST,TOP,SDC,LIBS,KEEP_MODULES,DONT_USE,RESET,PARAMETERS)
# writes OUTDIR/synth.v, the stages for the equivalence checker in OUTDIR/stages and the reports
pnr_synth_run = $(PNR_SYNTH_TOOL) tools/pnr_synth.tcl $(1) $(2) $(3) $(4) "$(5)" "$(6)" $(SYNTH_THREADS) \
  "$(7)" $(8) "$(9)"

# A constraint that synthesis could not apply is only a warning there, so it fails the run here
# $(call pnr_synth_findings,LOG)
pnr_synth_findings = grep -E '^(Warning|ERROR|Error).*\[SDC-' $(1) || true

# The OpenROAD flow with the router in place of openroad
# The flow's make runs serially with -j1. Its floorplan constraint file is written by the floorplan
# step but has no rule of its own, so a make that inherits our job server looks for it too early
# and stops.
# $(call pnr_flow_run,CONFIG,WORK,TARGET,MAKE_OPTIONS)
pnr_flow_run = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) $(4) $(3)

pnr-tool-versions:
	@$(PNR_SYNTH_TOOL) --version | head -n 1
	@$(PNR_ROUTER) -version

.PHONY: pnr-tool-versions
