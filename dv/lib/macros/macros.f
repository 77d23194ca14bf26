dv/lib/macros/vtr_model_fakeram.sv
dv/lib/macros/vtr_model_fakeregfile.sv
dv/lib/macros/fakeram7_64x21.sv
dv/lib/macros/fakeram7_64x25.sv
dv/lib/macros/fakeram7_64x28.sv
dv/lib/macros/fakeram7_64x256.sv
dv/lib/macros/fakeram7_128x64.sv
dv/lib/macros/fakeram7_256x32.sv
dv/lib/macros/fakeram7_256x34.sv
dv/lib/macros/fakeram7_256x256.sv
dv/lib/macros/fakeram7_2048x39.sv
dv/lib/macros/fakeregfile_32x46.sv
dv/lib/macros/fakeregfile_64x64.sv
dv/lib/macros/fakeregfile_128x64.sv
