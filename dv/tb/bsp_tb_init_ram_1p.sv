// Random contents of a single-port flop RAM

module bsp_tb_init_ram_1p #(
    parameter int unsigned Bits  = 32,
    parameter int unsigned Words = 256
) ();

  `BSP_TB_INIT_FILL(bsp_ram_1p.g_flops.mem_q)

endmodule
