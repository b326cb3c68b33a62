# Synthesis, layout and equivalence commands

# Synthesis reads its settings from SYN_* in the environment
SYNTH_SCRIPT = $(SYNTH_RUN) tools/synth.tcl

# Layout runs the OpenROAD flow scripts on the router's own binary
LAYOUT_FLOW_VARS = OPENROAD_EXE=$(LAYOUT_EXE)

# Equivalence writes its reference from the RTL and proves the netlist against it
EQUIV_SCRIPT = tools/equiv.sh
