[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DBSP_SMALL -DSYNTHESIS -I . bsp_pkg.sv bsp_ram_pkg.sv bsp_fifo.sv bsp_ram_1p.sv bsp_ram_1r1w.sv bsp_rr_arb.sv bsp_macro_1p.sv bsp_macro_1r1w.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bsp_fakeram_model.sv bsp_fakeregfile_model.sv bsp_cpl_pkg.sv bsp_cpl_pool.sv bsp_cpl_tags.sv bsp_cpl_rx.sv bsp_cpl_sweep.sv bsp_cpl_bank.sv bsp_cpl_lines.sv bsp_cpl_buffer.sv bsp_cpl_ready.sv bsp_cpl_move.sv bsp_cpl_retire.sv bsp_cpl_purge.sv bsp_cpl_drain.sv bsp_cpl.sv bsp_cpl_props.sv --top bsp_cpl
prep -top bsp_cpl

[files]
../../rtl/include/bsp_assert.svh
../../rtl/pkg/bsp_pkg.sv
../../rtl/common/bsp_ram_pkg.sv
../../rtl/common/bsp_fifo.sv
../../rtl/common/bsp_ram_1p.sv
../../rtl/common/bsp_ram_1r1w.sv
../../rtl/common/bsp_rr_arb.sv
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
../../rtl/cpl/bsp_cpl_tags.sv
../../rtl/cpl/bsp_cpl_rx.sv
../../rtl/cpl/bsp_cpl_sweep.sv
../../rtl/cpl/bsp_cpl_bank.sv
../../rtl/cpl/bsp_cpl_lines.sv
../../rtl/cpl/bsp_cpl_buffer.sv
../../rtl/cpl/bsp_cpl_ready.sv
../../rtl/cpl/bsp_cpl_move.sv
../../rtl/cpl/bsp_cpl_retire.sv
../../rtl/cpl/bsp_cpl_purge.sv
../../rtl/cpl/bsp_cpl_drain.sv
../../rtl/cpl/bsp_cpl.sv
bsp_cpl_props.sv
