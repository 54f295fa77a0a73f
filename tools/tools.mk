# commands of the synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# elab: the synthesis tool reads the whole design as chip RTL and refuses
# latches, combinational loops, undriven and multiply driven nets; a read that can
# pass the end of its array (SV-276) fails the target too
ARRAY_END_CHECK = { ! grep '\[SV-276\]' $(1) || { echo "reads that can pass the end of an array"; false; }; }
ELAB_CMD = mkdir -p build && $(GATESYN) lint --top klt_top --rules chip --no-latches --portable -f rtl/klt.f 2>&1 | tee build/elab.log; test $${PIPESTATUS[0]} = 0 && $(call ARRAY_END_CHECK,build/elab.log)

# sim: one testbench under the second simulator, for files FILES and top TOP
POPPY_SIM = $(POPPY) sim

# test SIM=poppy: the same testbenches built by the simulator's command that takes
# Verilator's options, in a build folder of their own
SIM_COMMAND_poppy = $(POPPY) verilate
SIM_BUILD_poppy := build/poppy

# mutants: planted faults are built and run by this simulator
MUTANT_SIM := poppy

# synth: full-size synthesis with the register-file tiles, reports in build/synth
SYNTH_THREADS ?= 4
SYNTH_BLACKBOX ?=
SYNTH_CMD = mkdir -p build/synth && SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl build/synth $(SYNTH_BLACKBOX) 2>&1 | tee build/synth/synth.log; test $${PIPESTATUS[0]} = 0 && $(call ARRAY_END_CHECK,build/synth/synth.log) && python3 tools/synth_report.py build/synth

# synth-unit: one unit alone with its default parameters, results in build/synth_UNIT
SYNTH_UNIT_CMD = mkdir -p build/synth_$(UNIT) && SYNTH_TOP=$(UNIT) SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl build/synth_$(UNIT) 2>&1 | tee build/synth_$(UNIT)/synth.log; test $${PIPESTATUS[0]} = 0

# formal: the proof harness testbenches under the second simulator
FORMAL_TWIN_SIM = $(POPPY) sim --seed $(SEED)
