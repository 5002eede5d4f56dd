# Time reset recovery from clock tree synthesis on, as the unit SDC explains.
set ::env(ASK_TIME_RESET) 1
unset_path_exceptions -from [get_ports rst_n] -to [all_registers -async_pins]
