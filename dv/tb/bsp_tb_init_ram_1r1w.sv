// Random contents of a two-port flop RAM

module bsp_tb_init_ram_1r1w #(
    parameter int unsigned Bits  = 32,
    parameter int unsigned Words = 256
) ();

  `BSP_TB_INIT_FILL(bsp_ram_1r1w.g_flops.mem_q)

endmodule
