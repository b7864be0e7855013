# the reset net is buffered from placement on, so its clear pins are timed again
unset_path_exceptions -to [all_registers -async_pins]
