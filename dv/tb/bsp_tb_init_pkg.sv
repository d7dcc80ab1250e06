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

endpackage
