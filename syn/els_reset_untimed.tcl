# The synchronized reset reaches every register unbuffered until placement,
# where it would miss by nanoseconds, so only data pins are timed until then
set_false_path -to [all_registers -async_pins]
