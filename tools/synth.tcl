# gatesyn script for make synth; the make include passes its settings in the environment

set out $env(SYNTH_OUT)
set rtl_dir [file normalize $env(SYNTH_RTL_DIR)]
set top $env(SYNTH_TOP)
set units $env(SYNTH_UNITS)
set unit_modules $env(SYNTH_UNIT_MODULES)

set_thread_count $env(SYNTH_THREADS)

# libraries, cells ahead of the macros because the first file sets the time unit
foreach lib $env(SYNTH_CELL_LIBS) {
  read_liberty $lib
}
foreach lib $env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)
read_lef $env(SYNTH_LEFS)

# sources from the file list, paths relative to the list
set files {}
set list_file [open [file join $rtl_dir $env(SYNTH_FILE_LIST)]]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "+*" $line]} {
    continue
  }
  lappend files [file join $rtl_dir $line]
}
close $list_file

set params {}
foreach param $env(SYNTH_PARAMS) {
  lappend params -parameter $param
}
read_rtl -top $top -include $rtl_dir -define CNR_RAM_MACROS=1 {*}$params {*}$files

# units stay modules, built in place, so that the estimate reports each of them
if {[llength $unit_modules] > 0} {
  set_keep_hierarchy -in_place {*}$unit_modules
}

set_reset_inputs rst_n
set_reset_gates -where_needed
set_design_rules -same_polarity

read_sdc -read_dir $env(SYNTH_SDC_DIR) $env(SYNTH_SDC)

synthesize -effort $env(SYNTH_EFFORT) -stages $out/stages

# reports
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/worst_paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
foreach unit $units {
  report_checks -to "$unit/*" -path_count 5 > $out/unit_$unit.txt
}
report_self_check > $out/self_check.txt

write_netlist $out/$top.v
