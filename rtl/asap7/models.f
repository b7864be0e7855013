+incdir+rtl
rtl/asap7/models/fakeram7_2048x39.sv
rtl/asap7/models/fakeregfile_128x64.sv
