# =============================================================================
# synth.mk
# Synthesis targets for the full design and single units
# =============================================================================

SYNTH_SCRIPT := tools/synth.tcl
SYNTH_SDC    := syn/vhq_top.sdc

UNIT     ?=
FLIST    ?=
PARAMS   ?=
TRADEOFF ?=

.PHONY: synth synth-unit

# -----------------------------------------------------------------------------
# One run: UNIT FLIST PARAMS TRADEOFF
# -----------------------------------------------------------------------------
# TRADEOFF=k frees the period to find the shortest one the unit reaches, with
# outputs in $(BUILD)/synth/<unit>-free/. A run whose estimated WNS is
# negative fails.

synth_dir = $(BUILD)/synth/$(1)$(if $(2),-free)

define SYNTH_RUN
	@test -n "$(1)" -a -n "$(2)" || { echo "synth: set UNIT and FLIST"; exit 1; }
	@mkdir -p $(call synth_dir,$(1),$(4))
	@echo "synth: $(strip $(1) $(3))"
	@$(SYN) $(SYNTH_SCRIPT) -top $(1) -f $(2) -sdc $(SYNTH_SDC) -out $(call synth_dir,$(1),$(4)) \
	  $(addprefix -param ,$(3)) $(if $(4),-tradeoff $(4)) -threads $(SYN_THREADS) \
	  > $(call synth_dir,$(1),$(4))/synth.log 2>&1 \
	  || { tail -20 $(call synth_dir,$(1),$(4))/synth.log; exit 1; }
	@cat $(call synth_dir,$(1),$(4))/summary.txt $(call synth_dir,$(1),$(4))/units.rpt
	@awk '$$1 == "wns_estimate" && $$2 < 0 { exit 1 }' $(call synth_dir,$(1),$(4))/summary.txt \
	  || { echo "synth: $(1) misses the clock"; exit 1; }
endef

# -----------------------------------------------------------------------------
# Full-size top
# -----------------------------------------------------------------------------

synth:
	$(call SYNTH_RUN,$(TOP),$(TOP_F),,)

# -----------------------------------------------------------------------------
# One unit: make synth-unit UNIT=vhq_qtab FLIST=rtl/vhq_qtab.f PARAMS="NUM_SUBS=2048"
# -----------------------------------------------------------------------------

synth-unit:
	$(call SYNTH_RUN,$(UNIT),$(FLIST),$(PARAMS),$(TRADEOFF))
