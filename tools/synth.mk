# Synthesis of the whole design at the ASAP7 slow corner

ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))
SYNTH_THREADS ?= 3

# Synthesize one top: output folder, SDC, file list, top, define
SYNTH_CMD = test -n "$(SYNTH_MACRO_LIBS)" || { echo "synth: FAIL, no macro Liberty in $(ASAP7_LIB_DIR)"; exit 1; }; \
  mkdir -p $1 && rm -f $1/summary.txt && \
  $(SYNTH) tools/synth.tcl $1 $2 $3 $4 $5 $(SYNTH_THREADS) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) > $1/synth.log 2>&1 || \
  { tail -n 30 $1/synth.log; echo "synth: FAIL, log $1/synth.log"; exit 1; }; \
  cat $1/summary.txt && \
  { grep -h "\\[FLOW-040\\]" $1/synth.log | sed 's/^Note: \[FLOW-040\] /layout estimate: /' | grep . || \
    { echo "synth: FAIL, no layout estimate in $1/synth.log"; exit 1; }; }
