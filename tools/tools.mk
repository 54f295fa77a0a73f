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

# pnr: each unit of the reduced configuration alone, synthesized for layout with
# stages and reference kept for the equivalence check, then taken through the
# stock flow with the router in place of OpenROAD; results in build/layout/UNIT
LAYOUT_THREADS ?= 4
PNR_TIMEOUT ?= 5400
LAYOUT_SYNTH_CMD = mkdir -p build/layout/$(UNIT) && LAYOUT_TOP=$(UNIT) SYNTH_THREADS=$(LAYOUT_THREADS) $(GATESYN) tools/layout_synth.tcl build/layout/$(UNIT)/synth > build/layout/$(UNIT)/synth.log 2>&1
# the stock flow runs serially, since its makefile is not safe under -j or -k,
# so the flags of this make are not passed down
PNR_CMD = timeout $(PNR_TIMEOUT) env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f $$FLOW_HOME/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/layout/config.mk \
  LAYOUT_TOP=$(UNIT) LAYOUT_NETLIST=$(CURDIR)/build/layout/$(UNIT)/synth/net/$(UNIT).v \
  WORK_HOME=$(CURDIR)/build/layout/$(UNIT)/flow \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(LAYOUT_THREADS) \
  $(PNR_GOALS) > build/layout/$(UNIT)/flow.log 2>&1
# the stock flow's finish without the GDS merge, which no check reads;
# PNR_GDS=1 adds it
PNR_GDS ?= 0
PNR_BASE = $(CURDIR)/build/layout/$(UNIT)/flow/%/asap7/$(UNIT)/base
PNR_GOALS = $(subst %,logs,$(PNR_BASE))/6_report.log $(subst %,results,$(PNR_BASE))/6_final.v \
  $(if $(filter 1,$(PNR_GDS)),$(subst %,results,$(PNR_BASE))/6_final.gds) elapsed

# eqcheck: the synthesized and the routed netlist of one unit of the reduced
# configuration against its reference, with the macros compared at their pins
EQCHECK_BUDGET ?= 1800
EQCHECK_CMD = EQCHECK_THREADS=$(LAYOUT_THREADS) tools/eqcheck_unit.sh build/layout/$(UNIT) $(UNIT) $(EQCHECK_BUDGET) synth
EQCHECK_ROUTED_CMD = EQCHECK_THREADS=$(LAYOUT_THREADS) tools/eqcheck_unit.sh build/layout/$(UNIT) $(UNIT) $(EQCHECK_BUDGET) routed

# netsim: the reduced netlist with the kit's cell models and the macro models;
# a reset check from unknown state, then top-level tests through the C++ harness
NETSIM_NETLIST = build/layout/klt_top/synth/net/klt_top.v
NETSIM_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
NETSIM_MODELS = $(NETSIM_CELLS) -f rtl/common/macros/macros.f $(NETSIM_NETLIST)
NETSIM_RESET_CMD = $(POPPY) sim -nospecify +define+KLT_REDUCED rtl/pkg/klt_pkg.sv $(NETSIM_MODELS) \
  dv/netsim/tb_netsim_reset.sv --top tb_netsim_reset --seed $(SEED) > build/netsim/reset.log 2>&1
NETSIM_BUILD_CMD = $(POPPY) verilate --cc --exe --build -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --Mdir build/netsim/top -o $(CURDIR)/build/netsim/top/sim \
  -CFLAGS -O1 --top-module klt_top $(NETSIM_MODELS) \
  dv/top/tb_top.cpp dv/top/tb_top_wide.cpp dv/top/tb_top_wide_load.cpp dv/top/harness.cpp \
  dv/top/klt_host.cpp dv/model/klt_model.cpp \
  -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/top -CFLAGS -I$(CURDIR)/include \
  -CFLAGS -DKLT_REDUCED -CFLAGS -DKLT_NO_PROBE > build/netsim/build.log 2>&1
NETSIM_RUN = build/netsim/top/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
