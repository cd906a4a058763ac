[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D CHECK_MATCH --top vhq_qtab_tracker_fv vhq_pkg.sv vhq_qtab_tracker.sv vhq_qtab_tracker_fv.sv
prep -top vhq_qtab_tracker_fv
async2sync
setundef -anyseq

[files]
rtl/vhq_pkg.sv
rtl/vhq_qtab_tracker.sv
formal/qtab/vhq_qtab_tracker_fv.sv
