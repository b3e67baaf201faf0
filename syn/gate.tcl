# Flat gate-level netlist of the top

yosys -import

set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
set out_dir $::env(GATE_DIR)
set cell_libs {}
foreach group {AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz
  SIMPLE_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
set macro_libs [list $lib_dir/fakeregfile_128x64.lib $lib_dir/fakeregfile_64x64.lib]
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# Read the design with the register files as black boxes
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}
set params {}
foreach {name value} $::env(GATE_PARAMS) {
  lappend params -G $name=$value
}
read_slang -D SYNTHESIS -D ARN_ASAP7_MACROS --ignore-assertions -f rtl/arn_firewall.f \
  --top arn_firewall {*}$params
hierarchy -check -top arn_firewall

# Keep the port boundary nets that the testbench samples
setattr -set keep 1 arn_firewall/w:viol* arn_firewall/w:stat_event

# Map onto the standard cells
synth -flatten -top arn_firewall
dfflegalize -cell {$_DFF_P_} 01
dfflibmap -liberty $seq_lib {*}$dont_use
set abc_libs {}
foreach lib $cell_libs {
  lappend abc_libs -liberty $lib
}
abc {*}$abc_libs {*}$dont_use
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean
tee -o $out_dir/stat.txt stat {*}$abc_libs
write_verilog -noattr -noexpr $out_dir/arn_firewall.v

# Write a copy with the cell functions inlined, because Verilator has no UDP support
design -reset
foreach lib $cell_libs {
  read_liberty -ignore_miss_func $lib
}
foreach lib $macro_libs {
  read_liberty -lib $lib
}
read_verilog $out_dir/arn_firewall.v
hierarchy -check -top arn_firewall
flatten
write_verilog -noattr $out_dir/arn_firewall_sim.v
