# Gate-level simulation with the ASAP7 cell models

# Functional models of the cells that synthesis uses; only the typical-corner files exist, and
# without timing every corner behaves alike
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(addprefix $(GATE_CELL_DIR)/, \
  asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  empty.v)

# Run a netlist in four states from X, with specify blocks off: file list, netlist, top, seed,
# plusargs
GATE_SIM_CMD = $(SIM) $(SIM_FLAGS) -nospecify -F $1 $2 $(GATE_CELL_MODELS) --top $3 --seed $4 $5
