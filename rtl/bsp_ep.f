+incdir+${BSP_ROOT}/rtl/include
${BSP_ROOT}/rtl/pkg/bsp_pkg.sv
${BSP_ROOT}/rtl/common/bsp_fifo.sv
${BSP_ROOT}/rtl/common/bsp_rst_sync.sv
${BSP_ROOT}/rtl/common/bsp_ram_1p.sv
${BSP_ROOT}/rtl/common/bsp_ram_1r1w.sv
${BSP_ROOT}/rtl/common/bsp_macro_1p.sv
${BSP_ROOT}/rtl/common/bsp_macro_1r1w.sv
${BSP_ROOT}/rtl/regs/bsp_regs.sv
${BSP_ROOT}/rtl/queue/bsp_queue.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat.sv
${BSP_ROOT}/rtl/sched/bsp_sched.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl.sv
${BSP_ROOT}/rtl/wr/bsp_wr.sv
${BSP_ROOT}/rtl/msix/bsp_msix.sv
${BSP_ROOT}/rtl/func/bsp_func.sv
${BSP_ROOT}/rtl/top/bsp_ep.sv
