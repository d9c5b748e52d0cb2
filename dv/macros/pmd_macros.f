// Simulation models of the ASAP7 memory macros
dv/macros/pmd_fakeram_model.sv
dv/macros/pmd_fakeregfile_model.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_64x28.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram_32x46.sv
dv/macros/fakeram_512x8.sv
dv/macros/fakeram_64x20.sv
dv/macros/fakeram_64x22.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
