# Layout, equivalence and gate-level simulation commands

PNR_THREADS ?= 4
PNR_FLOW_HOME ?= $(FLOW_HOME)
ROUTER_NAME := laypnr
ROUTER_EXE ?= $(shell command -v laypnr)
ROUTER_VERSION_CMD := laypnr --version
EQUIV_NAME := eqcheck
EQUIV_VERSION_CMD := eqcheck --version

# Synthesize one block for layout
# The stages folder guides the equivalence checker, and the registers keep
# their polarity so that they pair with the RTL's.
PNR_DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'
PNR_SYNTH_RUN = gatesyn --top $(1) -f $(2) $(addprefix --lib ,$(SYN_LIBS)) \
	$(addprefix --lef ,$(SYN_LEFS)) --sdc $(PNR_SDC) --reset rst_ni --same-polarity \
	--ignore-assertions $(addprefix --dont-use ,$(PNR_DONT_USE)) \
	--tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H --threads $(PNR_THREADS) \
	--stages $(3)/stages --stat $(3)/stat.txt -o $(3)/$(1).v \
	> $(3)/synth.log 2>&1 || (tail -n 20 $(3)/synth.log; false)

# Write the RTL reference of one block
PNR_REF_RUN = gatesyn ref --top $(1) -f $(2) $(addprefix --lib ,$(SYN_LIBS)) \
	--ignore-assertions -o $(3) --findings $(3).found > $(3).log 2>&1 || (tail -n 20 $(3).log; false)

# Place and route one block under the flow
PNR_FLOW_RUN = $(MAKE) --no-print-directory -f $(PNR_FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) WORK_HOME=$(abspath $(2)) \
	SYNTH_NETLIST_FILES=$(abspath $(3)) OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_THREADS) \
	> $(2)/flow.log 2>&1 || (tail -n 30 $(2)/flow.log; false)

# Prove a routed netlist equal to its reference
# The checker refuses inputs in its working folder and paths through links,
# so the inputs are copied one folder below it.
PNR_EQUIV_RUN = rm -rf $(1)/in && mkdir -p $(1)/in && cp $(2) $(1)/in/ref.v && \
	cp $(2).boxes $(1)/in/ref.v.boxes && cp $(3) $(1)/in/routed.v && \
	cp -r $(4) $(1)/in/stages && \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(5)'"; \
	  echo "verilog_design2_top: '$(5)'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SYN_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_EQUIV_BUDGET)"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'equiv.log'"; } > $(1)/job.yaml && \
	(cd $(1) && eqcheck --config job.yaml > run.log 2>&1); \
	status=$$?; tail -n 5 $(1)/run.log; echo "equivalence: $(5) exit $$status"; exit $$status
PNR_EQUIV_BUDGET ?= 3600
comma := ,

# Gate-level simulation with the PDK's cell models
GATE_CELLS_DIR := $(PNR_FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(wildcard $(GATE_CELLS_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELLS_DIR)/empty.v
GATE_SIM_RUN = poppy sim --top $(1) --cache $(2) --seed $(3) -nospecify $(addprefix -v ,$(GATE_CELLS))

TOOLS_REQUIRED += laypnr eqcheck
