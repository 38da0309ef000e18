# Place and route of one unit: synthesis, the stock flow under the router, checks, equivalence

PNR_PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
PNR_SLOW_LIBS := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
PNR_FAST_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_FF_nldm_211120.lib.gz \
  INVBUF_RVT_FF_nldm_220122.lib.gz \
  OA_RVT_FF_nldm_211120.lib.gz \
  SIMPLE_RVT_FF_nldm_211120.lib.gz \
  SEQ_RVT_FF_nldm_220123.lib) $(SYNTH_MACRO_LIBS)
PNR_THREADS ?= 4
PNR_EQUIV_WALL ?= 3600

# Synthesize one unit for layout: output folder, SDC, file list, top, define, parameters
PNR_SYNTH_CMD = test -n "$(SYNTH_MACRO_LIBS)" || { echo "pnr: FAIL, no macro Liberty in $(ASAP7_LIB_DIR)"; exit 1; }; \
  rm -rf $1 && mkdir -p $1 && \
  /usr/bin/time -v $(SYNTH) tools/pnr_synth.tcl $1 $2 $3 $4 $5 $(or $6,-) $(PNR_THREADS) $(PNR_PLATFORM_DIR) \
    $(PNR_SLOW_LIBS) > $1/synth.log 2>&1 || \
  { tail -n 30 $1/synth.log; echo "pnr: FAIL, synthesis, log $1/synth.log"; exit 1; }; \
  cat $1/summary.txt

# Run the stock flow to the final report: work folder, config, top, netlist, SDC
# The synthesized files are copied in and marked old, so that make takes the netlist as it is.
pnr_results = $1/results/asap7/$2/base
PNR_LAYOUT_CMD = rm -rf $1 && mkdir -p $(call pnr_results,$1,$3) && \
  cp $4 $(call pnr_results,$1,$3)/1_2_yosys.v && cp $5 $(call pnr_results,$1,$3)/1_2_yosys.sdc && \
  MAKEFLAGS= /usr/bin/time -v $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $2) \
    WORK_HOME=$(abspath $1) PNR_TOP=$3 PNR_NETLIST=$(abspath $4) PNR_SDC=$(abspath $5) \
    OPENROAD_EXE=$(shell command -v $(ROUTER)) NUM_CORES=$(PNR_THREADS) \
    -o $(abspath $(call pnr_results,$1,$3))/1_2_yosys.v -o $(abspath $(call pnr_results,$1,$3))/1_2_yosys.sdc \
    $(abspath $1)/logs/asap7/$3/base/6_report.log > $1/flow.log 2>&1 || \
  { tail -n 30 $1/flow.log; echo "pnr: FAIL, layout, log $1/flow.log"; exit 1; }; \
  grep -h "Maximum resident\|Elapsed (wall" $1/flow.log

# Check the routed design: results folder, SDC, output file, whose last line is PASS or FAIL
PNR_CHECK_CMD = PNR_RESULTS=$1 PNR_SDC=$2 PNR_CHECK=$3 \
  PNR_SLOW_LIBS="$(PNR_SLOW_LIBS)" PNR_FAST_LIBS="$(PNR_FAST_LIBS)" \
  $(ROUTER) -threads $(PNR_THREADS) -exit tools/pnr_check.tcl > $3.log 2>&1 && \
  tail -n 1 $3 | grep -qx PASS || { tail -n 20 $3.log; echo "pnr: FAIL, checks, log $3.log"; false; }

# Prove the routed netlist equal to the RTL: work folder, top, synthesis folder, routed netlist
PNR_EQUIV_CMD = tools/pnr_equiv.sh $(EQUIV) $1 $2 $3 $4 $(PNR_THREADS) $(PNR_EQUIV_WALL) $(PNR_SLOW_LIBS)
