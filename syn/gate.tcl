# Gate-level netlist of the top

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
  --top arn_firewall --keep-hierarchy {*}$params
hierarchy -check -top arn_firewall

# Find the width of each table bus member that PortIndex selects from
set num_ports 4
set port_members {ident translate_enable}
foreach member $port_members {
  tee -q -o $out_dir/width.txt dump arn_firewall/w:table_bus.$member
  set dump_file [open $out_dir/width.txt]
  set found [regexp {wire width (\d+)} [read $dump_file] -> bits($member)]
  close $dump_file
  if {!$found || $bits($member) % $num_ports != 0} {
    error "table_bus.$member has no width that divides into $num_ports ports"
  }
}

# Run every port on the module of port 0
# The ports differ only in PortIndex, which selects the port's own identity and
# translation enable from the table bus. Each port is connected with both members
# rotated so that its own slice lands in the slot that port 0 reads.
yosys rename {arn_port$arn_firewall.g_port[0].port_inst} arn_port
yosys cd arn_firewall
chtype -set arn_port c:g_port?0?.port_inst
for {set port 1} {$port < $num_ports} {incr port} {
  foreach member $port_members {
    set split [expr {$port * $bits($member) / $num_ports}]
    set high "table_bus.$member\[[expr {$bits($member) - 1}]:$split\]"
    set low "table_bus.$member\[[expr {$split - 1}]:0\]"
    connect -port "g_port\[$port\].port_inst" table_in.$member "$low,$high"
  }
  chtype -set arn_port "c:g_port?$port?.port_inst"
}
yosys cd
hierarchy -check -top arn_firewall
setattr -mod -set keep_hierarchy 1 arn_port

# Keep the port boundary nets that the testbench samples
setattr -set keep 1 arn_firewall/w:viol* arn_firewall/w:stat_event

# Map onto the standard cells, flat below the port
synth -flatten -top arn_firewall
delete {t:$scopeinfo}
dfflegalize -cell {$_DFF_P_} 01
dfflibmap -liberty $seq_lib {*}$dont_use
set abc_libs {}
foreach lib $cell_libs {
  lappend abc_libs -liberty $lib
}
abc {*}$abc_libs {*}$dont_use
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean
tee -o $out_dir/stat.txt stat -top arn_firewall {*}$abc_libs
write_verilog -noattr -noexpr $out_dir/arn_firewall.v

# Write a copy with the cell functions inlined, because Verilator has no UDP support
# Drop the names inside the port and the cells, which Verilator would otherwise carry
design -reset
foreach lib $cell_libs {
  read_liberty -ignore_miss_func $lib
}
foreach lib $macro_libs {
  read_liberty -lib $lib
}
read_verilog $out_dir/arn_firewall.v
hierarchy -check -top arn_firewall
setattr -mod -set keep_hierarchy 1 arn_port
flatten -noscopeinfo
setattr -set keep 1 arn_firewall/w:viol* arn_firewall/w:stat_event
opt_clean -purge
write_verilog -noattr $out_dir/arn_firewall_sim.v
