# Synthesis at the slow corner: gatesyn tools/synth.tcl TOP FILELIST OUT_DIR [DEFINE ..]
lassign $argv top filelist out_dir
set defines [lrange $argv 3 end]
set platform $::env(FLOW_HOME)/platforms/asap7
file mkdir $out_dir
if {[info exists ::env(SYN_THREADS)]} { set_thread_count $::env(SYN_THREADS) }

# Slow-corner standard cells and the memory macros
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $platform/lib/NLDM/asap7sc7p5t_$group
}
foreach macro {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256} {
  read_liberty $platform/lib/NLDM/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# File list
set files {}
set includes {}
set fh [open $filelist]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} continue
  if {[string match "+incdir+*" $line]} {
    lappend includes -include [string range $line 8 end]
  } elseif {[string match "+define+*" $line]} {
    lappend defines [string range $line 8 end]
  } else {
    lappend files $line
  }
}
close $fh
set define_args {}
foreach d $defines { lappend define_args -define $d }

set_design_rules -same_polarity
set_reset_inputs rst_n
read_rtl -top $top {*}$includes {*}$define_args -ignore_assertions {*}$files
read_sdc syn/constraint.sdc
synthesize -effort medium
write_verilog $out_dir/$top.v

set report [open $out_dir/timing.rpt w]
puts $report "worst setup slack (ps): [worst_slack -max]"
puts $report "total negative setup slack (ps): [total_negative_slack -max]"
close $report
report_checks -path_count 5 -format full
puts "worst reset path"
report_checks -from [get_ports rst_n] -path_count 1 -format full
report_estimate -path_count 4
report_checks -slack_max 0 -path_count 1000000 -format end
report_design_area
report_memories

# Reset probe: the reset 400 ps later than its budget, about where the
# estimate's buffer tree delivers it, and every reset endpoint left below 80 ps
set_input_delay -max [expr {0.2 * 2500 + 400}] -clock clk [get_ports rst_n]
puts "reset probe"
flush stdout
report_checks -from [get_ports rst_n] -slack_max 80 -path_count 1000000 -format end
