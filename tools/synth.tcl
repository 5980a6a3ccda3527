proc usage {message} {
  puts stderr "synth.tcl: $message"
  exit 2
}

# file lists
proc read_list {path} {
  if {![file readable $path]} {
    usage "cannot read file list $path"
  }
  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {(//|#).*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      lappend words $word
    }
  }
  close $channel
  return $words
}

set top ""
set out ""
set sdc ""
set libs {}
set lefs {}
set threads 1
set keep_registers 0
set dont_use {}
set defines {}
set params {}
set includes {}
set sources {}
set stages ""

set pending $argv
while {[llength $pending] > 0} {
  set word [lindex $pending 0]
  set pending [lrange $pending 1 end]
  switch -glob -- $word {
    --top - --out - --sdc - --lib - --lef - --threads - --dont-use - --stages - -D - -f {
      if {[llength $pending] == 0} {
        usage "$word needs a value"
      }
      set value [lindex $pending 0]
      set pending [lrange $pending 1 end]
      switch -- $word {
        --top { set top $value }
        --out { set out $value }
        --sdc { set sdc $value }
        --lib { lappend libs $value }
        --lef { lappend lefs $value }
        --threads { set threads $value }
        --dont-use { lappend dont_use $value }
        --stages { set stages $value }
        -D { lappend defines $value }
        -f { set pending [concat [read_list $value] $pending] }
      }
    }
    --keep-registers { set keep_registers 1 }
    -D* { lappend defines [string range $word 2 end] }
    -G* { lappend params [string range $word 2 end] }
    +incdir+* {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    }
    -* { usage "unknown option $word" }
    default { lappend sources $word }
  }
}

if {$top eq "" || $out eq "" || $sdc eq "" || [llength $libs] == 0} {
  usage "--top, --out, --sdc and at least one --lib are needed"
}
file mkdir $out

# libraries
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[llength $lefs] > 0} {
  read_lef $lefs
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}

# design
foreach dir $includes {
  read_rtl -include $dir
}
foreach name $defines {
  read_rtl -define $name
}
foreach pair $params {
  read_rtl -parameter $pair
}
read_rtl -top $top -ignore_assertions $sources

# Registers keep their polarity so that equivalence checks pair them with the source.
# With --keep-registers every register that is read stays, also one that is constant
# from reset, so logic behind a control input that the design never drives is timed.
if {$keep_registers} {
  set_design_rules -same_polarity -block
} else {
  set_design_rules -same_polarity
}
read_sdc $sdc

# the inner stages guide the equivalence check of this netlist and of its layout
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# results
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 -digits 3 > $out/timing.txt
report_checks -path_count 500 -format end -digits 3 > $out/endpoints.txt
report_check_types -digits 3 > $out/design_rules.txt

# worst slack by the layout estimate, and by ideal clocks before repair
set channel [open $out/estimate.txt r]
set estimate_slack 1e30
foreach {match value} [regexp -all -inline -line {^Path from .*, slack (-?[0-9.]+)$} [read $channel]] {
  if {$value < $estimate_slack} {
    set estimate_slack $value
  }
}
close $channel
set static_slack [worst_slack -max]

set cell_count [llength [get_cells *]]
set register_count [llength [all_registers -cells]]
set macro_count [llength [get_cells -quiet * -filter "is_macro == true || is_memory == true"]]
set channel [open $out/summary.txt w]
puts $channel [format "%s cells %d registers %d macros %d slack %.3f static %.3f tns %.3f" \
  $top $cell_count $register_count $macro_count $estimate_slack $static_slack \
  [total_negative_slack -max]]
close $channel
