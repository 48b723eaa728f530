# Elaboration checks

yosys -import

proc say {text} {
  puts "elab: $text"
  flush stdout
}

proc fail {text} {
  puts "elab: FAIL $text"
  flush stdout
  exit 1
}

proc env_or_empty {name} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return ""
}

# Select objects and return their names
proc select_list {args} {
  set names [tee -q -s result.string select -list {*}$args]
  return [lsearch -all -inline -not [split $names "\n"] ""]
}

# Name a cell by its source line where it has one
proc cell_source {object} {
  set parts [split $object /]
  set module [lindex $parts 0]
  set cell [lindex $parts 1]
  if {[rtlil::has_attr $module $cell src]} {
    return [rtlil::get_attr -string $module $cell src]
  }
  return $cell
}

set top [env_or_empty ELAB_TOP]
set flist [env_or_empty ELAB_FLIST]
set slang_args [env_or_empty ELAB_SLANG_ARGS]
set libs [env_or_empty ELAB_LIBS]
set work_dir [env_or_empty ELAB_DIR]
set memory_max_bits [env_or_empty ELAB_MEMORY_MAX_BITS]

if {$top eq "" || $flist eq "" || $work_dir eq ""} {
  fail "ELAB_TOP, ELAB_FLIST and ELAB_DIR must be set"
}
file mkdir $work_dir

# Read macro views as black boxes
foreach lib $libs {
  if {![file exists $lib]} {
    fail "liberty file $lib is missing"
  }
  read_liberty -lib $lib
}
if {[llength $libs] > 0} {
  say "read [llength $libs] liberty files as black boxes"
}

# Elaborate the design as synthesis sees it
say "reading $flist with top $top $slang_args"
if {[catch {read_slang -D SYNTHESIS --top $top -f $flist {*}$slang_args} message]} {
  fail "read_slang: $message"
}
if {[catch {hierarchy -check -top $top} message]} {
  fail "hierarchy: $message"
}
yosys proc
flatten
say "elaborated and flattened $top"

# Check for initial values, which the layout flow drops
say "checking for registers with initial values"
set inits [select_list w:* a:init %i]
if {[llength $inits] > 0} {
  fail "initial values on [join $inits {, }]"
}

# Check for latches
say "checking for latches"
set latches [select_list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*]
if {[llength $latches] > 0} {
  fail "latches at [join [lsort -unique [lmap latch $latches {cell_source $latch}]] {, }]"
}

# Check for undriven nets, which read_slang ties to x
say "checking for undriven nets"
set buffer_file [file join $work_dir buffers.il]
if {[llength [select_list t:\$buf]] > 0} {
  select t:\$buf
  write_rtlil -selected $buffer_file
  select -clear
  set handle [open $buffer_file r]
  set undriven {}
  set source_x 0
  while {[gets $handle line] >= 0} {
    if {[regexp {^\s*cell \$buf } $line]} {
      set source_x 0
    } elseif {[regexp {^\s*connect \\A .*'[01xz]*x} $line]} {
      set source_x 1
    } elseif {$source_x && [regexp {^\s*connect \\Y (.*)$} $line -> net]} {
      lappend undriven [string trim $net]
      set source_x 0
    }
  }
  close $handle
  if {[llength $undriven] > 0} {
    fail "undriven nets [join [lsort -unique $undriven] {, }]"
  }
}

# Check for combinational loops, undriven wires and conflicting drivers
say "checking for combinational loops and multiple drivers"
if {[catch {check -assert} message]} {
  fail "check: $message"
}

# Check that every memory fits the layout flow
if {$memory_max_bits ne ""} {
  say "checking for memories above $memory_max_bits bits"
  memory_collect
  set oversized {}
  foreach memory [select_list t:\$mem_v2] {
    set parts [split $memory /]
    set module [lindex $parts 0]
    set cell [lindex $parts 1]
    set size [rtlil::get_param -uint $module $cell SIZE]
    set width [rtlil::get_param -uint $module $cell WIDTH]
    if {$size * $width > $memory_max_bits} {
      lappend oversized "$cell ($size x $width)"
    }
  }
  if {[llength $oversized] > 0} {
    fail "memories above $memory_max_bits bits: [join $oversized {, }]"
  }
}

tee -q -o [file join $work_dir stat.txt] stat
say "PASS $top"
