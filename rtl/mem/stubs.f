rtl/mem/stubs/fakeram7_2048x39.sv
rtl/mem/stubs/fakeregfile_128x64.sv
