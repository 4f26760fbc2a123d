# Team tool commands. Everything outside tools/ refers to these variables
# as the simulator, synthesis and the equivalence check.

# simulator: compile and run in one call
DGN_SIM ?= poppy sim
# random two-state start of the design under test, seed appended by the runner
DGN_SIM_RANDOM_INIT ?= --two-state=random:SEED --two-state-module dgn_top
# the same for the unit under a unit testbench, MODULE named by the runner
DGN_SIM_RANDOM_UNIT ?= --two-state=random:SEED --two-state-module MODULE
# lint options that keep the simulator's reading strict
DGN_SIM_LINT ?= poppy sim --lint-only -Wall

# elaboration check: latches, combinational loops, undriven and multiply driven nets
DGN_ELAB ?= gatesyn lint --rules chip --no-latches

# synthesis
DGN_SYNTH ?= gatesyn

export DGN_SIM
export DGN_SIM_RANDOM_INIT
export DGN_SIM_RANDOM_UNIT
