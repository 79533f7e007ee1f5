rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
