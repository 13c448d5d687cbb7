# Synthesis at the slow corner with a timing report
# Words: top, file list, output folder, threads, then NAME=VALUE parameters
lassign $argv top list out threads
set params [lrange $argv 4 end]

# Read the libraries, standard cells first because the first sets the units
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach pattern $::env(SYNTH_DONT_USE) {
  set_dont_use $pattern
}

# Turn a file list into read_rtl options and files
proc list_words {list} {
  set words {}
  set handle [open $list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> inner]} {
      lappend words {*}[list_words $inner]
    } elseif {[regexp {^-y\s+(\S+)$} $line -> folder]} {
      lappend words -library_dir $folder
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> folder]} {
      lappend words -include [string trimright $folder +]
    } elseif {[string match +libext+* $line]} {
      continue
    } else {
      lappend words $line
    }
  }
  close $handle
  return $words
}

# Read and link the design
set options [list -top $top]
set files {}
foreach word [list_words $list] {
  if {[string match -* $word]} {
    lappend options $word
    set pending 1
  } elseif {[info exists pending]} {
    lappend options $word
    unset pending
  } else {
    lappend files $word
  }
}
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options {*}$files
set_design_rules -same_polarity
if {$::env(SYNTH_RESET) ne ""} {
  set_reset_inputs $::env(SYNTH_RESET)
}
set_thread_count $threads
link_design $top
read_sdc syn/constraints.sdc

# Build and report, keeping the stages for the equivalence check when asked
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}
report_cell_usage
report_estimate -path_count 4
write_verilog $out/$top.v
