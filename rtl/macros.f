${BSP_ROOT}/rtl/macros/bsp_fakeram_model.sv
${BSP_ROOT}/rtl/macros/bsp_fakeregfile_model.sv
${BSP_ROOT}/rtl/macros/fakeram7_256x256.sv
${BSP_ROOT}/rtl/macros/fakeram7_64x256.sv
${BSP_ROOT}/rtl/macros/fakeram7_128x64.sv
${BSP_ROOT}/rtl/macros/fakeram7_256x32.sv
${BSP_ROOT}/rtl/macros/fakeram7_256x34.sv
${BSP_ROOT}/rtl/macros/fakeram7_2048x39.sv
${BSP_ROOT}/rtl/macros/fakeregfile_128x64.sv
${BSP_ROOT}/rtl/macros/fakeregfile_64x64.sv
${BSP_ROOT}/rtl/macros/fakeregfile_32x46.sv
