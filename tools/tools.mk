# commands of the synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# elab: the synthesis tool reads the whole design as chip RTL and refuses
# latches, combinational loops, undriven and multiply driven nets
ELAB_CMD = $(GATESYN) lint --top klt_top --rules chip --no-latches --portable -f rtl/klt.f

# sim: one testbench under the second simulator, for files FILES and top TOP
POPPY_SIM = $(POPPY) sim
