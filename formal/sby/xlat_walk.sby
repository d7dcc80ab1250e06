[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 28

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DBSP_SMALL -DSYNTHESIS -I . bsp_pkg.sv bsp_ram_pkg.sv bsp_fifo.sv bsp_ram_1r1w.sv bsp_macro_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bsp_fakeregfile_model.sv bsp_xlat_pkg.sv bsp_xlat_regs.sv bsp_xlat_inv.sv bsp_xlat_leaf.sv bsp_xlat_lookup.sv bsp_xlat_assoc.sv bsp_xlat_walk.sv bsp_xlat.sv bsp_xlat_walk_props.sv --top bsp_xlat
prep -top bsp_xlat

[files]
../../rtl/include/bsp_assert.svh
../../rtl/pkg/bsp_pkg.sv
../../rtl/common/bsp_ram_pkg.sv
../../rtl/common/bsp_fifo.sv
../../rtl/common/bsp_ram_1r1w.sv
../../rtl/common/bsp_macro_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/bsp_fakeregfile_model.sv
../../rtl/xlat/bsp_xlat_pkg.sv
../../rtl/xlat/bsp_xlat_regs.sv
../../rtl/xlat/bsp_xlat_inv.sv
../../rtl/xlat/bsp_xlat_leaf.sv
../../rtl/xlat/bsp_xlat_lookup.sv
../../rtl/xlat/bsp_xlat_assoc.sv
../../rtl/xlat/bsp_xlat_walk.sv
../../rtl/xlat/bsp_xlat.sv
bsp_xlat_walk_props.sv
