[tasks]
bmc
cover
ci

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 12
ci: mode bmc
ci: depth 10
ci: timeout 900

[engines]
bmc: smtbmc yices
cover: smtbmc yices
ci: smtbmc bitwuzla

[script]
read_slang -DBSP_SMALL -DSYNTHESIS -I . bsp_pkg.sv bsp_ram_pkg.sv bsp_fifo.sv bsp_ram_1p.sv bsp_ram_1r1w.sv bsp_macro_1p.sv bsp_macro_1r1w.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bsp_fakeram_model.sv bsp_fakeregfile_model.sv bsp_cpl_pkg.sv bsp_cpl_pool.sv bsp_cpl_bank.sv bsp_cpl_lines.sv bsp_cpl_buffer.sv bsp_cpl_buffer_props.sv --top bsp_cpl_buffer
prep -top bsp_cpl_buffer

[files]
../../rtl/include/bsp_assert.svh
../../rtl/pkg/bsp_pkg.sv
../../rtl/common/bsp_ram_pkg.sv
../../rtl/common/bsp_fifo.sv
../../rtl/common/bsp_ram_1p.sv
../../rtl/common/bsp_ram_1r1w.sv
../../rtl/common/bsp_macro_1p.sv
../../rtl/common/bsp_macro_1r1w.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_256x34.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/bsp_fakeram_model.sv
../../rtl/macros/bsp_fakeregfile_model.sv
../../rtl/cpl/bsp_cpl_pkg.sv
../../rtl/cpl/bsp_cpl_pool.sv
../../rtl/cpl/bsp_cpl_bank.sv
../../rtl/cpl/bsp_cpl_lines.sv
../../rtl/cpl/bsp_cpl_buffer.sv
bsp_cpl_buffer_props.sv
