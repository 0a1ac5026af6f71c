# Cuts one unit instance out of ldw_top as a flat-port module for layout.
# The interface ports of the unit become plain ports named after the modport
# members, and the fakeram macros stay black boxes for the flow to bind.
yosys -import

set part_path $::env(LDW_PART_PATH)
set out_file $::env(LDW_PART_FILE)

foreach lib $::env(LDW_MACRO_LIBS) {
  read_liberty -lib $lib
}
set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top ldw_top]
foreach {key value} $::env(LDW_SIZES) {
  lappend slang_args -G "$key=$value"
}
foreach lib $::env(LDW_MACRO_LIBS) {
  lappend slang_args --blackboxed-module [file rootname [file tail $lib]]
}
read_slang {*}$slang_args {*}$::env(LDW_RTL_FILES)

# The elaborated module of the instance is named <module>$ldw_top.<path>
set list_file $out_file.modules
tee -q -o $list_file ls
set channel [open $list_file]
set part_module ""
foreach line [split [read $channel] "\n"] {
  set module [string trim $line]
  set suffix "\$ldw_top.$part_path"
  if { [string range $module end-[expr { [string length $suffix] - 1 }] end] eq $suffix } {
    set part_module $module
  }
}
close $channel
if { $part_module eq "" } {
  error "no instance ldw_top.$part_path"
}

hierarchy -top $part_module
yosys rename -top ldw_part
yosys proc
flatten

# Cells that write_verilog has no expression for
bwmuxmap
bmuxmap
demuxmap
opt_clean
write_verilog -noattr $out_file
