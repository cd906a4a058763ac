# =============================================================================
# equiv.mk
# Equivalence checks and netlist simulation for make pnr
# =============================================================================

EQ_THREADS ?= 3
EQ_WALL    ?= 3600

.PHONY: netsim netsim-test netsim-reset

# -----------------------------------------------------------------------------
# Routed netlist of a unit against its RTL: make equiv-<unit>
# -----------------------------------------------------------------------------
# The unit, its module and parameters come from the layout's unit list
# (PNR_UNITS, <unit>_PNR_TOP, <unit>_PNR_PARAMS). Its synthesis writes the
# stages that guide eqcheck into $(BUILD)/pnr/<unit>/synth/stages.

pnr_unit_dir = $(BUILD)/pnr/$(1)
eq_netlist   = $(call pnr_unit_dir,$(1))/results/asap7/$($(1)_PNR_TOP)/base/6_final.v
eq_synth     = $(call pnr_unit_dir,$(1))/synth

equiv-%:
	@test -n "$($*_PNR_TOP)" || { echo "equiv: $* is no unit of the layout"; exit 1; }
	@mkdir -p $(BUILD)/equiv
	@start=$$(date +%s); \
	r=$$(EQ_WALL=$(EQ_WALL) EQ_THREADS=$(EQ_THREADS) tools/equiv.sh $(BUILD)/equiv/$* $($*_PNR_TOP) \
	  $(TOP_F) $(or $(EQ_NETLIST),$(call eq_netlist,$*)) $(call eq_synth,$*)/stages \
	  "$($*_PNR_PARAMS)" $(call eq_synth,$*)/$($*_PNR_TOP).v); \
	echo "$$r" > $(BUILD)/equiv/$*.result; \
	printf '%-40s %-30s %6d s\n' "equivalence: $*" "$$r" $$(( $$(date +%s) - start )); \
	case "$$r" in PASS*) ;; *) exit 1;; esac

# -----------------------------------------------------------------------------
# Netlist simulation of the top at the reduced size: make netsim
# -----------------------------------------------------------------------------
# vhq_top is synthesized at NUM_SUBS=128 NUM_HEAPS=2. The netlist runs from
# unknown values in the simulator with the kit's cell models and the
# project's register-file models: the reset check, then one top-level test.

NETSIM_PARAMS := NUM_SUBS=128 NUM_HEAPS=2
NETSIM_TEST   ?= smoke
NETSIM_DIR     = $(BUILD)/netsim
NETSIM_NET     = $(NETSIM_DIR)/synth/$(TOP).v
NETSIM_WALL   ?= 7200

$(NETSIM_NET): $(wildcard rtl/*.sv rtl/*.f) $(SYNTH_SCRIPT) $(SYNTH_SDC)
	@mkdir -p $(NETSIM_DIR)/synth
	@echo "netsim: synthesis of $(TOP) at $(NETSIM_PARAMS)"
	@$(SYN) $(SYNTH_SCRIPT) -top $(TOP) -f $(TOP_F) -sdc $(SYNTH_SDC) -out $(NETSIM_DIR)/synth \
	  $(addprefix -param ,$(NETSIM_PARAMS)) -threads $(EQ_THREADS) \
	  > $(NETSIM_DIR)/synth/synth.log 2>&1 || { tail -20 $(NETSIM_DIR)/synth/synth.log; rm -f $@; exit 1; }

netsim-reset: $(NETSIM_NET)
	@tools/netsim.sh reset $(NETSIM_DIR) $(NETSIM_NET) $(NETSIM_WALL)

netsim-test: $(NETSIM_NET)
	@tools/netsim.sh test $(NETSIM_DIR) $(NETSIM_NET) $(NETSIM_WALL) $(NETSIM_TEST)

netsim:
	@status=0; \
	$(MAKE) --no-print-directory netsim-reset || status=1; \
	$(MAKE) --no-print-directory netsim-test || status=1; \
	exit $$status
