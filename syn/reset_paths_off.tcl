# The reset net reaches every register unbuffered until placement has sized the
# design, so recovery and removal are left out of the timing until the clock tree.
set_false_path -to [all_registers -async_pins]
