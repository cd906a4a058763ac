-f rtl/vhq_ram.f
rtl/vhq_gate_pkg.sv
rtl/vhq_gate_window.sv
rtl/vhq_gate_resync.sv
rtl/vhq_gate_walk.sv
rtl/vhq_gate_fit.sv
rtl/vhq_gate.sv
