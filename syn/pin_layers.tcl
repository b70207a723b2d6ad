# Pins take the platform's layers (M4 and M5) when they fit on the die edge.
# A unit with more ports than those tracks hold also takes M6 and M7, so its
# die stays sized by its cells. The trial placement is redone by the flow.
set pin_args [list -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V)]
if {[catch {place_pins {*}$pin_args {*}$::env(PLACE_PINS_ARGS)} message]} {
  puts "Pins do not fit on $::env(IO_PLACER_H) and $::env(IO_PLACER_V), adding M6 and M7: $message"
  set ::env(IO_PLACER_H) "$::env(IO_PLACER_H) M6"
  set ::env(IO_PLACER_V) "$::env(IO_PLACER_V) M7"
}
