# =============================================================================
# wheel_return.sby
# Timing wheel returns only filed nodes, after their due slot
# =============================================================================
# Bounded proof of depth 32 from reset, with two subscribers and one group
# (five nodes) on a wheel of two slots, so a node filed up to seven slots
# ahead goes round the wheel again. The time of day moves at most one slot
# every 7 cycles, which reaches slot 4 within the depth. A committed filing
# marked to return at once is due in the slot before the current one. The
# RAMs are the behavioural model of formal/common. That no node is lost is
# not proved, because the depth does not reach the end of a late slot. No
# forward step of the time of day is driven (tod_step and file_stale low).

[options]
mode bmc
depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang --top vhq_shaper_wheel_fv vhq_pkg.sv vhq_ram_pkg.sv vhq_ram_1r1w_fv.sv vhq_shaper_pkg.sv vhq_shaper_wheel.sv vhq_shaper_wheel_fv.sv
hierarchy -top vhq_shaper_wheel_fv
proc
flatten
opt_clean

[files]
rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
formal/common/vhq_ram_1r1w_fv.sv
rtl/vhq_shaper_pkg.sv
rtl/vhq_shaper_wheel.sv
formal/shaper/vhq_shaper_wheel_fv.sv
