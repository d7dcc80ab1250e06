[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DBSP_SMALL -DSYNTHESIS -I . bsp_pkg.sv bsp_xlat_pkg.sv bsp_xlat_inv.sv bsp_xlat_inv_props.sv --top bsp_xlat_inv
prep -top bsp_xlat_inv

[files]
../../rtl/include/bsp_assert.svh
../../rtl/pkg/bsp_pkg.sv
../../rtl/xlat/bsp_xlat_pkg.sv
../../rtl/xlat/bsp_xlat_inv.sv
bsp_xlat_inv_props.sv
