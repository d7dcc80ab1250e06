+incdir+${BSP_ROOT}/rtl/include
${BSP_ROOT}/rtl/pkg/bsp_pkg.sv
${BSP_ROOT}/rtl/common/bsp_ram_pkg.sv
${BSP_ROOT}/rtl/common/bsp_fifo.sv
${BSP_ROOT}/rtl/common/bsp_ram_1p.sv
${BSP_ROOT}/rtl/common/bsp_ram_1r1w.sv
${BSP_ROOT}/rtl/common/bsp_rr_arb.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_pkg.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_pool.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_tags.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_rx.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_bank.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_lines.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_buffer.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_sweep.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_ready.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_move.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_retire.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_purge.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_drain.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl.sv
${BSP_ROOT}/dv/unit/cpl/tb_cpl.sv
