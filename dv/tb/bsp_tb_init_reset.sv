// Reset edge for a random initial state

module bsp_tb_init_reset ();

  import bsp_tb_init_pkg::*;

  // Raise the reset for 1 ps, then drop it, because the reset starts low and the asynchronous
  // resets would otherwise act only at the first clock edge. Start the reset synchronizer
  // released, so that its output falls with the reset and clears the flops behind it.
  initial begin
    if (enabled()) begin
      bsp_tb_top.u_dut.u_rst_sync.sync_q = '1;
      bsp_tb_top.rst_n = 1'b1;
      #1 bsp_tb_top.rst_n = 1'b0;
    end
  end

endmodule
