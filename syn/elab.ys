# Elaboration checks
hierarchy -check -top bsp_ep
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
