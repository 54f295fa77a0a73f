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

# synth: full-size synthesis with the register-file tiles, reports in build/synth
SYNTH_THREADS ?= 4
SYNTH_BLACKBOX ?=
SYNTH_CMD = mkdir -p build/synth && SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl build/synth $(SYNTH_BLACKBOX) 2>&1 | tee build/synth/synth.log; test $${PIPESTATUS[0]} = 0

# synth-unit: one unit alone with its default parameters, results in build/synth_UNIT
SYNTH_UNIT_CMD = mkdir -p build/synth_$(UNIT) && SYNTH_TOP=$(UNIT) SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl build/synth_$(UNIT) 2>&1 | tee build/synth_$(UNIT)/synth.log; test $${PIPESTATUS[0]} = 0

# formal: the proof harness testbenches under the second simulator
FORMAL_TWIN_SIM = $(POPPY) sim --seed $(SEED)
