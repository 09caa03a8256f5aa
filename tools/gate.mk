# Commands of the team's equivalence checker, reference writer and simulator for netlists

EQ_TOOL ?= eqcheck
EQ_REF_TOOL ?= gatesyn
GATE_SIM_TOOL ?= poppy
EQ_BUDGET_S ?= 2400
EQ_THREADS ?= 3
EQ_RSS_GB ?= 12
eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_comma := ,

# ASAP7 cell models where the platform keeps them, with the empty models of its physical cells
GATE_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

# Reference of the RTL at the given parameters, the RAM macros left as boxes compared at their pins.
# A kept hierarchy in the netlist asks for --hierarchical, so that unread boxes go in both.
# $(call eq_ref_run,OUT,FILELIST,TOP,PARAMETERS,MACRO_LIBS,MACROS,HIERARCHICAL)
eq_ref_run = $(EQ_REF_TOOL) ref --top $(3) $(addprefix --lib ,$(5)) $(addprefix --blackbox ,$(6)) \
  $(if $(7),--hierarchical) --findings $(1).findings -D PST_SYNTHESIS $(addprefix -G,$(4)) \
  -o $(1) -f $(2)

# Findings that would let an x, a latch or an undriven net through unseen. A constant x of a unique
# case (x Const) is an unreachable default, and golden_x free makes the netlist match any value.
# full_case passes where the line is a unique or priority case for the same reason: the values that
# no item names are free in the reference, and the netlist must match each of them. A full_case
# pragma still fails, and so does a missing findings file.
# $(call eq_ref_findings,FINDINGS)
eq_ref_findings = { [ -f $(1) ] || echo "missing $(1)"; grep -E '^(z|undriven|init|latch|full_case|parallel_case|case_equality|stop) ' $(1) || true; } | \
  while read -r kind place; do \
    file=$$(echo "$$place" | cut -d: -f1); line=$$(echo "$$place" | cut -d: -f2); \
    if [ "$$kind" = full_case ] && [ -f "$$file" ] && \
      sed -n "$${line}p" "$$file" | grep -qE '(^|[^[:alnum:]_])(unique|priority)[[:space:]]+case[[:space:]]*\(' && \
      ! sed -n "$${line}p" "$$file" | grep -qE 'full_case'; then continue; fi; \
    echo "$$kind $$place"; \
  done

# Job file, run in DIR with the inputs in DIR/in. Every clear comes from the reset synchronizer, so
# the controls are declared plain, which lets the checker take the synchronizer's flop as the source
# of the clears rather than ask for its own partner in the reference.
# $(call eq_job,DIR,TOP,LIBS,CLOCK)
eq_job = { \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: [$(subst $(eq_space),$(eq_comma)$(eq_space),$(strip $(patsubst %,'%',$(3))))]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['$(4)']"; \
  echo "controls: plain"; \
  echo "hints: ['in/stages']"; \
  echo "threads: $(EQ_THREADS)"; \
  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
  echo "budget_rss_gb: $(EQ_RSS_GB)"; \
  echo "report_json: report.json"; \
  echo "log_file: eq.log"; \
  } > $(1)/job.yaml

# Job for the reset synchronizer of the reference against the RTL one, lowered to Yosys's gates.
# Registers pair by name, and each may hold the complement of its partner.
# $(call eq_sync_job,DIR,TOP,CLOCK)
eq_sync_job = { \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: []"; \
  echo "mode: strict"; \
  echo "polarity: either"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "fine_cells: both"; \
  echo "clock: ['$(3)']"; \
  echo "controls: plain"; \
  echo "threads: 1"; \
  echo "budget_wall_s: 60"; \
  echo "report_json: report.json"; \
  echo "log_file: eq.log"; \
  } > $(1)/job.yaml

# Exit 0 is a proof. 1 is a difference, 2 no answer within the budget, 3 to 5 a refused input or a
# failed run, and every one of them fails.
# $(call eq_run,DIR)
eq_run = cd $(1) && $(EQ_TOOL) --config job.yaml

# $(call eq_verdict,CODE)
eq_verdict = case $(1) in 0) echo PASS ;; 1) echo "FAIL not equivalent" ;; 2) echo "FAIL no answer" ;; \
  3) echo "FAIL netlist refused" ;; 4) echo "FAIL job, library or reference refused" ;; \
  *) echo "FAIL exit $(1)" ;; esac

# Netlist in the simulator from X, with the cell models and no timing
# $(call gate_sim_run,NETLIST,FILELIST,TOP,SEED,PLUSARGS)
gate_sim_run = $(GATE_SIM_TOOL) sim $(GATE_CELL_MODELS) -nospecify $(1) -f $(2) --top $(3) --seed $(4) \
  --cache $(BUILD)/simulator/cache --stop-after-errors 20 $(5)

# RTL at the given parameters in the same testbench, for the run that checks the case itself
# $(call gate_rtl_run,FILELIST,TOP,SEED,PARAMETERS,PLUSARGS)
gate_rtl_run = $(GATE_SIM_TOOL) sim -f $(RTL_F) -f $(1) --top $(2) --seed $(3) -D PST_GATE_RTL \
  $(addprefix -G ,$(4)) --cache $(BUILD)/simulator/cache --stop-after-errors 20 $(5)

gate-tool-versions:
	@$(EQ_TOOL) --version
	@$(GATE_SIM_TOOL) --version

.PHONY: gate-tool-versions
