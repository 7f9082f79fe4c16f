# Synthesis of a Lourdes-GNSS top at the ASAP7 slow corner, with timing reports.
# Arguments: TOP FILELIST SDC OUTDIR [STAGES [PARAMETER=VALUE ...]]
lassign $argv top filelist sdc outdir stages
set parameter_args {}
foreach setting [lrange $argv 5 end] { lappend parameter_args -parameter $setting }

set platform $::env(FLOW_HOME)/platforms/asap7
set libdir $platform/lib/NLDM
set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs [glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend cell_libs [glob $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set macro_libs [glob $libdir/fakeram7_2048x39.lib $libdir/fakeram7_64x256.lib $libdir/fakeram7_256x256.lib \
                  $libdir/fakeram7_256x32.lib $libdir/fakeram7_128x64.lib $libdir/fakeregfile_32x46.lib]

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs

# Sources of the file list, with its include folders and the lists it names with -f
set sources {}
set includes {}
proc read_filelist {path} {
  global sources includes
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
    if {[string match "+incdir+*" $line]} {
      lappend includes [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      read_filelist [string trim [string range $line 3 end]]
    } elseif {![string match "*/macros/*" $line]} {
      lappend sources $line
    }
  }
  close $fh
}
read_filelist $filelist
set include_args {}
foreach dir $includes { lappend include_args -include $dir }
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_ni
# SYNTH_THREADS limits the threads on a shared machine (4 by default)
if {[info exists ::env(SYNTH_THREADS)]} { set_thread_count $::env(SYNTH_THREADS) } else { set_thread_count 4 }
read_rtl -top $top {*}$include_args {*}$parameter_args -ignore_assertions {*}$sources
set_keep_hierarchy -min_size 2000
link_design $top
read_sdc $sdc
# Synthesis aims at 90% of the constrained period. Its own layout estimate
# is kinder than the netlist timing reported below, and at the full period it
# spends the difference on area (ripple adders in the tracking datapath).
set fh [open $sdc]
regexp {set clock_period ([0-9.]+)} [read $fh] -> sdc_period
close $fh
set stage_args {}
if {$stages ne ""} { lappend stage_args -stages $stages }
synthesize -effort medium -period [expr {round(0.9 * $sdc_period)}] {*}$stage_args

file mkdir $outdir
set fh [open $outdir/libraries.txt w]
puts $fh [join [concat $cell_libs $macro_libs] "\n"]
close $fh
write_verilog $outdir/$top.v
puts "=== area"
report_design_area
report_cell_usage
puts "=== endpoints"
report_checks -path_count 400 -format end
puts "=== worst paths"
report_checks -path_count 3
puts "=== summary"
report_wns
report_tns
# SYNTH_PATHS names registers by patterns of their instance paths (such as
# u_first.prod_q*), and the log shows the worst path into each apart, since
# they may lie beyond the endpoints listed above
if {[info exists ::env(SYNTH_PATHS)]} {
  foreach pattern $::env(SYNTH_PATHS) {
    puts "=== path to $pattern"
    report_checks -to [get_pins $pattern/D] -path_count 1 -format end
  }
}
