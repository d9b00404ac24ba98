rtl/mem/models/fakeram7_2048x39.sv
rtl/mem/models/fakeregfile_128x64.sv
