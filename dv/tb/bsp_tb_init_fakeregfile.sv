// Random contents of a register-file macro model

module bsp_tb_init_fakeregfile #(
    parameter int unsigned Bits  = 32,
    parameter int unsigned Words = 256
) ();

  `BSP_TB_INIT_FILL(bsp_fakeregfile_model.mem_q)

endmodule
