# =============================================================================
# units.mk
# Units laid out by make pnr and their parameters
# =============================================================================

# Every unit instance of vhq_top at the reduced size (NUM_SUBS=128,
# NUM_HEAPS=2), with the parameters vhq_top gives it there. Both heap
# engines are the same logic but for their ENGINE number, so engine 0 stands
# for both.

PNR_UNITS := rst_sync errlog mode_regs csr ind_route integ_repeat head_merge \
             reconf_charge mode_route mode_move reconf_bind head_mirror \
             integ_audit integ_walk integ_loc integ_rebuild integ reconf \
             stats csel qtab shaper gate dwrr heap port

# -----------------------------------------------------------------------------
# Sizes at NUM_SUBS=128 NUM_HEAPS=2
# -----------------------------------------------------------------------------

PNR_SUBS         := 128
PNR_HEAPS        := 2
PNR_PORTS        := 16
PNR_GROUPS_PORT  := 16
PNR_GROUPS       := 256
PNR_HEAP_LEVELS  := 5
PNR_HEAP_ENTRIES := 341

# -----------------------------------------------------------------------------
# Parameters per unit
# -----------------------------------------------------------------------------

rst_sync_PNR_PARAMS      :=
errlog_PNR_PARAMS        :=
integ_repeat_PNR_PARAMS  :=
ind_route_PNR_PARAMS     := IND_TAG_W=4
csr_PNR_PARAMS           := IND_TAG_W=4 IND_DROP_W=4 NUM_HEAPS=$(PNR_HEAPS)
head_merge_PNR_PARAMS    := NUM_HEAPS=$(PNR_HEAPS)
reconf_charge_PNR_PARAMS := NUM_SUBS=$(PNR_SUBS)
head_mirror_PNR_PARAMS   := NUM_SUBS=$(PNR_SUBS)
qtab_PNR_PARAMS          := NUM_SUBS=$(PNR_SUBS)
stats_PNR_PARAMS         := NUM_SUBS=$(PNR_SUBS)
gate_PNR_PARAMS          := NUM_PORTS=$(PNR_PORTS)
csel_PNR_PARAMS          := NUM_SUBS=$(PNR_SUBS) NUM_PORTS=$(PNR_PORTS)
integ_loc_PNR_PARAMS     := NUM_SUBS=$(PNR_SUBS) NUM_PORTS=$(PNR_PORTS)
integ_audit_PNR_PARAMS   := NUM_SUBS=$(PNR_SUBS) NUM_HEAPS=$(PNR_HEAPS)
dwrr_PNR_PARAMS          := NUM_SUBS=$(PNR_SUBS) NUM_GROUPS=$(PNR_GROUPS)
shaper_PNR_PARAMS        := NUM_SUBS=$(PNR_SUBS) NUM_GROUPS=$(PNR_GROUPS)
integ_walk_PNR_PARAMS    := NUM_SUBS=$(PNR_SUBS) NUM_GROUPS=$(PNR_GROUPS)
mode_move_PNR_PARAMS     := NUM_GROUPS=$(PNR_GROUPS) NUM_SUBS=$(PNR_SUBS)
integ_rebuild_PNR_PARAMS := NUM_SUBS=$(PNR_SUBS) NUM_GROUPS=$(PNR_GROUPS) NUM_HEAPS=$(PNR_HEAPS)
mode_route_PNR_PARAMS    := NUM_GROUPS=$(PNR_GROUPS) NUM_HEAPS=$(PNR_HEAPS) HEAP_ENTRIES=$(PNR_HEAP_ENTRIES)
reconf_bind_PNR_PARAMS   := NUM_GROUPS=$(PNR_GROUPS) NUM_HEAPS=$(PNR_HEAPS) HEAP_ENTRIES=$(PNR_HEAP_ENTRIES)
mode_regs_PNR_PARAMS     := NUM_GROUPS=$(PNR_GROUPS) NUM_HEAPS=$(PNR_HEAPS) HEAP_ENTRIES=$(PNR_HEAP_ENTRIES)
heap_PNR_PARAMS          := NUM_SUBS=$(PNR_SUBS) HEAP_LEVELS=$(PNR_HEAP_LEVELS) ENGINE=0
port_PNR_PARAMS          := NUM_PORTS=$(PNR_PORTS) GROUPS_PER_PORT=$(PNR_GROUPS_PORT) GATES_EN=1
integ_PNR_PARAMS         := NUM_SUBS=$(PNR_SUBS) NUM_PORTS=$(PNR_PORTS) GROUPS_PER_PORT=$(PNR_GROUPS_PORT)
reconf_PNR_PARAMS        := NUM_SUBS=$(PNR_SUBS) NUM_PORTS=$(PNR_PORTS) GROUPS_PER_PORT=$(PNR_GROUPS_PORT)

# Module of each unit
$(foreach u,$(PNR_UNITS),$(eval $(u)_PNR_TOP := vhq_$(u)))
