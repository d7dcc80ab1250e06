// Random contents of a single-port macro model

module bsp_tb_init_fakeram #(
    parameter int unsigned Bits  = 32,
    parameter int unsigned Words = 256
) ();

  import bsp_tb_init_pkg::*;

  localparam int unsigned Chunks = (Bits + 63) / 64;

  if (Words > 0) begin : g_fill
    initial begin
      logic [63:0] state;
      logic [Chunks*64-1:0] word;
      if (enabled()) begin
        state = start($sformatf("%m"));
        for (int unsigned w = 0; w < Words; w++) begin
          for (int unsigned c = 0; c < Chunks; c++) begin
            state = mix(state);
            word[c*64+:64] = state;
          end
          bsp_fakeram_model.mem_q[w] <= word[Bits-1:0];
        end
      end
    end
  end

endmodule
