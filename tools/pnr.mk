# =============================================================================
# pnr.mk
# Synthesis and router commands of the layout flow
# =============================================================================

PNR_THREADS    ?= 4
PNR_SYNTH_OPTS ?=

# Stage output for equivalence checking, in the unit's synthesis folder
PNR_SYNTH_STAGES ?= -stages $(2)/stages

# The stock flow scripts run on laypnr in place of openroad
PNR_OPENROAD ?= $(shell command -v laypnr)

# -----------------------------------------------------------------------------
# Unit synthesis for layout: $(call PNR_SYN_RUN,module,folder,parameters)
# -----------------------------------------------------------------------------
# The same script as make synth-unit, at the reduced size, with the netlist
# written to <folder>/<module>.v.

PNR_SYN_RUN = $(SYN) $(SYNTH_SCRIPT) -top $(1) -f $(TOP_F) -sdc $(SYNTH_SDC) -out $(2) \
              $(addprefix -param ,$(3)) -threads $(PNR_THREADS) $(PNR_SYNTH_STAGES) $(PNR_SYNTH_OPTS) \
              > $(2)/synth.log 2>&1
