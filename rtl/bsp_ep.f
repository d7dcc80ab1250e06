+incdir+${BSP_ROOT}/rtl/include
${BSP_ROOT}/rtl/pkg/bsp_pkg.sv
${BSP_ROOT}/rtl/common/bsp_ram_pkg.sv
${BSP_ROOT}/rtl/queue/bsp_queue_pkg.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_pkg.sv
${BSP_ROOT}/rtl/sched/bsp_sched_pkg.sv
${BSP_ROOT}/rtl/cpl/bsp_cpl_pkg.sv
${BSP_ROOT}/rtl/common/bsp_fifo.sv
${BSP_ROOT}/rtl/common/bsp_rst_sync.sv
${BSP_ROOT}/rtl/common/bsp_ram_1p.sv
${BSP_ROOT}/rtl/common/bsp_ram_1r1w.sv
${BSP_ROOT}/rtl/common/bsp_macro_1p.sv
${BSP_ROOT}/rtl/common/bsp_macro_1r1w.sv
${BSP_ROOT}/rtl/common/bsp_rr_arb.sv
${BSP_ROOT}/rtl/regs/bsp_regs.sv
${BSP_ROOT}/rtl/queue/bsp_queue_pick.sv
${BSP_ROOT}/rtl/queue/bsp_queue_op.sv
${BSP_ROOT}/rtl/queue/bsp_queue_flags.sv
${BSP_ROOT}/rtl/queue/bsp_queue_state.sv
${BSP_ROOT}/rtl/queue/bsp_queue_slots.sv
${BSP_ROOT}/rtl/queue/bsp_queue_fetch.sv
${BSP_ROOT}/rtl/queue/bsp_queue_track.sv
${BSP_ROOT}/rtl/queue/bsp_queue_handoff.sv
${BSP_ROOT}/rtl/queue/bsp_queue_retire.sv
${BSP_ROOT}/rtl/queue/bsp_queue.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_regs.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_inv.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_assoc.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_leaf.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_walk.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat_lookup.sv
${BSP_ROOT}/rtl/xlat/bsp_xlat.sv
${BSP_ROOT}/rtl/sched/bsp_sched_queue.sv
${BSP_ROOT}/rtl/sched/bsp_sched_cfg.sv
${BSP_ROOT}/rtl/sched/bsp_sched_quota.sv
${BSP_ROOT}/rtl/sched/bsp_sched_drr.sv
${BSP_ROOT}/rtl/sched/bsp_sched_ctx_pass.sv
${BSP_ROOT}/rtl/sched/bsp_sched_ctx_out.sv
${BSP_ROOT}/rtl/sched/bsp_sched_ctx.sv
${BSP_ROOT}/rtl/sched/bsp_sched_rq.sv
${BSP_ROOT}/rtl/sched/bsp_sched.sv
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
${BSP_ROOT}/rtl/wr/bsp_wr.sv
${BSP_ROOT}/rtl/msix/bsp_msix_table.sv
${BSP_ROOT}/rtl/msix/bsp_msix_event.sv
${BSP_ROOT}/rtl/msix/bsp_msix_msg.sv
${BSP_ROOT}/rtl/msix/bsp_msix.sv
${BSP_ROOT}/rtl/func/bsp_func_log.sv
${BSP_ROOT}/rtl/func/bsp_func.sv
${BSP_ROOT}/rtl/top/bsp_ep.sv
