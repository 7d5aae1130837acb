# simulator
# the run, compile-only and option templates are filled in by scripts/run_tests.py
SIM_DEFAULT := poppy
# one thread a run, because the runner starts several runs at once, and a failing run
# ends at its 100th error, so that a fault that repeats every cycle meets no wall-clock limit
SIM_RUN := poppy sim --threads 1 --stop-after-errors 100 -f {files} --top {top} --seed {seed}
SIM_ELAB := poppy sim --lint-only -f {files} --top {top}
SIM_PARAM := -G{name}={value}
SIM_RANDINIT := --two-state=random:{seed} --two-state-module {module}
# compiled images kept in the runner's folder, keyed by the sources and parameters, so that the runs of one
# parameter set compile the engine once
SIM_CACHE := --cache {folder}

# synthesis lint
# chip rules refuse undriven and multiply driven nets and loops, --no-latches refuses latches
ELAB_LINT := gatesyn lint --rules chip --no-latches

# synthesis
SYNTH_SCRIPT := tools/synth.sh
SYNTH_THREADS ?= 8

# layout, for the OpenROAD flow's OPENROAD_EXE
PNR_EXE := laypnr

# equivalence of a netlist against the reference written at synthesis
EQUIV_EXE := eqcheck
EQUIV_SCRIPT := tools/equiv.sh
# one proof a kept unit of a hierarchical netlist, and the top above them
EQUIV_UNITS_SCRIPT := tools/equiv_units.py

# gate-level run from unknown values, with the cell models' timing left out
GATE_SIM := poppy sim -nospecify --timescale 1ns/1ps

TEAM_TOOLS := poppy gatesyn laypnr eqcheck
TOOL_VERSIONS := poppy --version; gatesyn --version; eqcheck --version; laypnr -version
