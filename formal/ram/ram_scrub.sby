[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top vhq_ram_scrub_fv vhq_ram_pkg.sv vhq_secded_enc.sv vhq_secded_dec.sv vhq_ram_flops_fv.sv vhq_ram_array.sv vhq_ram_1r1w.sv vhq_ram_scrub_fv.sv
hierarchy -top vhq_ram_scrub_fv
proc
flatten
cutpoint vhq_ram_scrub_fv/w:*u_flops.fault
prep -top vhq_ram_scrub_fv
async2sync
setundef -anyseq

[files]
rtl/vhq_ram_pkg.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
formal/ram/vhq_ram_flops_fv.sv
formal/ram/vhq_ram_scrub_fv.sv
