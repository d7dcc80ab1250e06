// Random RAM contents

package bsp_tb_init_pkg;

  // Scramble only in a run with random initial state
  function automatic bit enabled();
    return $test$plusargs("verilator+rand+reset+2");
  endfunction

  // Step the generator
  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // Start from the instance path and the run's seed, so every RAM gets its own stream
  function automatic logic [63:0] start(string path);
    logic [63:0] hash;
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("verilator+seed+%d", seed));
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < path.len(); i++) begin
      hash = (hash ^ 64'(path[i])) * 64'h0000_0100_0000_01b3;
    end
    return mix(hash ^ 64'(seed));
  endfunction

  localparam int unsigned MaxBits = 1024;

  // Build the next word from 64-bit steps
  function automatic logic [MaxBits-1:0] random_word(inout logic [63:0] state,
                                                     input int unsigned bits);
    logic [MaxBits-1:0] word = '0;
    for (int unsigned c = 0; c < (bits + 63) / 64; c++) begin
      state = mix(state);
      word[c*64+:64] = state;
    end
    return word;
  endfunction

endpackage

// Fill every word of the bound model's array
`define BSP_TB_INIT_FILL(memory) \
  if (Words > 0) begin : g_fill \
    initial begin \
      logic [63:0] state; \
      if (Bits > bsp_tb_init_pkg::MaxBits) \
        $fatal(1, "random fill: %0d bits is wider than %0d", Bits, bsp_tb_init_pkg::MaxBits); \
      if (bsp_tb_init_pkg::enabled()) begin \
        state = bsp_tb_init_pkg::start($sformatf("%m")); \
        for (int unsigned w = 0; w < Words; w++) \
          memory[w] <= Bits'(bsp_tb_init_pkg::random_word(state, Bits)); \
      end \
    end \
  end
