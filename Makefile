# Sphene-VPU build and test

include tools/tools.mk
include tools/synth.mk
include syn/asap7.mk

BUILD ?= build
BUILDS ?= large small
JOBS ?= $(shell nproc)
SEEDS ?= 1
TESTS ?= $(wildcard dv/tests/list*.txt)
KNOWN ?= dv/tests/known_issues.txt
PYTHON ?= python3

RTL_large := rtl/sph_vpu_large.f
RTL_small := rtl/sph_vpu_small.f
CHECK_F := rtl/sph_check.f
MODELS_F := rtl/sph_models.f
TB_F := dv/tb.f
TB_C := dv/model/sph_ref_fp.c

VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall lint/verilator.vlt --top-module sph_vpu
VERILATOR_TB := $(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal \
	-Wno-lint -Wno-style --top-module sph_tb -MAKEFLAGS OPT_FAST=-O1 -x-assign unique -x-initial unique

.PHONY: all ci lint lint-format test test-header test-model test-fpu test-store test-lane-group test-isc test-lsq-load test-verilator test-sim elab coverage clean coalescing formal \
	$(addprefix test-verilator-,$(BUILDS)) $(addprefix test-sim-,$(BUILDS)) $(addprefix lint-,$(BUILDS)) \
	$(addprefix elab-,$(BUILDS)) $(addprefix coalescing-,$(BUILDS))

all: ci

# CI runs its checks in lanes side by side, each with a few jobs, because every testbench build
# ends in a long single-threaded compile. Coverage is reported once every lane has left its data.
# CI runs each top-level test once per build: the large build in the simulator and the small
# build in Verilator with coverage. make test also runs the large build in Verilator and the small
# build in the simulator.
CI_JOBS ?= 2
CI_JOBS_sim-large ?= 4
CI_JOBS_verilator-small ?= 3
CI_JOBS_proofs ?= 3
CI_LANES := lint units sim-large verilator-small proofs
CI_lint := lint elab test-header test-model
CI_units := test-fpu test-store test-lane-group test-isc test-lsq-load
CI_sim-large := test-sim-large
CI_verilator-small := test-verilator-small
CI_proofs := formal mutants

ci:
	@rm -rf $(BUILD)/results $(BUILD)/ci $(COV_DAT_DIR)
	@mkdir -p $(BUILD)/results $(BUILD)/ci
	@echo "ci: lanes $(CI_LANES) side by side"
	@$(foreach lane,$(CI_LANES),( $(MAKE) -k --no-print-directory JOBS=$(or $(CI_JOBS_$(lane)),$(CI_JOBS)) $(CI_$(lane)); \
	  echo $$? > $(BUILD)/ci/$(lane).status ) 2>&1 | sed -u 's/^/$(lane): /' & ) \
	wait; status=0; \
	for lane in $(CI_LANES); do \
	  result=$$(cat $(BUILD)/ci/$$lane.status 2>/dev/null); \
	  echo "ci: lane $$lane exit $${result:-missing}"; [ "$$result" = 0 ] || status=1; \
	done; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	$(PYTHON) dv/summary.py $(BUILD)/results; exit $$status

# Lint both builds and check the formatting
SV_FILES := $(wildcard rtl/*.sv rtl/check/*.sv rtl/models/*.sv dv/tb/*.sv dv/tests/*.sv dv/model/*.sv \
	dv/unit/*/*.sv formal/*.sv)
VERIBLE_FORMAT ?= verible-verilog-format

lint: $(addprefix lint-,$(BUILDS)) lint-format

lint-format:
	@echo "lint: formatting of $(words $(SV_FILES)) files"
	@fail=0; for f in $(SV_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$f > /dev/null 2>&1 || { echo "not formatted: $$f"; fail=1; }; \
	done; exit $$fail

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* build"
	$(VERILATOR_LINT) -f $(RTL_$*) -f $(MODELS_F)
	$(SLANG) --top sph_vpu -f $(RTL_$*) -f $(MODELS_F) -f $(CHECK_F) -q

# Elaborate both builds under the chip rules
# A read that can pass the end of a vector fails too, because it leaves the netlist's value free
# and the equivalence proofs without an answer.
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: $* build"
	@mkdir -p $(BUILD)/elab
	@$(ELAB_CMD) $(ELAB_MODELS_FLAG) $(shell cat $(MODELS_F)) -f $(RTL_$*) > $(BUILD)/elab/$*.log 2>&1; \
	  status=$$?; cat $(BUILD)/elab/$*.log; [ $$status = 0 ] || exit $$status; \
	  if grep -q '$(ELAB_PAST_END)' $(BUILD)/elab/$*.log; then \
	    echo "elab: FAIL, $* build has reads that can pass the end of a vector"; exit 1; fi

# The Verilator runs of one build record line, branch and cover-point coverage as they test
COVER_BUILD ?= small
COV_DIR := $(BUILD)/coverage
COV_DAT_DIR := $(abspath $(COV_DIR))/dat
COV_FLAGS := --coverage-line --coverage-user dv/coverage.vlt
cov_build = $(if $(filter $(1),$(COVER_BUILD)),$(COV_FLAGS))
cov_run = $(if $(filter $(1),$(COVER_BUILD)),+verilator+coverage+file+$(COV_DAT_DIR)/$(2).dat)

# Self-checking tests in Verilator and in the simulator, both builds
test: test-header test-model test-fpu test-store test-lane-group test-isc test-lsq-load test-verilator test-sim

# Reference model's FP reductions against SoftFloat, both builds
MODEL_TB_SOURCES := rtl/sph_pkg.sv dv/model/sph_ref_pkg.sv dv/model/sph_ref_fred_tb.sv $(TB_C)
MODEL_SEED ?= 1
VERILATOR_MODEL := $(VERILATOR) --binary -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--top-module sph_ref_fred_tb -CFLAGS -O1

test-model: $(addprefix test-model-,$(BUILDS))
	@mkdir -p $(BUILD)/results && echo "$(words $(BUILDS)) 0" > $(BUILD)/results/model.txt

$(addprefix test-model-,$(BUILDS)): test-model-%:
	@mkdir -p $(BUILD)/model_tb_$*
	@echo "test: reference model's FP reductions, $* build"
	$(VERILATOR_MODEL) $(DEFINE_$*) -Mdir $(BUILD)/model_tb_$*/verilator -o sim $(MODEL_TB_SOURCES) \
	  > $(BUILD)/model_tb_$*/verilator_build.log 2>&1 \
	  || { tail -40 $(BUILD)/model_tb_$*/verilator_build.log; exit 1; }
	$(BUILD)/model_tb_$*/verilator/sim +seed=$(MODEL_SEED) +out=$(BUILD)/model_tb_$*/fred_cases.txt
	$(PYTHON) dv/model/check_fred.py $(BUILD)/model_tb_$*/fred_cases.txt

# FP units against SoftFloat vectors
FPU_TB_F := dv/unit/fpu/sph_fpu_tb.f
FPU_VECTORS := dv/tests/cases/fpu/fma.vec dv/tests/cases/fpu/fmisc.vec
FPU_SEED ?= 1
VERILATOR_FPU := $(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint \
	-Wno-style --top-module sph_fpu_tb -MAKEFLAGS OPT_FAST=-O1 -x-assign unique -x-initial unique

$(FPU_VECTORS):
	$(PYTHON) dv/unit/fpu/gen_vectors.py --out dv/tests/cases/fpu

test-fpu: $(FPU_VECTORS)
	@mkdir -p $(BUILD)/fpu_tb
	@echo "test: FP units, verilator"
	$(VERILATOR_FPU) $(COV_FLAGS) -Mdir $(BUILD)/fpu_tb/verilator -o sim -f $(FPU_TB_F) \
	  > $(BUILD)/fpu_tb/verilator_build.log 2>&1 || { tail -40 $(BUILD)/fpu_tb/verilator_build.log; exit 1; }
	@mkdir -p $(COV_DAT_DIR)
	$(BUILD)/fpu_tb/verilator/sim +seed=$(FPU_SEED) +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED) \
	  +verilator+coverage+file+$(COV_DAT_DIR)/fpu.dat
	@echo "test: FP units, simulator"
	$(call SIM_UNIT_RUN,sph_fpu_tb,$(FPU_SEED),$(BUILD)/fpu_tb/cache) -f $(FPU_TB_F) +seed=$(FPU_SEED)
	@mkdir -p $(BUILD)/results && echo "2 0" > $(BUILD)/results/fpu.txt

# Store path against its own reference, both builds
STORE_TB_F := dv/unit/store/sph_store_tb.f
STORE_SEED ?= 1
DEFINE_large :=
DEFINE_small := +define+SPH_BUILD_SMALL
VERILATOR_STORE := $(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint \
	-Wno-style --top-module sph_store_tb -MAKEFLAGS OPT_FAST=-O1 -x-assign unique -x-initial unique

test-store: $(addprefix test-store-,$(BUILDS))
	@mkdir -p $(BUILD)/results && echo "$(words $(BUILDS) $(BUILDS)) 0" > $(BUILD)/results/store.txt

$(addprefix test-store-,$(BUILDS)): test-store-%:
	@mkdir -p $(BUILD)/store_tb_$*
	@echo "test: store path, $* build, verilator"
	$(VERILATOR_STORE) $(DEFINE_$*) $(call cov_build,$*) -Mdir $(BUILD)/store_tb_$*/verilator -o sim \
	  -f $(STORE_TB_F) > $(BUILD)/store_tb_$*/verilator_build.log 2>&1 \
	  || { tail -40 $(BUILD)/store_tb_$*/verilator_build.log; exit 1; }
	@mkdir -p $(COV_DAT_DIR)
	$(BUILD)/store_tb_$*/verilator/sim +seed=$(STORE_SEED) +verilator+rand+reset+2 +verilator+seed+$(STORE_SEED) \
	  $(call cov_run,$*,store)
	@echo "test: store path, $* build, simulator"
	$(call SIM_UNIT_RUN,sph_store_tb,$(STORE_SEED),$(BUILD)/store_tb_$*/cache) $(DEFINE_$*) -f $(STORE_TB_F) \
	  +seed=$(STORE_SEED)

# Lane group against its own row model and SoftFloat vectors, both builds
LG_TB_F := dv/unit/lane_group/sph_lane_group_tb.f
LG_TESTS := dv/unit/lane_group/tests.txt
LG_VECTORS := $(BUILD)/lane_group_tb/vectors

# Compile the testbench without optimization. Its C++ takes minutes at -O1 and each test runs in
# seconds either way.
VERILATOR_LG := $(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint \
	-Wno-style --top-module sph_lane_group_tb -CFLAGS -O0 -x-assign unique -x-initial unique

$(LG_VECTORS)/fma.vec: dv/unit/lane_group/gen_vectors.py dv/unit/fpu/gen_vectors.py
	$(PYTHON) dv/unit/lane_group/gen_vectors.py --out $(LG_VECTORS)

test-lane-group: $(addprefix test-lane-group-,$(BUILDS))

# Run both simulators even when the first one fails
$(addprefix test-lane-group-,$(BUILDS)): test-lane-group-%: $(LG_VECTORS)/fma.vec
	@mkdir -p $(BUILD)/lane_group_tb_$*/obj $(COV_DAT_DIR)
	@status=0; \
	$(PYTHON) dv/run_tests.py --label lane-group-verilator-$* --variant $* --list $(LG_TESTS) --known $(KNOWN) \
	  --seeds $(SEEDS) --jobs $(JOBS) --log-dir $(BUILD)/lane_group_tb_$*/verilator \
	  --summary $(BUILD)/results/lane-group-verilator-$*.txt \
	  --build "$(VERILATOR_LG) $(DEFINE_$*) $(call cov_build,$*) -Mdir $(BUILD)/lane_group_tb_$*/obj -o sim \
	    -f $(LG_TB_F)" \
	  --run "$(BUILD)/lane_group_tb_$*/obj/sim +test={test} +seed={seed} +vectors=$(LG_VECTORS) \
	    +verilator+rand+reset+2 +verilator+seed+{seed} $(call cov_run,$*,lg-{test}-{seed})" || status=1; \
	$(PYTHON) dv/run_tests.py --label lane-group-sim-$* --variant $* --list $(LG_TESTS) --known $(KNOWN) \
	  --seeds $(SEEDS) --jobs $(JOBS) --log-dir $(BUILD)/lane_group_tb_$*/sim \
	  --summary $(BUILD)/results/lane-group-sim-$*.txt --build "true" \
	  --run "$(call SIM_UNIT_RANDOM_RUN,sph_lane_group_tb,{seed},$(BUILD)/lane_group_tb_$*/cache,sph_lane_group) \
	    $(DEFINE_$*) -f $(LG_TB_F) +test={test} +seed={seed} +vectors=$(LG_VECTORS)" || status=1; \
	exit $$status

# Sorter and load path against their own models, both builds, both simulators
UNIT_SEEDS ?= 1
UNIT_TOP_isc := sph_isc_tb
UNIT_TOP_lsq_load := sph_lsq_load_tb
VERILATOR_UNIT := $(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint \
	-Wno-style -MAKEFLAGS OPT_FAST=-O1 -x-assign unique -x-initial unique

test-isc: $(addprefix test-unit-isc-,$(BUILDS))

test-lsq-load: $(addprefix test-unit-lsq_load-,$(BUILDS))

test-unit-%: UNIT = $(word 1,$(subst -, ,$*))
test-unit-%: UNIT_BUILD = $(word 2,$(subst -, ,$*))
test-unit-%:
	@mkdir -p $(BUILD)/$* $(COV_DAT_DIR)
	@status=0; \
	$(PYTHON) dv/run_tests.py --label $*-verilator --variant $(UNIT_BUILD) --list dv/unit/$(UNIT)/list.txt --known $(KNOWN) \
	  --seeds $(UNIT_SEEDS) --jobs $(JOBS) --log-dir $(BUILD)/$*/verilator_logs \
	  --summary $(BUILD)/results/$*-verilator.txt \
	  --build "$(VERILATOR_UNIT) $(DEFINE_$(UNIT_BUILD)) $(call cov_build,$(UNIT_BUILD)) \
	    --top-module $(UNIT_TOP_$(UNIT)) -Mdir $(BUILD)/$*/verilator -o sim \
	    -f dv/unit/$(UNIT)/$(UNIT_TOP_$(UNIT)).f" \
	  --run "$(BUILD)/$*/verilator/sim +test={test} +seed={seed} \
	    +verilator+rand+reset+2 +verilator+seed+{seed} $(call cov_run,$(UNIT_BUILD),$(UNIT)-{test}-{seed})" \
	  || status=1; \
	$(PYTHON) dv/run_tests.py --label $*-sim --variant $(UNIT_BUILD) --list dv/unit/$(UNIT)/list.txt --known $(KNOWN) \
	  --seeds $(UNIT_SEEDS) --jobs $(JOBS) --log-dir $(BUILD)/$*/sim_logs \
	  --summary $(BUILD)/results/$*-sim.txt --build "true" \
	  --run "$(call SIM_UNIT_RUN,$(UNIT_TOP_$(UNIT)),{seed},$(BUILD)/$*/cache) \
	    $(DEFINE_$(UNIT_BUILD)) -f dv/unit/$(UNIT)/$(UNIT_TOP_$(UNIT)).f +test={test} +seed={seed}" \
	  || status=1; exit $$status

# Register header against the register table
test-header:
	$(PYTHON) dv/tests/check_regs_header.py
	@mkdir -p $(BUILD)/results && echo "1 0" > $(BUILD)/results/header.txt

test-verilator: $(addprefix test-verilator-,$(BUILDS))

test-sim: $(addprefix test-sim-,$(BUILDS))

$(addprefix test-verilator-,$(BUILDS)): test-verilator-%:
	@mkdir -p $(COV_DAT_DIR)
	$(PYTHON) dv/run_tests.py --label verilator-$* --variant $* --list $(TESTS) --known $(KNOWN) \
	  --seeds $(SEEDS) --jobs $(JOBS) --log-dir $(BUILD)/verilator_$* --summary $(BUILD)/results/verilator-$*.txt \
	  --build "$(VERILATOR_TB) $(call cov_build,$*) -Mdir $(BUILD)/verilator_$*/obj -o sim \
	    -f $(RTL_$*) -f $(CHECK_F) -f $(MODELS_F) -f $(TB_F) $(TB_C)" \
	  --run "$(BUILD)/verilator_$*/obj/sim +test={test} +seed={seed} \
	    +verilator+rand+reset+2 +verilator+seed+{seed} $(call cov_run,$*,top-{test}-{seed})"

$(addprefix test-sim-,$(BUILDS)): test-sim-%:
	$(PYTHON) dv/run_tests.py --label sim-$* --variant $* --list $(TESTS) --known $(KNOWN) \
	  --seeds $(SEEDS) --jobs $(JOBS) --log-dir $(BUILD)/sim_$* --summary $(BUILD)/results/sim-$*.txt \
	  --build "true" \
	  --run "$(call SIM_RUN,{seed},$(BUILD)/sim_$*/cache) -f $(RTL_$*) -f $(CHECK_F) \
	    -f $(MODELS_F) -f $(TB_F) $(TB_C) +test={test} +seed={seed}"

# Memory requests of gathers over generated CSR index streams against 1.05 per distinct line,
# each build in turn, and both run even when the first misses
COALESCING_DIR := $(BUILD)/coalescing

coalescing:
	@status=0; for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory coalescing-$$build || status=1; \
	done; exit $$status

$(addprefix coalescing-,$(BUILDS)): coalescing-%:
	@mkdir -p $(COALESCING_DIR)/$*
	$(PYTHON) dv/tests/gen_csr_streams.py --out $(COALESCING_DIR)/$*/streams.hex
	@echo mem_coalescing > $(COALESCING_DIR)/$*/list.txt
	@$(PYTHON) dv/run_tests.py --label coalescing-$* --variant $* --list $(COALESCING_DIR)/$*/list.txt --seeds 1 \
	  --jobs 1 --log-dir $(COALESCING_DIR)/$* --timeout 3600 \
	  --build "true" \
	  --run "$(call SIM_RUN,{seed},$(COALESCING_DIR)/$*/cache) -f $(RTL_$*) -f $(CHECK_F) \
	    -f $(MODELS_F) -f $(TB_F) $(TB_C) +test={test} +seed={seed} \
	    +csr_file=$(abspath $(COALESCING_DIR))/$*/streams.hex"; \
	status=$$?; grep -h "coalescing:" $(COALESCING_DIR)/$*/mem_coalescing.seed1.log \
	  | sed 's/coalescing:/coalescing, $* build:/'; exit $$status

# Line, branch and cover-point coverage of the RTL, merged from the instrumented runs of make test.
# Every part must have left data, so that a part that did not run fails the report.
COV_PARTS := top lg isc lsq_load store fpu

.PHONY: coverage-report

coverage:
	@rm -rf $(COV_DAT_DIR)
	@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@mkdir -p $(COV_DIR) $(BUILD)/results
	@status=0; for part in $(COV_PARTS); do \
	  count=$$(ls $(COV_DAT_DIR)/$$part*.dat 2>/dev/null | wc -l); \
	  echo "coverage: $$part, $$count data files"; [ "$$count" -gt 0 ] || status=1; \
	done; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DAT_DIR)/*.dat || status=1; \
	[ $$status = 0 ] && $(PYTHON) dv/coverage_report.py $(COV_DIR)/merged.dat --known $(KNOWN) \
	  --uncovered $(COV_DIR)/uncovered.txt --summary $(BUILD)/results/coverage.txt || status=1; \
	[ $$status = 0 ] || echo "0 1" > $(BUILD)/results/coverage.txt; exit $$status

clean:
	rm -rf $(BUILD)

# Synthesize and time the large build as a whole, outside CI
SYNTH_UNITS ?= sph_issue sph_rs_bank sph_lane_group sph_xlu sph_isc sph_lsq sph_ctu sph_cfg

.PHONY: synth synth-units model formal mutants programs

synth:
	@echo "synth: sph_vpu, large build"
	@mkdir -p $(BUILD)/syn/sph_vpu
	@$(call SYNTH_RUN,sph_vpu,$(BUILD)/syn/sph_vpu,$(RTL_large))
	$(PYTHON) syn/report_slack.py sph_vpu:$(BUILD)/syn/sph_vpu --out $(BUILD)/syn/sph_vpu/slack.txt

# Synthesize and time each unit of the large build alone
synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))
	$(PYTHON) syn/report_slack.py $(foreach unit,$(SYNTH_UNITS),$(unit):$(BUILD)/syn/$(unit)) \
	  --out $(BUILD)/syn/units_slack.txt

$(addprefix synth-unit-,$(SYNTH_UNITS)): synth-unit-%:
	@echo "synth: $*, large build"
	@mkdir -p $(BUILD)/syn/$*
	@$(call SYNTH_RUN,$*,$(BUILD)/syn/$*,$(RTL_large))

# Deliberate one-line faults, each run against its test in the simulator. The wall-clock limit
# only stops a stuck run, because each mutant builds its own model while the other CI lanes load
# every core, and a run that hits it counts as a survivor, never as a kill.
MUTANT_TIMEOUT ?= 1800
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants --summary $(BUILD)/results/mutants.txt \
	  --run "$(call SIM_RUN,1,{cache}) -f {rtl} -f {check} -f {models} -f $(TB_F) $(TB_C) \
	    +test={test} +seed=1"

# Formal proofs at small sizes, each within its own time limit
formal:
	@mkdir -p $(BUILD)/results
	JOBS=$(JOBS) RESULTS=$(abspath $(BUILD)/results) formal/run.sh

# Build the RVV programs and trace them through Spike, outside CI
programs:
	$(PYTHON) dv/programs/make_traces.py

# Model-check the memory ordering rules, outside CI
model:
	dv/murphi/run.sh

# Target measurements on the large build in the simulator, outside CI
PERF_DIR := $(BUILD)/perf
PERF_SEED ?= 1
MEASURE = $(PYTHON) dv/perf/measure.py --seed $(PERF_SEED) --log-dir $(PERF_DIR) \
	--run "$(call SIM_RUN,$(PERF_SEED),$(PERF_DIR)/cache) -f $(RTL_large) -f $(CHECK_F) \
	  -f $(MODELS_F) -f $(TB_F) $(TB_C)"

.PHONY: throughput fairness isolation

throughput:
	@status=0; $(MEASURE) --test perf_throughput || status=1; \
	  $(MEASURE) --report-only --test perf_throughput reset_caps; \
	  $(MEASURE) --report-only --test perf_throughput idle_contexts; \
	  $(MEASURE) --report-only --test perf_throughput shared_holders; \
	  exit $$status

# Check the load and FMA loop, the throughput loop, the gather kernel and the two mixed cases
fairness:
	@status=0; $(MEASURE) --test perf_fairness || status=1; \
	  $(MEASURE) --test perf_fairness kernel=loop || status=1; \
	  $(MEASURE) --test perf_fairness kernel=gather || status=1; \
	  $(MEASURE) --test perf_mixed_sew || status=1; \
	  $(MEASURE) --test perf_mixed_gather || status=1; \
	  exit $$status

isolation:
	@status=0; $(MEASURE) --test perf_isolation || status=1; \
	  $(MEASURE) --report-only --test perf_isolation aggressor=strided; \
	  exit $$status

# Layout of the small build unit by unit, equivalence of each routed netlist, and gate-level
# tests of the small build's netlist, all outside CI
include tools/pnr.mk

PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/constraint.sdc
PNR_DIR := $(BUILD)/pnr
PNR_UNITS ?= sph_cfg sph_ctu sph_issue sph_isc sph_rs_bank sph_xlu sph_lsq sph_lane_group
GATE_DIR := $(BUILD)/gate
GATE_NETLIST := $(BUILD)/syn/small/sph_vpu/sph_vpu.v
GATE_TEST ?= main_e64_m1
SV_FILES += $(wildcard dv/gate/*.sv)

.PHONY: synth-small pnr gate gate-test gate-reset $(addprefix pnr-,$(PNR_UNITS)) \
	$(addprefix pnr-equiv-,$(PNR_UNITS))

# Synthesize the whole small build, for its cell count and the gate-level tests
synth-small:
	@echo "synth: sph_vpu, small build"
	@mkdir -p $(BUILD)/syn/small/sph_vpu
	@$(call SYNTH_RUN,sph_vpu,$(BUILD)/syn/small/sph_vpu,$(RTL_small))
	@grep -E "^(cells|registers|area|worst slack)" $(BUILD)/syn/small/sph_vpu/results.rpt

$(GATE_NETLIST):
	$(MAKE) --no-print-directory synth-small

# Lay out every unit and run the gate-level tests, going on past a failing step
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory gate || { echo "gate: FAIL"; status=1; }; \
	$(PYTHON) syn/pnr/check_layout.py --summary $(foreach unit,$(PNR_UNITS),$(unit):$(PNR_DIR)/$(unit)) \
	  || status=1; exit $$status

# Synthesize, place and route, check and prove one unit
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/syn $(PNR_DIR)/$*/flow $(PNR_DIR)/$*/equiv
	@echo "pnr: $*, synthesis"
	@$(call PNR_SYNTH_RUN,$*,$(RTL_small),$(PNR_DIR)/$*/syn)
	@grep -E "cells$$" $(PNR_DIR)/$*/syn/stat.txt | head -n 1
	@echo "pnr: $*, reference for equivalence"
	@$(call PNR_REF_RUN,$*,$(RTL_small),$(abspath $(PNR_DIR)/$*/equiv/ref.v))
	@echo "pnr: $*, place and route"
	@status=0; $(call PNR_FLOW_RUN,$*,$(PNR_DIR)/$*/flow,$(PNR_DIR)/$*/syn/$*.v) || status=1; \
	echo "pnr: $*, reports"; \
	$(PYTHON) syn/pnr/check_layout.py $*:$(PNR_DIR)/$* || status=1; \
	$(MAKE) --no-print-directory pnr-equiv-$* || status=1; \
	exit $$status

# Prove one routed unit equal to its RTL
# The reference is written from the RTL in the same step as the synthesis, so
# that both come from the same sources.
$(addprefix pnr-equiv-,$(PNR_UNITS)): pnr-equiv-%:
	@echo "pnr: $*, equivalence"
	@$(call PNR_EQUIV_RUN,$(abspath $(PNR_DIR)/$*/equiv),$(abspath $(PNR_DIR)/$*/equiv/ref.v),$(abspath \
	  $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v),$(abspath $(PNR_DIR)/$*/syn/stages),$*)

# Gate-level tests of the small build's netlist in the simulator
gate: gate-test gate-reset

gate-test: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@echo "gate: $(GATE_TEST) on the small build's netlist"
	$(call GATE_SIM_RUN,sph_gate_tb,$(GATE_DIR)/cache,1) -f dv/gate/sph_gate.f -f $(MODELS_F) \
	  $(GATE_NETLIST) $(TB_C) +test=$(GATE_TEST) +seed=1 > $(GATE_DIR)/test.log 2>&1; \
	  status=$$?; grep -v "^Warning" $(GATE_DIR)/test.log | tail -n 40; \
	  test $$status -eq 0 && grep -q "TEST PASSED" $(GATE_DIR)/test.log

gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@echo "gate: reset from an unknown state on the small build's netlist"
	$(call GATE_SIM_RUN,sph_gate_reset_tb,$(GATE_DIR)/cache_reset,1) -f dv/gate/sph_gate.f -f $(MODELS_F) \
	  $(GATE_NETLIST) $(TB_C) > $(GATE_DIR)/reset.log 2>&1; \
	  status=$$?; grep -v "^Warning" $(GATE_DIR)/reset.log; \
	  test $$status -eq 0 && grep -q "TEST PASSED" $(GATE_DIR)/reset.log
