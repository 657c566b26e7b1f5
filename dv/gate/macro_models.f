syn/macro_models/fakeram7_2048x39.sv
syn/macro_models/fakeram7_256x256.sv
syn/macro_models/fakeram7_256x32.sv
syn/macro_models/fakeram7_64x256.sv
syn/macro_models/fakeregfile_32x46.sv
syn/macro_models/fakeregfile_64x64.sv
