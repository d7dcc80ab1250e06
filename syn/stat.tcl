# Generic synthesis statistics

yosys -import

set root $::env(BSP_ROOT)
set out $::env(STAT_DIR)
set top [expr {[info exists ::env(STAT_TOP)] ? $::env(STAT_TOP) : "bsp_ep"}]
set macros {fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34
            fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}

# Read the macros as black boxes
set blackboxes {}
foreach macro $macros {
  read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
  lappend blackboxes --blackboxed-module $macro
}

# Read the RTL with one module per instance
read_slang -D SYNTHESIS -D BSP_ASAP7_MACROS {*}[split [string trim $::env(STAT_DEFINES)]] \
  --keep-hierarchy --compat=vcs --ignore-assertions {*}$blackboxes \
  -f $root/rtl/bsp_ep.f --top $top
setattr -unset init
hierarchy -check -top $top

# Word-level statistics
synth -top $top -run begin:fine
tee -q -o $out/coarse.json stat -json -width
select t:\$mem_v2
write_json -selected $out/memories.json
select -clear

# Bit-level statistics
memory_map
opt -fast
techmap
opt -fast
tee -q -o $out/fine.json stat -json
