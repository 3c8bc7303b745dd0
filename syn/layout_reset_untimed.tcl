# Reset pins before placement

# Leave the asynchronous reset pins untimed until the clock tree stage. The reset net is one
# unbuffered net until placement builds its tree, and repair would chase its recovery checks.
set_false_path -to [all_registers -async_pins]
