# Tool commands

# Simulator
SIM := poppy sim
SIM_FLAGS :=

# Run one simulation: file list, top, seed, parameter overrides (NAME=VALUE ...), plusargs,
# and the module whose flops start from random values (none when empty)
SIM_CMD = $(SIM) $(SIM_FLAGS) -F $1 --top $2 --seed $3 $(addprefix -G,$4) $5 \
  $(if $6,--two-state=random:$3 --two-state-module $6)

# Refuse latches, loops, undriven and multiply driven nets, also in logic that drives no output
ELAB := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches --portable

# Elaborate one top: file list, top
ELAB_CMD = $(ELAB) $(ELAB_FLAGS) --top $2 -F $1

# Synthesis, router and equivalence checker
SYNTH := gatesyn
ROUTER := laypnr
EQUIV := eqcheck
