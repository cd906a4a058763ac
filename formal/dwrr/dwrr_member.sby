# =============================================================================
# dwrr_member.sby
# Single wheel membership of every subscriber, four-subscriber engine
# =============================================================================
# Bounded proof of depth 20 from reset, with four subscribers in one group.
# The RAMs are the behavioural model of formal/common (cleared at reset, no
# error correction), so the engine is ready four cycles after reset, and the
# 16 cycles left hold about three operations of six cycles.

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -G NUM_GROUPS=1 --top vhq_dwrr_formal vhq_pkg.sv vhq_ram_pkg.sv vhq_ram_1r1w_fv.sv vhq_dwrr_pkg.sv vhq_dwrr_free.sv vhq_dwrr_outq.sv vhq_dwrr_credit.sv vhq_dwrr_plan.sv vhq_dwrr_target.sv vhq_dwrr_wheel.sv vhq_dwrr_park.sv vhq_dwrr_report.sv vhq_dwrr_refile.sv vhq_dwrr_flush.sv vhq_dwrr.sv vhq_dwrr_formal.sv
hierarchy -top vhq_dwrr_formal
proc
flatten
opt_clean

[files]
rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
formal/common/vhq_ram_1r1w_fv.sv
rtl/vhq_dwrr_pkg.sv
rtl/vhq_dwrr_free.sv
rtl/vhq_dwrr_outq.sv
rtl/vhq_dwrr_credit.sv
rtl/vhq_dwrr_plan.sv
rtl/vhq_dwrr_target.sv
rtl/vhq_dwrr_wheel.sv
rtl/vhq_dwrr_park.sv
rtl/vhq_dwrr_report.sv
rtl/vhq_dwrr_refile.sv
rtl/vhq_dwrr_flush.sv
rtl/vhq_dwrr.sv
formal/dwrr/vhq_dwrr_formal.sv
