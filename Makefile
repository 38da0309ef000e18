# Rochlitz-RDMA checks

include tools/tools.mk
include tools/synth.mk
include tools/gate.mk
include tools/pnr.mk

BUILD_DIR ?= build
TEST_SEEDS ?= 1
TEST_TIMEOUT ?= 600
JOBS ?= $(shell nproc)
MODEL_TIMEOUT ?= 300
MODEL_CFLAGS ?= -std=c11 -O2 -mcx16

VERILATOR_LINT := verilator --lint-only -Wall --quiet rtl/lint.vlt
SLANG_LINT := slang --quiet -Werror

comma := ,

.PHONY: ci lint test elab formal model synth gate pnr clean FORCE
.DELETE_ON_ERROR:

# Lint, elaboration, the tests, the proofs and coverage share one make's job slots, so the serial
# checks run beside the simulations. Make starts jobs in the order of its goals, so the coverage
# builds, which most coverage runs wait for, come first and the long proofs next. The mutants,
# which schedule their own jobs, are the last goal: they start once every other job has started,
# and fill the slots that the last runs leave free.
# Every check runs even after another has failed, and any failure fails the target.
ci:
	$(MAKE) -k -j$(JOBS) coverage-build formal test coverage lint elab mutants

# A build is FILE_LIST:TOP or FILE_LIST:TOP:NAME=VALUE,NAME=VALUE; each unit adds its own.
# Lint reads the bound checkers too; elaboration reads the synthesized RTL alone.
LINT_BUILDS := \
  rtl/rcz_check.f:rcz_qpc_slice \
  rtl/rcz_check.f:rcz_qpc_slice:NUM_QP=64 \
  rtl/rcz_check.f:rcz_qpc_slice:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_fifo \
  rtl/rcz_check.f:rcz_icrc \
  rtl/rcz_check.f:rcz_icrc:FRAME_HAS_ICRC=1 \
  rtl/rcz_check.f:rcz_ipv4_csum \
  rtl/rcz_check.f:rcz_dma_rd \
  rtl/rcz_check.f:rcz_tx_build \
  rtl/rcz_check.f:rcz_tx_build:NUM_QP=64 \
  rtl/rcz_check.f:rcz_tx_build:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_dma_wr \
  rtl/rcz_check.f:rcz_cq \
  rtl/rcz_check.f:rcz_cq:NUM_QP=64 \
  rtl/rcz_check.f:rcz_cq:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_rresp \
  rtl/rcz_check.f:rcz_rresp:NUM_QP=64 \
  rtl/rcz_check.f:rcz_rresp:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_rx \
  rtl/rcz_check.f:rcz_rx:NUM_QP=64 \
  rtl/rcz_check.f:rcz_rx:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_resp \
  rtl/rcz_check.f:rcz_resp:NUM_QP=64 \
  rtl/rcz_check.f:rcz_resp:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_qpc \
  rtl/rcz_check.f:rcz_qpc:NUM_QP=64 \
  rtl/rcz_check.f:rcz_qpc:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_csr \
  rtl/rcz_check.f:rcz_retx \
  rtl/rcz_check.f:rcz_retx:NUM_QP=64 \
  rtl/rcz_check.f:rcz_retx:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_retx:WQE_INFLIGHT=4 \
  rtl/rcz_check.f:rcz_retx:WQE_INFLIGHT=64 \
  rtl/rcz_check.f:rcz_sq_sched \
  rtl/rcz_check.f:rcz_sq_sched:NUM_QP=64 \
  rtl/rcz_check.f:rcz_sq_sched:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_sq_sched:WQE_INFLIGHT=4 \
  rtl/rcz_check.f:rcz_sq_sched:WQE_INFLIGHT=64

# An elaboration top is FILE_LIST:TOP
ELAB_TOPS := \
  rtl/rcz.f:rcz_qpc_slice \
  rtl/rcz.f:rcz_fifo \
  rtl/rcz.f:rcz_icrc \
  rtl/rcz.f:rcz_ipv4_csum \
  rtl/rcz.f:rcz_dma_rd \
  rtl/rcz.f:rcz_tx_build \
  rtl/rcz.f:rcz_dma_wr \
  rtl/rcz.f:rcz_cq \
  rtl/rcz.f:rcz_rresp \
  rtl/rcz.f:rcz_rx \
  rtl/rcz.f:rcz_resp \
  rtl/rcz.f:rcz_qpc \
  rtl/rcz.f:rcz_csr \
  rtl/rcz.f:rcz_retx \
  rtl/rcz.f:rcz_sq_sched

# Check the whole design alone once its top is in the file list
ifneq ($(shell grep -x rcz_top.sv rtl/rcz.f),)
LINT_BUILDS := \
  rtl/rcz_check.f:rcz_top \
  rtl/rcz_check.f:rcz_top:NUM_QP=64 \
  rtl/rcz_check.f:rcz_top:NUM_QP=4096 \
  rtl/rcz_check.f:rcz_top:PMTU_MAX=256 \
  rtl/rcz_check.f:rcz_top:PMTU_MAX=4096 \
  rtl/rcz_check.f:rcz_top:WQE_INFLIGHT=4 \
  rtl/rcz_check.f:rcz_top:WQE_INFLIGHT=64
ELAB_TOPS := rtl/rcz.f:rcz_top
endif

# Split a build into its fields
build_list = $(word 1,$(subst :, ,$1))
build_top = $(word 2,$(subst :, ,$1))
build_params = $(subst $(comma), ,$(word 3,$(subst :, ,$1)))
build_name = $(call build_top,$1)$(subst $(comma),+,$(subst =,-,$(addprefix .,$(word 3,$(subst :, ,$1)))))

# Lint one build with Verilator and slang
define lint_rule
lint: lint-$(call build_name,$1)
.PHONY: lint-$(call build_name,$1)
lint-$(call build_name,$1): $(call build_list,$1)
	@echo "lint: $(strip $(call build_top,$1) $(call build_params,$1))"
	$(VERILATOR_LINT) -F $(call build_list,$1) --top-module $(call build_top,$1) $(addprefix -G,$(call build_params,$1))
	$(SLANG_LINT) -F $(call build_list,$1) --top $(call build_top,$1) $(addprefix -G ,$(call build_params,$1))
endef
$(foreach build,$(LINT_BUILDS),$(eval $(call lint_rule,$(build))))

# Elaborate one top in synthesis
define elab_rule
elab: elab-$(call build_top,$1)
.PHONY: elab-$(call build_top,$1)
elab-$(call build_top,$1): $(call build_list,$1)
	@echo "elab: $(call build_top,$1)"
	$(call ELAB_CMD,$(call build_list,$1),$(call build_top,$1))
endef
$(foreach top,$(ELAB_TOPS),$(eval $(call elab_rule,$(top))))

# Synthesize the whole default build at the slow corner, with the RAM macros, and time it
SYNTH_NETLIST := $(BUILD_DIR)/synth/rcz_top.v

synth:
	@echo "synth: rcz_top"
	@$(call SYNTH_CMD,$(BUILD_DIR)/synth,syn/rcz_top.sdc,rtl/rcz.f,rcz_top,RCZ_ASAP7_MACROS)

# Synthesize again for a later step only when the design or its synthesis has changed
$(SYNTH_NETLIST): $(wildcard rtl/*.sv rtl/*.f) syn/rcz_top.sdc tools/synth.mk tools/synth.tcl
	@echo "synth: rcz_top"
	@$(call SYNTH_CMD,$(BUILD_DIR)/synth,syn/rcz_top.sdc,rtl/rcz.f,rcz_top,RCZ_ASAP7_MACROS)

# Place and route unit by unit, from one config and one SDC, then check and prove each routed
# unit (outside CI). An entry is UNIT or UNIT:NAME=VALUE,NAME=VALUE, with the parameters that
# rcz_top gives the unit; the README says why some units run at reduced sizes.
PNR_BUILDS := \
  csr:NUM_EVENT_PORTS=3,NUM_COUNT_SOURCES=7 \
  qpc:NUM_CFG_PORTS=6,NUM_ERR_PORTS=5,WRITE_COUNT_W=16 \
  sq_sched \
  tx_build:NUM_QP=64 \
  dma_rd \
  rx \
  resp \
  rresp:WRITE_COUNT_W=16 \
  retx:WQE_INFLIGHT=4 \
  cq \
  dma_wr:WRITE_COUNT_W=16
PNR_SDC := syn/rcz_unit.sdc
PNR_CONFIG := syn/pnr/config.mk
PNR_DIR := $(BUILD_DIR)/pnr

pnr_unit = $(word 1,$(subst :, ,$1))
pnr_params = $(word 2,$(subst :, ,$1))

# Run one unit's steps; a failed check or proof is recorded and fails the target at the end
define pnr_rule
.PHONY: pnr-$(call pnr_unit,$1) pnr-synth-$(call pnr_unit,$1) pnr-layout-$(call pnr_unit,$1) \
  pnr-check-$(call pnr_unit,$1)
pnr-$(call pnr_unit,$1):
	@rm -f $(PNR_DIR)/$(call pnr_unit,$1)/summary.txt
	@$$(MAKE) --no-print-directory pnr-synth-$(call pnr_unit,$1)
	@$$(MAKE) --no-print-directory pnr-layout-$(call pnr_unit,$1)
	@$$(MAKE) --no-print-directory pnr-check-$(call pnr_unit,$1)

pnr-synth-$(call pnr_unit,$1):
	@echo "pnr: rcz_$(call pnr_unit,$1) $(subst $(comma), ,$(call pnr_params,$1)), synthesis"
	@$$(call PNR_SYNTH_CMD,$(PNR_DIR)/$(call pnr_unit,$1)/synth,$(PNR_SDC),rtl/rcz.f,rcz_$(call pnr_unit,$1),RCZ_ASAP7_MACROS,$(call pnr_params,$1))

pnr-layout-$(call pnr_unit,$1):
	@echo "pnr: rcz_$(call pnr_unit,$1), layout"
	@$$(call PNR_LAYOUT_CMD,$(PNR_DIR)/$(call pnr_unit,$1)/flow,$(PNR_CONFIG),rcz_$(call pnr_unit,$1),$(PNR_DIR)/$(call pnr_unit,$1)/synth/rcz_$(call pnr_unit,$1).v,$(PNR_SDC))

pnr-check-$(call pnr_unit,$1):
	@echo "pnr: rcz_$(call pnr_unit,$1), checks and equivalence"
	@dir=$(PNR_DIR)/$(call pnr_unit,$1); results=$$(call pnr_results,$$$$dir/flow,rcz_$(call pnr_unit,$1)); \
	rm -f $$$$dir/summary.txt; \
	status=0; \
	$$(call PNR_CHECK_CMD,$$$$results,$(PNR_SDC),$$$$dir/check.txt) || status=1; \
	$$(call PNR_EQUIV_CMD,$$$$dir/equiv,rcz_$(call pnr_unit,$1),$$$$dir/synth,$$$$results/6_final.v) \
	  > $$$$dir/equiv.txt 2>&1 && equiv=PASS || { equiv=FAIL; status=1; }; \
	cat $$$$dir/equiv.txt; \
	{ echo "unit rcz_$(call pnr_unit,$1)"; echo "parameters $(or $(call pnr_params,$1),default)"; \
	  grep -h "^cells" $$$$dir/synth/summary.txt | sed 's/^/synthesis /'; \
	  sed '$$$$d' $$$$dir/check.txt 2>/dev/null; echo "checks $$$$(tail -n 1 $$$$dir/check.txt 2>/dev/null || echo FAIL)"; \
	  echo "equivalence $$$$equiv"; \
	  [ $$$$status -eq 0 ] && echo PASS || echo FAIL; } > $$$$dir/summary.txt; \
	echo "$$$$(tail -n 1 $$$$dir/summary.txt) rcz_$(call pnr_unit,$1), summary $$$$dir/summary.txt"; \
	exit $$$$status
endef
$(foreach build,$(PNR_BUILDS),$(eval $(call pnr_rule,$(build))))

# Run every unit, one at a time, then the gate-level checks, and fail if any of them fails
pnr:
	@status=0; \
	for unit in $(foreach build,$(PNR_BUILDS),$(call pnr_unit,$(build))); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory gate || status=1; \
	for unit in $(foreach build,$(PNR_BUILDS),$(call pnr_unit,$(build))); do \
	  echo "$$(tail -n 1 $(PNR_DIR)/$$unit/summary.txt 2>/dev/null || echo FAIL) rcz_$$unit"; \
	done; \
	exit $$status

# Every dv/unit/NAME/tb.f (top module tb) runs under the simulator at each seed and parameter set.
# An optional dv/unit/NAME/test.mk may set SEEDS, PARAMS (sets such as DEPTH=4,WIDTH=8, or default), ARGS (plusargs),
# DUT (the module whose flops start from random values, seeded by the run's seed)
# and PREPARE, a generator command run first in each run's own build folder, where the run starts (HERE is the test folder).
TESTS := $(patsubst dv/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
TEST_RESULTS :=

# Read a test folder's own settings
define read_test
SEEDS := $(TEST_SEEDS)
PARAMS := default
ARGS :=
DUT :=
PREPARE :=
HERE := $(CURDIR)/dv/$1
-include dv/$1/test.mk
$1.seeds := $$(SEEDS)
$1.params := $$(PARAMS)
$1.args := $$(ARGS)
$1.dut := $$(DUT)
$1.prepare := $$(PREPARE)
endef

# Run one test with one parameter set and seed; it passes on exit 0 with the word PASS and without the word FAIL in its output
run_name = $(subst =,-,$(subst $(comma),+,$2)).$3
# Each run works in a folder of its own, where the test's generator step runs first, so the runs
# of one test run side by side under make -j. Its log and result sit beside that folder.
define run_rule
$(BUILD_DIR)/test/$1/$(run_name).result: FORCE
	@echo "test: $1 $2 seed $3"
	@rm -rf $(BUILD_DIR)/test/$1/$(run_name)
	@mkdir -p $(BUILD_DIR)/test/$1/$(run_name)
	@cd $(BUILD_DIR)/test/$1/$(run_name) && \
	if { $(or $($1.prepare),true); } > prepare.log 2>&1; then \
	  timeout $(TEST_TIMEOUT) $(call SIM_CMD,$(CURDIR)/dv/$1/tb.f,tb,$3,$(subst $(comma), ,$(filter-out default,$2)),$($1.args),$($1.dut)) \
	    > ../$(run_name).log 2>&1; \
	  status=$$$$?; \
	else \
	  echo "generator step failed, see $(BUILD_DIR)/test/$1/$(run_name)/prepare.log" > ../$(run_name).log; \
	  status=1; \
	fi; \
	cd .. && \
	if [ $$$$status -eq 124 ]; then echo "timed out after $(TEST_TIMEOUT) s" >> $(run_name).log; fi; \
	if [ $$$$status -eq 0 ] && grep -qw PASS $(run_name).log && ! grep -qw FAIL $(run_name).log; then result=PASS; else result=FAIL; tail -n 20 $(run_name).log; fi; \
	echo $$$$result > $(run_name).result; \
	echo "$$$$result $1 $2 seed $3, exit $$$$status, log $(BUILD_DIR)/test/$1/$(run_name).log"
TEST_RESULTS += $(BUILD_DIR)/test/$1/$(run_name).result
endef

$(foreach test,$(TESTS),$(eval $(call read_test,$(test))))
$(foreach test,$(TESTS),$(foreach set,$($(test).params),$(foreach seed,$($(test).seeds),$(eval $(call run_rule,$(test),$(set),$(seed))))))

# Top-level tests of the two-engine testbench
include dv/top/top.mk

# The top-level test and the reset check on the synthesized netlist (outside CI)
include dv/gate/gate.mk

# Runs that fail today, each in the README's known issues with its reason. A top-level run is
# named TEST.SEED and a unit run unit/NAME/SET.SEED (SET as in its result file name). They still
# run, and their failures are reported but do not fail the target; every other run of the same
# test must pass.
TOP_KNOWN_FAIL := \
  review_two_read_errors.1 \
  review_two_read_errors.2 \
  reread_error_two_started.1 \
  reread_error_two_started.2 \
  errq_generation_wrap.1 \
  errq_generation_wrap.2 \
  errq_drained_error_query.1 \
  errq_drained_error_query.2 \
  unit/rresp_review_retire/default.1 \
  unit/rresp_review_retire/default.2 \
  unit/rresp_review_retire/default.3 \
  cmdhold_write.1 \
  cmdhold_read_address.1 \
  cmdhold_read_address.2 \
  cmdhold_read_data.1 \
  cmdhold_read_data.2 \
  cmdhold_mac_tx.1 \
  cmdhold_mac_tx.2 \
  unit/sq_give_back_waiting/default.1 \
  unit/sq_give_back_waiting/default.2 \
  rthree_read_table_stress.2 \
  unit/retx/default.3 \
  unit/retx/NUM_QP-64.3

# Line and branch coverage under Verilator
include dv/coverage.mk

# Count the runs
test: $(TOP_RESULTS) $(TEST_RESULTS)
ifeq ($(TESTS),)
	@echo "test: no testbench found"
	@echo "0 passed, 0 failed"
	@false
else
	@for result in $(TEST_RESULTS) $(TOP_RESULTS); do \
	  run=$${result#$(BUILD_DIR)/test/}; run=$${run%/result}; run=$${run%.result}; run=$${run#top/}; \
	  known=no; for listed in $(TOP_KNOWN_FAIL); do [ "$$run" = "$$listed" ] && known=yes; done; \
	  echo "$$(cat $$result) $$known $$result"; \
	done | awk '$$1 == "PASS" { passed++; if ($$2 == "yes") print "test: known issue now passes: " $$3 } \
	  $$1 == "FAIL" && $$2 == "yes" { known++; print "test: known issue, still failing: " $$3 } \
	  $$1 == "FAIL" && $$2 == "no" { failed++ } \
	  END { printf "known issues: %d runs failed as listed in the README\n", known; \
	        printf "%d passed, %d failed\n", passed, failed; exit failed > 0 }'
endif

# Prove every property file; an undecided proof fails
PROOFS := $(patsubst formal/%.sby,%,$(wildcard formal/*.sby))
formal: $(addprefix formal-,$(PROOFS))
ifeq ($(PROOFS),)
	@echo "formal: no proof found"
	@false
endif
formal-%: formal/%.sby FORCE
	@echo "formal: $*"
	@mkdir -p $(BUILD_DIR)/formal
	@cd formal && sby -f -d $(abspath $(BUILD_DIR))/formal/$* $*.sby > $(abspath $(BUILD_DIR))/formal/$*.log 2>&1; \
	status=$$?; \
	tail -n 3 $(abspath $(BUILD_DIR))/formal/$*.log; \
	[ $$status -eq 0 ] && grep -q 'DONE (PASS' $(abspath $(BUILD_DIR))/formal/$*.log

# Check every Murphi model
MODELS := $(patsubst model/%.m,%,$(wildcard model/*.m))
model: $(addprefix model-,$(MODELS))
ifeq ($(MODELS),)
	@echo "model: no model found"
	@false
endif
model-%: model/%.m FORCE
	@echo "model: $*"
	@mkdir -p $(BUILD_DIR)/model
	rumur --threads 2 --deadlock-detection off --output $(BUILD_DIR)/model/$*.c $<
	$(CC) $(MODEL_CFLAGS) -o $(BUILD_DIR)/model/$* $(BUILD_DIR)/model/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(BUILD_DIR)/model/$*

clean:
	rm -rf $(addprefix $(BUILD_DIR)/,test formal model synth gate pnr coverage)

FORCE:

# Run the mutant table's rows of the units that have joined CI, each on a copy of the tree
MUTANT_UNITS ?= qpc_slice fifo icrc dma_rd tx_build rx resp dma_wr cq rresp qpc retx sq_sched
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants mutants-equiv
mutants:
	python3 dv/mutants/run.py --work $(BUILD_DIR)/mutants --jobs $(MUTANT_JOBS) $(addprefix --unit ,$(MUTANT_UNITS))

# Prove the waived mutants equivalent to the design with eqy
mutants-equiv:
	python3 dv/mutants/equiv.py --work $(BUILD_DIR)/equiv --jobs $(MUTANT_JOBS)
