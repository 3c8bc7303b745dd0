# Reset pins before placement

# Leave the asynchronous reset pins untimed until the clock tree stage. The reset net is one
# unbuffered net until placement builds its tree, and repair would chase its recovery checks.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
