# Tool commands for the Makefile

# Simulator: compile and run one testbench in one call
SIM_RUN = poppy sim --threads 1
SIM_SEED = --seed
SIM_TOP = --top
SIM_PARAM = -G
SIM_DEFINE = -D
SIM_INCDIR = -I

# Build check alone, without a run: compiles and elaborates the testbench
SIM_BUILD_ONLY = --lint-only
export SIM_BUILD_ONLY

# Gate-level runs: cell timing checks off, and one time unit for the cells and the testbench
SIM_GATE_OPTS = -nospecify --timescale 1ns/1ps
export SIM_GATE_OPTS

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_RUN = gatesyn lint --rules chip --no-latches --check-all
ELAB_TOP = --top
ELAB_PARAM = -G
ELAB_INCDIR = -I

# Synthesis and layout
SYNTH_RUN = gatesyn
LAYOUT_EXE = /usr/local/bin/laypnr
EQUIV_RUN = eqcheck

# Random two-state start of the design under test, seeded by the test ({seed})
SIM_RAND_START = --two-state=random:{seed}
SIM_RAND_MODULE = --two-state-module
export SIM_RAND_START SIM_RAND_MODULE
