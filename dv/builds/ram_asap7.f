-f rtl/bsn_common_asap7.f
dv/tech/fakeregfile_32x46.sv
dv/tech/fakeregfile_64x64.sv
dv/tech/fakeregfile_128x64.sv
dv/tb/bsn_ram_check.sv
dv/tb/bsn_ram_asap7_tb.sv
--top-module bsn_ram_asap7_tb
