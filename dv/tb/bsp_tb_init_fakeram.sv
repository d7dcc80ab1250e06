// Random contents of a single-port macro model

module bsp_tb_init_fakeram #(
    parameter int unsigned Bits  = 32,
    parameter int unsigned Words = 256
) ();

  `BSP_TB_INIT_FILL(bsp_fakeram_model.mem_q)

endmodule
