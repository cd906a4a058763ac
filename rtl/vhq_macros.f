rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_128x64.sv
