[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -D CHECK_COUNT --top vhq_qtab_tracker_fv vhq_pkg.sv vhq_qtab_tracker.sv vhq_qtab_tracker_fv.sv
prep -top vhq_qtab_tracker_fv
flatten
cutpoint vhq_qtab_tracker_fv/w:u_tracker.deadline_q
async2sync
setundef -anyseq

[files]
rtl/vhq_pkg.sv
rtl/vhq_qtab_tracker.sv
formal/qtab/vhq_qtab_tracker_fv.sv
