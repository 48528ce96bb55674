+define+AZD_ASAP7_MACROS
-Irtl/include
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_128x64.v
syn/models/fakeram7_64x256.v
syn/models/fakeram7_256x256.v
syn/models/fakeram7_256x32.v
rtl/common/azd_ram_1r1w.v
rtl/common/azd_ram_1rw.v
dv/unit/ram_map/tb_ram_1r1w_check.sv
dv/unit/ram_map/tb_ram_1rw_check.sv
dv/unit/ram_map/tb.sv
