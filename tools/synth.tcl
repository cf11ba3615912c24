# words: top=T list=F.f sdc=S out=DIR lib=L.. lef=L.. dont_use=PATTERN.. param=NAME=VALUE.. threads=N
# stages=DIR (optional, the inner stages for eqcheck)

set top ""
set file_list ""
set sdc ""
set out ""
set threads 1
set stages ""
set libs {}
set lefs {}
set dont_use {}
set params {}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: a word is not name=value: $word"
  }
  switch -- $key {
    top { set top $value }
    list { set file_list $value }
    sdc { set sdc $value }
    out { set out $value }
    threads { set threads $value }
    stages { set stages $value }
    lib { lappend libs $value }
    lef { lappend lefs $value }
    dont_use { lappend dont_use $value }
    param { lappend params $value }
    default { error "synth.tcl: unknown word $key" }
  }
}
foreach need {top file_list sdc out} {
  if {[set $need] eq ""} { error "synth.tcl: $need is not given" }
}
if {[llength $libs] == 0} { error "synth.tcl: no library is given" }

# sources from the file list
set includes {}
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} { continue }
  if {[regexp {^\+incdir\+(.*)$} $line -> dir]} {
    lappend includes -include $dir
  } else {
    lappend sources $line
  }
}
close $list_channel

set parameter_words {}
foreach param $params { lappend parameter_words -parameter $param }

set_thread_count $threads
foreach lib $libs { read_liberty $lib }
foreach lef $lefs { read_lef $lef }
if {[llength $dont_use] > 0} { set_dont_use $dont_use }

# Signals that fan out to four or more register and macro pins get their
# buffer trees here rather than in layout, so that the path reports time them.
set_layout_estimate -figures {pin_trees 4}
set_design_rules -no_loops -same_polarity
read_rtl -top $top {*}$includes {*}$parameter_words {*}$sources
read_sdc $sdc

# the stages guide eqcheck and leave the netlist as it is
if {$stages eq ""} {
  synthesize
} else {
  synthesize -stages $stages
}

file mkdir $out
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 > $out/worst_paths.txt
report_checks -path_count 100000000 -format end > $out/endpoints.txt
report_checks -no_wires -path_count 100000000 -format end > $out/endpoints_no_wires.txt

# ten worst paths of each unit, by the instance of the endpoint
set unit_pins [dict create]
set channel [open $out/endpoints.txt r]
while {[gets $channel line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack} $line -> pin]} { continue }
  if {[string first . $pin] >= 0} {
    set unit [lindex [split $pin .] 0]
  } elseif {[string first / $pin] >= 0} {
    set unit top
  } else {
    set unit ports
  }
  if {![dict exists $unit_pins $unit]} { dict set unit_pins $unit {} }
  if {[llength [dict get $unit_pins $unit]] < 10} { dict lappend unit_pins $unit $pin }
}
close $channel
file delete -force $out/units
file mkdir $out/units
dict for {unit pins} $unit_pins {
  report_checks -to $pins -path_count 10 > $out/units/$unit.txt
}
report_check_types > $out/design_rules.txt
write_netlist $out/netlist.v
