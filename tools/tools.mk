# Tool commands of the flow
#
# Every command that names the simulator, synthesis, layout or equivalence tool lives here, so
# the rest of the build can change tools by changing this file alone.

# Simulator: one run of one test, formatted by dv/run_tests.py
SIM_CMD = poppy sim --threads 1 -f {filelist} --top {top} --seed {seed} {options} {plusargs}

# Simulator options a test line can ask for with @name
export ERY_SIM_OPT_RANDOM_INIT = --two-state=random:{seed} --two-state-module ery_l1calo
export ERY_SIM_OPT_GL_RANDOM_INIT = --two-state=random:{seed} --two-state-module ery_l1global
export ERY_SIM_OPT_PRE_RANDOM_INIT = --two-state=random:{seed} --two-state-module ery_l1pre

# Design-rule read of the whole block: refuses latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches -f $(TOP_LIST)

# Synthesis of a top to a netlist at the slow corner: TOP, TOP_LIST, SDC, SYNTH_DIR, SYNTH_LIBS
SYNTH_CMD = gatesyn tools/synth.tcl $(TOP) $(TOP_LIST) $(SDC) $(SYNTH_DIR) $(IMPL_CORES) $(SYNTH_LIBS)

# Layout: the stock flow driven by the router
PNR_OPENROAD_EXE = /usr/local/bin/laypnr
PNR_CMD = tools/pnr_unit.sh

# Equivalence of a netlist with the RTL
EQ_CMD = tools/eq_unit.sh

# Equivalence of a mutant with the product at the ports of a cut
EQ_MUTANT_CMD = tools/eq_mutant.sh

# Netlist simulation from unknown state
GATE_SIM_CMD = tools/gate_sim.sh
