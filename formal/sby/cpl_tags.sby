[tasks]
bmc
cover
ci

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 30
ci: mode bmc
ci: depth 18
ci: timeout 900

[engines]
bmc: smtbmc yices
cover: smtbmc yices
ci: smtbmc bitwuzla

[script]
read_slang -DBSP_SMALL -DSYNTHESIS -I . bsp_pkg.sv bsp_fifo.sv bsp_cpl_pkg.sv bsp_cpl_pool.sv bsp_cpl_tags.sv bsp_cpl_tags_props.sv --top bsp_cpl_tags
prep -top bsp_cpl_tags

[files]
../../rtl/include/bsp_assert.svh
../../rtl/pkg/bsp_pkg.sv
../../rtl/common/bsp_fifo.sv
../../rtl/cpl/bsp_cpl_pkg.sv
../../rtl/cpl/bsp_cpl_pool.sv
../../rtl/cpl/bsp_cpl_tags.sv
bsp_cpl_tags_props.sv
