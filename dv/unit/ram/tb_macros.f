+define+EDG_ASAP7_MACROS
syn/macro_models/fakeram7_2048x39.sv
syn/macro_models/fakeram7_256x256.sv
syn/macro_models/fakeram7_256x32.sv
syn/macro_models/fakeram7_64x256.sv
syn/macro_models/fakeregfile_32x46.sv
syn/macro_models/fakeregfile_64x64.sv
rtl/common/edg_ram_asap7_pkg.sv
rtl/common/edg_ram_1rw_asap7.sv
rtl/common/edg_ram_1r1w_asap7.sv
rtl/common/edg_ram_1rw.sv
rtl/common/edg_ram_1r1w.sv
dv/unit/ram/tb_edg_ram.sv
