# Gate-level checks of the synthesized netlist

GATE_DIR := $(BUILD_DIR)/gate
GATE_NETLIST := $(GATE_DIR)/rcz_top_netlist.v
GATE_TIMEOUT ?= 3600

# The top-level test run on both engines as the netlist, and its seeds
GATE_TOP_TEST := send_write_read_basic
GATE_SEEDS ?= 1 2
GATE_RESULTS :=

# Give the netlist's top another name, so the shell in dv/gate can stand in for rcz_top
$(GATE_NETLIST): $(SYNTH_NETLIST)
	@mkdir -p $(GATE_DIR)
	@echo "gate: netlist $< as rcz_top_netlist"
	@sed -E '0,/^module rcz_top([ (])/s//module rcz_top_netlist\1/' $< > $@
	@test "$$(grep -c '^module rcz_top_netlist[ (]' $@)" = 1 || \
	  { echo "gate: FAIL, no module rcz_top in $<"; exit 1; }

# Run the top-level test at one seed, four-state from X
define gate_top_rule
$(GATE_DIR)/$(GATE_TOP_TEST).$1/result: $(GATE_NETLIST) $(GATE_CELL_MODELS) FORCE
	@echo "gate: netlist test $(GATE_TOP_TEST) seed $1"
	@mkdir -p $(GATE_DIR)/$(GATE_TOP_TEST).$1
	@cd $(GATE_DIR)/$(GATE_TOP_TEST).$1 && \
	start=$$$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(call GATE_SIM_CMD,$(CURDIR)/dv/gate/top.f,$(abspath $(GATE_NETLIST)),tb_top,$1,+test=$(GATE_TOP_TEST) +tb_seed=$1 $(TOP_ARGS)) \
	  > run.log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 124 ]; then echo "timed out after $(GATE_TIMEOUT) s" >> run.log; fi; \
	if [ $$$$status -eq 0 ] && grep -qx '\[[0-9]*\] PASS: $(GATE_TOP_TEST)' run.log && ! grep -qw FAIL run.log; then result=PASS; else result=FAIL; tail -n 20 run.log; fi; \
	echo $$$$result > result; \
	echo "$$$$result gate $(GATE_TOP_TEST) seed $1, exit $$$$status, $$$$(( $$$$(date +%s) - start )) s, log $(GATE_DIR)/$(GATE_TOP_TEST).$1/run.log"
GATE_RESULTS += $(GATE_DIR)/$(GATE_TOP_TEST).$1/result
endef

$(foreach seed,$(GATE_SEEDS),$(eval $(call gate_top_rule,$(seed))))

# Run the reset check from X and print the outputs it checked
$(GATE_DIR)/reset/result: $(GATE_NETLIST) $(GATE_CELL_MODELS) FORCE
	@echo "gate: reset check from X"
	@mkdir -p $(GATE_DIR)/reset
	@cd $(GATE_DIR)/reset && \
	start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(call GATE_SIM_CMD,$(CURDIR)/dv/gate/reset.f,$(abspath $(GATE_NETLIST)),tb_reset,1,) \
	  > run.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "timed out after $(GATE_TIMEOUT) s" >> run.log; fi; \
	grep -v -i warning run.log; \
	if [ $$status -eq 0 ] && grep -qx 'PASS: every control output known from reset on' run.log && ! grep -qw FAIL run.log; then result=PASS; else result=FAIL; fi; \
	echo $$result > result; \
	echo "$$result gate reset, exit $$status, $$(( $$(date +%s) - start )) s, log $(GATE_DIR)/reset/run.log"
GATE_RESULTS += $(GATE_DIR)/reset/result

# Count the runs; a run that could not start has no PASS in its result
.PHONY: gate
gate: $(GATE_RESULTS)
	@for result in $(GATE_RESULTS); do echo "$$(cat $$result) $$result"; done | \
	  awk '$$1 == "PASS" { passed++ } $$1 != "PASS" { failed++; print "gate: failed: " $$2 } \
	  END { printf "gate: %d passed, %d failed\n", passed, failed; exit failed > 0 }'
