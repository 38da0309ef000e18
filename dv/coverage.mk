# Line and branch coverage under Verilator
#
# Every unit testbench is built once per parameter set and run at the seeds of make test; the
# two-engine testbench is built once and each top-level test picks its test and seed by plusargs.
# dv/coverage.py merges the counts, applies dv/coverage_exclude.txt and checks the goal.

COV_DIR ?= $(BUILD_DIR)/coverage
COV_GOAL ?= 90
COV_TIMEOUT ?= 1800
COV_TOP_TIMEOUT ?= 3600
COV_BUILD_JOBS ?= 1
COV_TOP_BUILD_JOBS ?= 4

# Compile the generated C++ at a low optimization level, because the build, not the run, is the
# long part. Builds share the compiled Verilator runtime through ccache where it is installed.
COV_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(shell command -v ccache)
export CCACHE_DIR := $(abspath $(COV_DIR))/ccache

COV_VERILATOR := verilator --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style


# Flops start from random values drawn from the run's seed, like the random start state of make test
cov_seed_args = +verilator+seed+$1 +verilator+rand+reset+2

# Runs that fail today are make test's known failures, each in the README's known issues
COV_KNOWN_FAIL = $(TOP_KNOWN_FAIL)

# The verification plan's cover points; the top-level build takes them all, and a unit build
# those whose bind target it contains
COV_POINTS := dv/cover/cover.f $(wildcard dv/cover/*.sv)
cov_bind_target = $(shell sed -n 's/^bind \([a-z0-9_]*\) .*/\1/p' $1)
cov_unit_lists = dv/$1/tb.f $(if $(shell grep -l common.f dv/$1/tb.f),rtl/common.f)
cov_unit_points = $(foreach point,$(wildcard dv/cover/*.sv), \
  $(if $(shell grep -lE '(^|/)$(call cov_bind_target,$(point))\.sv$$' $(call cov_unit_lists,$1)),$(CURDIR)/$(point)))

COV_RESULTS :=
COV_TOP_RESULTS :=
COV_BINARIES :=

.PHONY: coverage coverage-build

# Build one unit testbench with one parameter set
define cov_build_rule
$(COV_DIR)/$1/$(subst =,-,$(subst $(comma),+,$2))/tb: $(wildcard dv/$1/*.sv) $(wildcard rtl/*.sv rtl/check/*.sv) \
    dv/$1/tb.f $(COV_POINTS) dv/coverage.mk
	@echo "coverage: build $1 $2"
	@rm -rf $$(@D)/obj
	@mkdir -p $$(@D)
	@cd $$(@D) && start=$$$$(date +%s) && \
	{ $(COV_VERILATOR) -MAKEFLAGS "$(COV_OPT)" --build-jobs $(COV_BUILD_JOBS) --top-module tb -F $(CURDIR)/dv/$1/tb.f \
	    $$(call cov_unit_points,$1) \
	    $(addprefix -G,$(subst $(comma), ,$(filter-out default,$2))) -Mdir obj -o ../tb > build.log 2>&1 || \
	  { tail -n 20 build.log; echo "FAIL coverage build $1 $2, log $$(@D)/build.log"; false; }; } && \
	echo "coverage: built $1 $2 in $$$$(( $$$$(date +%s) - start )) s"
COV_BINARIES += $(COV_DIR)/$1/$(subst =,-,$(subst $(comma),+,$2))/tb
endef

# Run the test's generator step in its coverage folder
define cov_prepare_rule
$(COV_DIR)/$1/prepare.result: FORCE
	@mkdir -p $(COV_DIR)/$1
	@cd $(COV_DIR)/$1 && \
	if { $$(or $$($1.prepare),true); } > prepare.log 2>&1; then echo PASS; else echo FAIL; fi > prepare.result; \
	grep -qx PASS prepare.result || echo "FAIL coverage $1 prepare, see $(COV_DIR)/$1/prepare.log"
endef

# Run one unit test at one parameter set and seed; runs of one test share its folder, so they
# run one after another, as in make test
define cov_run_rule
$(COV_DIR)/$1/$(run_name).result: $(COV_DIR)/$1/$(subst =,-,$(subst $(comma),+,$2))/tb \
    $(COV_DIR)/$1/prepare.result FORCE | $(cov.$1.last)
	@echo "coverage: run $1 $2 seed $3"
	@cd $(COV_DIR)/$1 && rm -f $(run_name).dat && \
	if grep -qx PASS prepare.result; then \
	  timeout $(COV_TIMEOUT) ./$(subst =,-,$(subst $(comma),+,$2))/tb $(call cov_seed_args,$3) $($1.args) \
	    +verilator+coverage+file+$(run_name).dat > $(run_name).log 2>&1; \
	  status=$$$$?; \
	else \
	  echo "generator step failed" > $(run_name).log; \
	  status=1; \
	fi; \
	if [ $$$$status -eq 124 ]; then echo "timed out after $(COV_TIMEOUT) s" >> $(run_name).log; fi; \
	if [ $$$$status -eq 0 ] && [ -s $(run_name).dat ] && grep -qw PASS $(run_name).log && \
	   ! grep -qw FAIL $(run_name).log; then result=PASS; else result=FAIL; tail -n 20 $(run_name).log; fi; \
	echo "$$$$result $1 $2 seed $3" > $(run_name).result; \
	echo "$$$$result coverage $1 $2 seed $3, exit $$$$status, log $(COV_DIR)/$1/$(run_name).log"
COV_RESULTS += $(COV_DIR)/$1/$(run_name).result
cov.$1.last := $(COV_DIR)/$1/$(run_name).result
endef

$(foreach test,$(TESTS),$(foreach set,$($(test).params),$(eval $(call cov_build_rule,$(test),$(set)))))
$(foreach test,$(TESTS),$(eval $(call cov_prepare_rule,$(test))))
$(foreach test,$(TESTS),$(foreach set,$($(test).params),$(foreach seed,$($(test).seeds), \
  $(eval $(call cov_run_rule,$(test),$(set),$(seed))))))

# Build the two-engine testbench once; every top-level run shares the binary
COV_TOP_BIN := $(COV_DIR)/top/tb_top
$(COV_TOP_BIN): $(wildcard dv/top/*.sv dv/top/tests/*.sv dv/top/*.f) $(wildcard rtl/*.sv rtl/check/*.sv rtl/*.f) \
    $(COV_POINTS) dv/coverage.mk
	@echo "coverage: build top"
	@rm -rf $(@D)/obj
	@mkdir -p $(@D)
	@cd $(@D) && start=$$(date +%s) && \
	{ $(COV_VERILATOR) -MAKEFLAGS "$(COV_OPT)" --build-jobs $(COV_TOP_BUILD_JOBS) --top-module $(TOP_MODULE) \
	    -F $(CURDIR)/$(TOP_LIST) -F $(CURDIR)/dv/cover/cover.f -Mdir obj -o ../tb_top > build.log 2>&1 || \
	  { tail -n 20 build.log; echo "FAIL coverage build top, log $(@D)/build.log"; false; }; } && \
	echo "coverage: built top in $$(( $$(date +%s) - start )) s"
COV_BINARIES := $(COV_TOP_BIN) $(COV_BINARIES)

# Run one top-level test at one seed
define cov_top_run_rule
$(COV_DIR)/top/$1.$2/result: $(COV_TOP_BIN) FORCE
	@echo "coverage: run top $1 seed $2"
	@rm -rf $(COV_DIR)/top/$1.$2
	@mkdir -p $(COV_DIR)/top/$1.$2
	@cd $(COV_DIR)/top/$1.$2 && \
	timeout $(COV_TOP_TIMEOUT) $(abspath $(COV_TOP_BIN)) $(call cov_seed_args,$2) +test=$1 +tb_seed=$2 $(TOP_ARGS) \
	  +verilator+coverage+file+coverage.dat > run.log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 124 ]; then echo "timed out after $(COV_TOP_TIMEOUT) s" >> run.log; fi; \
	if [ $$$$status -eq 0 ] && [ -s coverage.dat ] && grep -qw PASS run.log && ! grep -qw FAIL run.log; then \
	  result=PASS; else result=FAIL; tail -n 20 run.log; fi; \
	echo "$$$$result top $1 seed $2" > result; \
	echo "$$$$result coverage top $1 seed $2, exit $$$$status, log $(COV_DIR)/top/$1.$2/run.log"
COV_TOP_RESULTS += $(COV_DIR)/top/$1.$2/result
endef

$(foreach test,$(TOP_TESTS) $(TOP_PERF_TESTS),$(foreach seed,$(top_seeds.$(test)), \
  $(eval $(call cov_top_run_rule,$(test),$(seed)))))

coverage-build: $(COV_BINARIES)

# Merge every run's counts and check the goal and the cover points. The top-level runs come
# first, so that make -j starts the longest build at once and the unit builds fill the other jobs.
coverage: $(COV_TOP_RESULTS) $(COV_RESULTS)
	@echo "coverage: merge $(words $(COV_TOP_RESULTS) $(COV_RESULTS)) runs"
	python3 dv/coverage.py --goal $(COV_GOAL) --exclude dv/coverage_exclude.txt --rtl-list rtl/rcz.f \
	  --known-fail "$(COV_KNOWN_FAIL)" \
	  --report $(COV_DIR)/report.txt --merged $(COV_DIR)/merged.dat $(COV_TOP_RESULTS) $(COV_RESULTS)
