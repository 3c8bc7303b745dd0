# Reset pins from the clock tree on

# Time the recovery and removal checks of every asynchronous reset pin, now that placement has
# built the reset tree. Only the exception from the raw reset port stays.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
puts "reset: recovery and removal timed on [llength $reset_pins] pins"
