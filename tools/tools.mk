# Commands of the simulator, synthesis, router and equivalence checker.
# The Makefile calls only the variables below.

SIMULATOR      := poppy
SYNTHESIS      := gatesyn
ROUTER         := laypnr
EQUIVALENCE    := eqcheck

# Simulation: file lists, then top, seed and plusargs are appended.
SIM_CMD        = poppy sim --threads 1
SIM_SEED_OPT   = --seed
SIM_TOP_OPT    = --top
SIM_FILES_OPT  = -F
SIM_DEFINE_OPT = +define+
SIM_ELAB_OPT   = --lint-only
# Netlists run with the cell models' timing paths and checks off.
SIM_GATE_OPT   = -nospecify
# The named module runs in two states from a random start drawn from the seed.
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# Synthesis lint of each shipped build: no latch, loop, undriven or multiply driven net.
ELAB_CMD       = gatesyn lint --top kv_engine --rules chip --no-latches -F $(1)

# Full synthesis (make synth), run from $(SYN_DIR).
SYNTH_CMD      = gatesyn --top kv_engine --threads $(NPROC) --same-polarity
SYNTH_LIB_OPT  = --lib
SYNTH_SDC_OPT  = --sdc
SYNTH_OUT_OPT  = -o

# Equivalence of a netlist with its RTL
EQUIV_CMD      = eqcheck --config

# Equivalence of a mutant copy with the RTL, by synthesis of the copy at the
# product clock: gold file list, mutant file list, top and folder are appended.
MUTANT_PROOF_CMD = $(CURDIR)/tools/mutant_proof.sh --period $(BUDGET_PERIOD) --threads 2 \
  --wall 1800 --rss 4 $(foreach lib,$(ASAP7_SLOW_LIBS),--lib $(lib)) \
  $(foreach cell,$(ASAP7_DONT_USE),--dont-use '$(cell)')

# Place and route through the stock flow
ROUTER_EXE     = /usr/local/bin/laypnr

TOOL_VERSIONS  = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Commands that CI needs from this set
TOOL_COMMANDS  := poppy gatesyn eqcheck
