set_false_path -from [get_ports rst_n] \
  -comment "reset unbuffered until placement repair, timed again from clock tree synthesis"
