+incdir+${BSP_ROOT}/rtl/include
${BSP_ROOT}/rtl/pkg/bsp_pkg.sv
${BSP_ROOT}/rtl/common/bsp_ram_pkg.sv
${BSP_ROOT}/rtl/common/bsp_fifo.sv
${BSP_ROOT}/rtl/common/bsp_macro_1r1w.sv
${BSP_ROOT}/rtl/common/bsp_ram_1r1w.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_pkg.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_regs.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_inv.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_assoc.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_leaf.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_walk.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_lookup.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat.sv
${BSP_ROOT}/dv/unit/xlat/xlat_model_pkg.sv
${BSP_ROOT}/dv/unit/xlat/tb_xlat.sv
