# gatesyn tools/synth.tcl TOP OUT_DIR SDC FILE_LIST..
# libraries, LEFs, barred cells, black boxes and the top's parameters come from the environment (tools/flow.mk)

lassign $argv top out sdc
set lists [lrange $argv 3 end]
file mkdir $out

# file lists
set sources {}
set defines {}
set includes {}
proc read_list {path} {
  global sources defines includes
  set handle [open $path]
  foreach word [regexp -all -inline {\S+} [read $handle]] {
    if {[string match "+define+*" $word]} {
      foreach name [lrange [split $word +] 2 end] {
        if {$name ne ""} { lappend defines $name }
      }
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend includes $dir }
      }
    } elseif {$word eq "-f"} {
      set expect_list 1
    } elseif {[info exists expect_list]} {
      unset expect_list
      read_list $word
    } else {
      lappend sources $word
    }
  }
  close $handle
}
foreach list $lists { read_list $list }

# libraries, slow corner first and macros last
foreach lib $env(SYNTH_LIBS) { read_liberty $lib }
foreach lef $env(SYNTH_LEFS) { read_lef $lef }
set_dont_use $env(SYNTH_DONT_USE)
set_thread_count $env(SYNTH_THREADS)

# design
set options [list -top $top]
foreach name $defines { lappend options -define $name }
foreach dir $includes { lappend options -include $dir }
foreach box $env(SYNTH_BOXES) { lappend options -blackbox $box }
if {[info exists env(SYNTH_PARAMETERS)]} {
  foreach parameter $env(SYNTH_PARAMETERS) { lappend options -parameter $parameter }
}
read_rtl {*}$options {*}$sources
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $sdc

synthesize -stages $out/stages

# results
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 2000 -group_path_count 2000 -format end > $out/ends.txt
report_checks -path_count 5 -digits 1 > $out/paths.txt
write_netlist $out/$top.v
write_reference -findings $out/ref.findings $out/ref.v
