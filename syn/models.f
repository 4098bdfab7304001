syn/models/bnc_fakeram_model.sv
syn/models/bnc_fakeregfile_model.sv
syn/models/fakeram7_128x64.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_64x256.sv
syn/models/fakeram_256x128.sv
syn/models/fakeram_256x64.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeregfile_64x64.sv
