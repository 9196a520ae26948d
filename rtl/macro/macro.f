rtl/macro/fakeram7_64x28.sv
rtl/macro/fakeregfile_32x46.sv
