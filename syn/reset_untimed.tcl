# The resets reach their registers unbuffered until placement repair builds
# their tree, so only data pins are timed up to the clock tree step, whose
# hook takes this exception back.
set_false_path -to [all_registers -async_pins]
