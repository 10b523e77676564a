dv/macros/mrc_macro_sp_model.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeregfile_128x64.sv
