rtl/vhq_pkg.sv
rtl/vhq_stamp_pkg.sv
rtl/vhq_port_pkg.sv
rtl/vhq_tstamp.sv
rtl/vhq_port_select.sv
rtl/vhq_port_pace.sv
rtl/vhq_port_gate.sv
rtl/vhq_port_backlog.sv
rtl/vhq_port_update.sv
rtl/vhq_port_reselect.sv
rtl/vhq_port_recent.sv
rtl/vhq_port_table.sv
rtl/vhq_port_decide.sv
rtl/vhq_port_readout.sv
rtl/vhq_port.sv
