rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeregfile_128x64.sv
