# Lists every RAM wrapper instance and the flop bits of every module, at the
# sizes given, before mapping.
# Environment: ARRAY_FILES, ARRAY_TOP, ARRAY_PARAMS (name value pairs),
# ARRAY_INCLUDE, ARRAY_OUT.
yosys -import

set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top $::env(ARRAY_TOP) -I$::env(ARRAY_INCLUDE)]
foreach {key value} $::env(ARRAY_PARAMS) {
  lappend slang_args -G "$key=$value"
}
yosys read_slang {*}$slang_args {*}$::env(ARRAY_FILES)
hierarchy -top $::env(ARRAY_TOP)
yosys proc
opt_clean
memory_collect

set out [open $::env(ARRAY_OUT) w]

# WRAPPER ARRAYS
# Without the macro define every wrapper array stays a $mem here.
puts $out "# arrays: module width depth bits"
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set cut [string first "/" $path]
  set module [string range $path 0 [expr {$cut - 1}]]
  set cell [string range $path [expr {$cut + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set depth [rtlil::get_param -uint $module $cell SIZE]
  puts $out "array $module $width $depth [expr {$width * $depth}]"
}

# FLOP BITS
puts $out "# flops: module bits"
foreach module [tee -q -s result.string select -list-mod *] {
  set bits 0
  foreach path [split [string trim [tee -q -s result.string select -list \
      $module/t:\$dff $module/t:\$adff $module/t:\$dffe $module/t:\$adffe \
      $module/t:\$sdff $module/t:\$sdffe $module/t:\$aldff]] "\n"] {
    if {$path eq ""} {
      continue
    }
    set cut [string first "/" $path]
    incr bits [rtlil::get_param -uint $module [string range $path [expr {$cut + 1}] end] WIDTH]
  }
  if {$bits > 0} {
    puts $out "flops $module $bits"
  }
}
close $out
