-f rtl/vhq_macros.f
rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_flops.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
rtl/vhq_gate_pkg.sv
rtl/vhq_gate_window.sv
rtl/vhq_gate_resync.sv
rtl/vhq_gate_walk.sv
rtl/vhq_gate_fit.sv
rtl/vhq_gate.sv
rtl/chk/vhq_gate_chk.sv
dv/gate/vhq_gate_bind.sv
dv/gate/vhq_gate_model_pkg.sv
dv/gate/tb_gate.sv
