${HWD_ROOT}/rtl/macros/fakeram7_256x256.sv
${HWD_ROOT}/rtl/macros/fakeregfile_128x64.sv
${HWD_ROOT}/rtl/macros/fakeregfile_64x64.sv
