# Tool commands for simulation, synthesis, layout and equivalence

# Simulator
SIM := poppy sim
SIM_SEED := --seed
SIM_ELAB := poppy elab
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# Structural check of the whole design
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)

# Synthesis, layout and equivalence
SYNTH := gatesyn
PNR_EXE := laypnr
EQUIV := eqcheck
