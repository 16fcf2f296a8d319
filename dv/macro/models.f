cmb_macro_repair_pkg.sv
cmb_macro_fault_pkg.sv
fakeram7_256x32.sv
fakeram7_2048x39.sv
fakeram7_256x256.sv
fakeregfile_128x64.sv
