[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top vhq_gate_fit_fv vhq_pkg.sv vhq_gate_pkg.sv vhq_gate_fit.sv vhq_gate_fit_fv.sv
prep -top vhq_gate_fit_fv
async2sync
setundef -anyseq

[files]
rtl/vhq_pkg.sv
rtl/vhq_gate_pkg.sv
rtl/vhq_gate_fit.sv
formal/gate/vhq_gate_fit_fv.sv
