# recovery and removal checks from here on
unset_path_exceptions -to [all_registers -async_pins]
