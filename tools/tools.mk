# ============================================================================
# tools.mk : commands of the team's simulator, synthesis and equivalence
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
SIM_NAME        := poppy
SIM_RUN          = poppy sim --top $(1) --seed $(2) -timeout $(SIM_TIMEOUT_TICKS)
SIM_TIMEOUT_TICKS ?= 2000000000
SIM_RANDOM_INIT  = -initreg random:$(1)
SIM_CHECK        = poppy sim --lint-only --top $(1)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
ELAB_RUN         = gatesyn lint --top $(1) --rules chip --no-latches

# ----------------------------------------------------------------------------
# Synthesis, equivalence and layout
# ----------------------------------------------------------------------------
SYNTH_RUN        = gatesyn
EQUIV_RUN        = eqcheck
PNR_EXE         := laypnr
