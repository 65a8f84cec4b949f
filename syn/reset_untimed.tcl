# Reset untimed up to placement

# Cut the reset paths until the reset net is buffered. Before placement it is one unbuffered net
# of tens of thousands of loads, and its false worst path would steer placement and early repair.
set_false_path -from [get_ports i_rst_n]
