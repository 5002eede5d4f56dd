# Ask hold repair for ASK_MACRO_HOLD_MARGIN more at the clock pins of the RAM macros.
set ::ask_macro_clock_pins {}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach mterm [[$inst getMaster] getMTerms] {
    if {[$mterm getName] in {clk rclk wclk}} {
      lappend ::ask_macro_clock_pins "[$inst getName]/[$mterm getName]"
    }
  }
}
if {[llength $::ask_macro_clock_pins] == 0} {
  error "macro_hold_margin.tcl: no macro clock pin found"
}
set_clock_uncertainty -hold $::env(ASK_MACRO_HOLD_MARGIN) [get_pins $::ask_macro_clock_pins]
puts "macro_hold_margin.tcl: $::env(ASK_MACRO_HOLD_MARGIN) ps more hold margin at\
  [llength $::ask_macro_clock_pins] macro clock pins"
