# =============================================================================
# dwrr_progress.sby
# Service of a waiting subscriber, four-subscriber engine
# =============================================================================
# Bounded proof of depth 28 from reset, with four committed subscribers in one
# group and quanta of at least one maximum frame. The RAMs are the model of
# formal/common, so the engine is ready one cycle after reset, and the cycles
# left hold three answered events besides the activations. The solver time
# doubles with every cycle past 28.

[options]
mode bmc
depth 28

[engines]
abc bmc3

[script]
read_slang --top vhq_dwrr_progress_fv vhq_pkg.sv vhq_ram_pkg.sv vhq_ram_1r1w_fv.sv vhq_dwrr_pkg.sv vhq_dwrr_free.sv vhq_dwrr_outq.sv vhq_dwrr_credit.sv vhq_dwrr_plan.sv vhq_dwrr_target.sv vhq_dwrr_wheel.sv vhq_dwrr_park.sv vhq_dwrr_report.sv vhq_dwrr_refile.sv vhq_dwrr_flush.sv vhq_dwrr.sv vhq_dwrr_progress_fv.sv
prep -top vhq_dwrr_progress_fv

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
formal/dwrr/vhq_dwrr_progress_fv.sv
