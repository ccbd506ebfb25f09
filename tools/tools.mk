# Tool commands for the Makefile

# Simulators: SIM picks one of the two wrappers below
SIM ?= poppy
SIM_poppy     := tools/sim_poppy.sh
SIM_verilator := tools/sim_verilator.sh
SIM_CMD        = $(SIM_$(SIM))

# Lint
VERILATOR ?= verilator
SLANG     ?= slang
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall
LINT_SLANG     = $(SLANG) --quiet -Werror

# Elaboration check, synthesis, layout and equivalence
ELAB_CMD  = tools/elab.sh
SYNTH_CMD = tools/synth.sh
PNR_CMD   = tools/pnr.sh
EQ_CMD    = tools/eqcheck.sh

# Gate-level simulation of the synthesized top
GATESIM_CMD = tools/gatesim.sh

# Threads of one synthesis run and of the gate-level simulator
export SYNTH_THREADS   ?= 1
export GATESIM_THREADS ?= 1

# Model checker
RUMUR ?= rumur
MODEL_CMD = tools/model.sh
