# Yosys elaboration check of one configuration: reads the design with read_slang,
# elaborates it and fails on an unintended latch, a combinational loop, an undriven or a
# multiply driven net. Called by `make elab` with CONFIG and PART set in the environment.
# read_slang elaborates every instance on its own, and the codec units that sit once per
# lane or engine (encoder and syndrome lane, Chien engine, key equation solver) are most
# of the datacenter netlist, so the check runs in two parts side by side:
#   PART=top    the whole top, each of those units replaced by a shell of its own file
#               (its header and ports, no body), so their connections are checked
#   PART=encsyn, chien, kes  one instance of that unit with the top's parameters and
#               types (lint/idn_elab_units.sv); every instance has the same parameters.
# read_slang lowers every process itself (the check fails if one is left), so the netlist
# is checked as read, without proc or opt_clean.
set config $::env(CONFIG)
set part $::env(PART)
set units {idn_bch_encsyn idn_chien idn_kes_ibm}
set unit_parts {encsyn idn_bch_encsyn chien idn_chien kes idn_kes_ibm}
set flist rtl/idn_$config.f
set slang_args [list -D SYNTHESIS --keep-hierarchy --max-constexpr-steps 1000000000]
if {$part eq "top"} {
  set top idn_top_$config
  set shells build/elab/$config
  file mkdir $shells
  set in [open $flist]
  set lines [split [read $in] "\n"]
  close $in
  set files {}
  foreach line $lines {
    set name [file rootname [file tail $line]]
    if {[lsearch -exact $units $name] < 0} {
      lappend files $line
      continue
    }
    # The unit's file up to the end of its port list, then endmodule.
    set src [open $line]
    set text [read $src]
    close $src
    set end [string first "\n);" $text [string first "\nmodule $name" $text]]
    if {$end < 0} {
      error "elab: no port list found in $line"
    }
    set shell $shells/$name.sv
    set out [open $shell w]
    puts $out "// Shell of $line for the elaboration check (syn/elab.tcl)."
    puts $out "[string range $text 0 [expr {$end + 3}]]\nendmodule"
    close $out
    lappend files $shell
  }
  set out [open $shells/top.f w]
  puts $out [join $files "\n"]
  close $out
  lappend slang_args -f $shells/top.f
} elseif {[dict exists $unit_parts $part]} {
  set top idn_elab_units
  set cfg_name [string toupper "CFG_$config"]
  set unit_define [string toupper "IDN_ELAB_UNIT_$part"]
  lappend slang_args -f $flist -D IDN_ELAB_CFG=$cfg_name -D $unit_define \
    -Wno-unconnected-input-port -Wno-unconnected-output-port lint/idn_elab_units.sv
} else {
  error "elab: PART must be top, encsyn, chien or kes"
}
yosys read_slang {*}$slang_args --top $top
yosys hierarchy -check -top $top
if {$part ne "top"} {
  yosys select -assert-min 1 [dict get $unit_parts $part]\$*
}
yosys select -assert-none p:*
# No latch anywhere: the clock-gate cell is not instantiated by the units.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat -top $top
