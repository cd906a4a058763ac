-f rtl/vhq_ram.f
rtl/vhq_qtab_fifo.sv
rtl/vhq_qtab_errmux.sv
rtl/vhq_qtab_tracker.sv
rtl/vhq_qtab_store.sv
rtl/vhq_qtab_event.sv
rtl/vhq_qtab_indirect.sv
rtl/vhq_qtab.sv
