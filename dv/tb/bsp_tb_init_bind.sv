// Random initial state, bound into the RAM models and the testbench top

// Fill each word here, because the simulator gives every word of an array the same random value
bind bsp_fakeram_model bsp_tb_init_fakeram #(
    .Bits (Bits),
    .Words(Words)
) u_random_init ();

bind bsp_fakeregfile_model bsp_tb_init_fakeregfile #(
    .Bits (Bits),
    .Words(Words)
) u_random_init ();

bind bsp_ram_1p bsp_tb_init_ram_1p #(
    .Bits (Width),
    .Words(UseMacro ? 0 : Depth)
) u_random_init ();

bind bsp_ram_1r1w bsp_tb_init_ram_1r1w #(
    .Bits (Width),
    .Words(UseMacro ? 0 : Depth)
) u_random_init ();

bind bsp_tb_top bsp_tb_init_reset u_reset_edge ();
