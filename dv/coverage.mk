# Line and branch coverage under Verilator
#
# Every unit testbench is built once per parameter set and run at the seeds of make test. The
# two-engine testbench is built once at the default parameters and once at each parameter end of
# dv/top/top.mk, and each top-level run picks its test and seed by plusargs.
# dv/coverage.py merges the counts, applies dv/coverage_exclude.txt and checks the goal.

COV_DIR ?= $(BUILD_DIR)/coverage
COV_GOAL ?= 90
COV_TIMEOUT ?= 1800
COV_TOP_TIMEOUT ?= 3600

# Split the generated C++ into many small files and compile them through this make's own job
# slots, so a large build spreads over every job and make -jN bounds all compilers at once.
# Verilator then joins the pieces into COV_GROUPS files, because each file first loads the
# precompiled header (about 150 MB), which took longer than compiling most of the small files.
COV_SPLIT ?= 20000
COV_SPLIT_FUNCS ?= 5000
COV_GROUPS ?= 16

# Compile at a low optimization level, because the build, not the run, is the long part. Builds
# share the compiled Verilator runtime through ccache where it is installed.
COV_OPT = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(shell command -v ccache)
export CCACHE_DIR := $(abspath $(COV_DIR))/ccache

COV_VERILATOR := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --output-split $(COV_SPLIT) --output-split-cfuncs $(COV_SPLIT_FUNCS) \
  --output-groups $(COV_GROUPS)

# Flops start from random values drawn from the run's seed, like the random start state of make test
cov_seed_args = +verilator+seed+$1 +verilator+rand+reset+2

# Runs that fail today are make test's known failures, each in the README's known issues
COV_KNOWN_FAIL = $(TOP_KNOWN_FAIL)

# The verification plan's cover points; the top-level build takes them all, and a unit build
# those whose bind target it contains
COV_POINTS := dv/cover/cover.f $(wildcard dv/cover/*.sv)
cov_bind_target = $(shell sed -n 's/^bind \([a-z0-9_]*\) .*/\1/p' $1)
cov_nested_lists = $(foreach list,$(shell sed -n 's/^-F *//p' dv/$1/tb.f),$(abspath dv/$1/$(list)))
cov_unit_lists = dv/$1/tb.f $(call cov_nested_lists,$1) \
  $(if $(shell grep -l common.f dv/$1/tb.f $(call cov_nested_lists,$1)),rtl/common.f)
cov_unit_points = $(foreach point,$(wildcard dv/cover/*.sv), \
  $(if $(shell grep -lE '(^|/)$(call cov_bind_target,$(point))\.sv$$' $(call cov_unit_lists,$1)),$(CURDIR)/$(point)))

# Build one binary: folder, label, Verilator arguments. Verilation writes obj, then this make's own
# job slots compile it, and the binary is tb beside obj.
define cov_compile
	@echo "coverage: build $2"
	@rm -rf $1/obj $1/tb
	@mkdir -p $1
	@cd $1 && start=$$$$(date +%s) && \
	{ $(COV_VERILATOR) $3 -Mdir obj --prefix Vtb -o ../tb > build.log 2>&1 && \
	  verilated=$$$$(date +%s) && \
	  $$(MAKE) --no-print-directory -C obj -f Vtb.mk $(COV_OPT) >> build.log 2>&1 || \
	  { tail -n 20 build.log; echo "FAIL coverage build $2, log $1/build.log"; false; }; } && \
	end=$$$$(date +%s) && \
	echo "coverage: built $2 in $$$$(( end - start )) s, verilation $$$$(( verilated - start )) s, C++ $$$$(( end - verilated )) s"
endef

COV_RESULTS :=
COV_TOP_RESULTS :=
COV_END_RESULTS :=
COV_BINARIES :=

.PHONY: coverage coverage-build

# Build one unit testbench with one parameter set; its sources are the files its list and the
# lists it includes name, which may sit in another test's folder
cov_list_sources = $(abspath $(addprefix $(dir $1),$(filter %.sv,$(file < $1))))
cov_unit_sources = $(foreach list,dv/$1/tb.f $(call cov_nested_lists,$1),$(call cov_list_sources,$(list)))
define cov_build_rule
$(COV_DIR)/$1/$(subst =,-,$(subst $(comma),+,$2))/tb: $(call cov_unit_sources,$1) $(wildcard rtl/*.sv rtl/check/*.sv) \
    dv/$1/tb.f $(COV_POINTS) dv/coverage.mk
$(call cov_compile,$(COV_DIR)/$1/$(subst =,-,$(subst $(comma),+,$2)),$1 $2,--top-module tb -F $(CURDIR)/dv/$1/tb.f \
  $$(call cov_unit_points,$1) $(addprefix -G,$(subst $(comma), ,$(filter-out default,$2))))
COV_BINARIES += $(COV_DIR)/$1/$(subst =,-,$(subst $(comma),+,$2))/tb
endef

# Run one unit test at one parameter set and seed, in a folder of its own where the test's
# generator step runs first, as in make test; its counts, log and result sit beside that folder
define cov_run_rule
$(COV_DIR)/$1/$(run_name).result: $(COV_DIR)/$1/$(subst =,-,$(subst $(comma),+,$2))/tb FORCE
	@echo "coverage: run $1 $2 seed $3"
	@rm -rf $(COV_DIR)/$1/$(run_name) $(COV_DIR)/$1/$(run_name).dat
	@mkdir -p $(COV_DIR)/$1/$(run_name)
	@cd $(COV_DIR)/$1/$(run_name) && \
	if { $(or $($1.prepare),true); } > prepare.log 2>&1; then \
	  timeout $(COV_TIMEOUT) ../$(subst =,-,$(subst $(comma),+,$2))/tb $(call cov_seed_args,$3) $($1.args) \
	    +verilator+coverage+file+../$(run_name).dat > ../$(run_name).log 2>&1; \
	  status=$$$$?; \
	else \
	  echo "generator step failed, see $(COV_DIR)/$1/$(run_name)/prepare.log" > ../$(run_name).log; \
	  status=1; \
	fi; \
	cd .. && \
	if [ $$$$status -eq 124 ]; then echo "timed out after $(COV_TIMEOUT) s" >> $(run_name).log; fi; \
	if [ $$$$status -eq 0 ] && [ -s $(run_name).dat ] && grep -qw PASS $(run_name).log && \
	   ! grep -qw FAIL $(run_name).log; then result=PASS; else result=FAIL; tail -n 20 $(run_name).log; fi; \
	echo "$$$$result $1 $2 seed $3" > $(run_name).result; \
	echo "$$$$result coverage $1 $2 seed $3, exit $$$$status, log $(COV_DIR)/$1/$(run_name).log"
COV_RESULTS += $(COV_DIR)/$1/$(run_name).result
endef

$(foreach test,$(TESTS),$(foreach set,$($(test).params),$(eval $(call cov_build_rule,$(test),$(set)))))
$(foreach test,$(TESTS),$(foreach set,$($(test).params),$(foreach seed,$($(test).seeds), \
  $(eval $(call cov_run_rule,$(test),$(set),$(seed))))))

# Build the two-engine testbench once at the default parameters and once at each parameter end;
# every top-level run of that build shares its binary
cov_top_bin = $(COV_DIR)/top/build/$(subst =,-,$1)/tb
define cov_top_build_rule
$(call cov_top_bin,$1): $(wildcard dv/top/*.sv dv/top/tests/*.sv dv/top/*.f) $(wildcard rtl/*.sv rtl/check/*.sv rtl/*.f) \
    $(COV_POINTS) dv/coverage.mk
$(call cov_compile,$(COV_DIR)/top/build/$(subst =,-,$1),top $1,--top-module $(TOP_MODULE) -F $(CURDIR)/$(TOP_LIST) \
  -F $(CURDIR)/dv/cover/cover.f $(addprefix -G,$(filter-out default,$1)))
COV_BINARIES += $(call cov_top_bin,$1)
endef

# Run one top-level test with one build at one seed, in the folder make test names the run by
cov_top_run = $(COV_DIR)/top/$1$(if $(filter-out default,$2),.$(subst =,-,$2)).$3
define cov_top_run_rule
$(call cov_top_run,$1,$2,$3)/result: $(call cov_top_bin,$2) FORCE
	@echo "coverage: run top $1 $2 seed $3"
	@rm -rf $(call cov_top_run,$1,$2,$3)
	@mkdir -p $(call cov_top_run,$1,$2,$3)
	@cd $(call cov_top_run,$1,$2,$3) && \
	timeout $(COV_TOP_TIMEOUT) $(abspath $(call cov_top_bin,$2)) $(call cov_seed_args,$3) +test=$1 +tb_seed=$3 \
	  $(TOP_ARGS) +verilator+coverage+file+coverage.dat > run.log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 124 ]; then echo "timed out after $(COV_TOP_TIMEOUT) s" >> run.log; fi; \
	if [ $$$$status -eq 0 ] && [ -s coverage.dat ] && grep -qw PASS run.log && ! grep -qw FAIL run.log; then \
	  result=PASS; else result=FAIL; tail -n 20 run.log; fi; \
	echo "$$$$result top $1 $2 seed $3" > result; \
	echo "$$$$result coverage top $1 $2 seed $3, exit $$$$status, log $(call cov_top_run,$1,$2,$3)/run.log"
$(if $(filter default,$2),COV_TOP_RESULTS,COV_END_RESULTS) += $(call cov_top_run,$1,$2,$3)/result
endef

$(foreach set,default $(TOP_PARAM_ENDS),$(eval $(call cov_top_build_rule,$(set))))
$(foreach test,$(TOP_ORDER),$(foreach seed,$(top_seeds.$(test)), \
  $(eval $(call cov_top_run_rule,$(test),default,$(seed)))))
$(foreach test,$(TOP_PARAM_TESTS),$(foreach set,$(TOP_PARAM_ENDS),$(foreach seed,$(TOP_SEEDS), \
  $(eval $(call cov_top_run_rule,$(test),$(set),$(seed))))))

# Build the two-engine testbench first, because most runs wait for it
coverage-build: $(filter $(COV_DIR)/top/%,$(COV_BINARIES)) $(filter-out $(COV_DIR)/top/%,$(COV_BINARIES))

# Merge every run's counts and check the goal and the cover points. The top-level runs come
# first, because they are the longest, and the short unit runs fill the last job slots.
COV_ALL_RESULTS = $(COV_TOP_RESULTS) $(COV_END_RESULTS) $(COV_RESULTS)
coverage: $(COV_ALL_RESULTS)
	@echo "coverage: merge $(words $(COV_ALL_RESULTS)) runs"
	python3 dv/coverage.py --goal $(COV_GOAL) --exclude dv/coverage_exclude.txt --rtl-list rtl/rcz.f \
	  --runs $(COV_DIR) --known-fail "$(COV_KNOWN_FAIL)" \
	  --report $(COV_DIR)/report.txt --merged $(COV_DIR)/merged.dat $(COV_ALL_RESULTS)
