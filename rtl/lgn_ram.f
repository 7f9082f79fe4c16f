rtl/macros/fakeram_model.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_model.sv
rtl/macros/fakeregfile_32x46.sv
rtl/lgn_ram_macro.sv
rtl/lgn_ram_sp.sv
rtl/lgn_ram_1r1w.sv
