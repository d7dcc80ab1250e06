+incdir+${BSP_ROOT}/rtl/include
${BSP_ROOT}/formal/sby/bsp_xlat_inv_sva.sv
${BSP_ROOT}/formal/sby/bsp_xlat_walk_sva.sv
${BSP_ROOT}/formal/sby/bsp_cpl_tags_sva.sv
${BSP_ROOT}/formal/sby/bsp_cpl_buffer_sva.sv
${BSP_ROOT}/formal/sby/bsp_cpl_sva.sv
