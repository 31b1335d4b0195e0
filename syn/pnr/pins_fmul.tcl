# PIN EDGES
# The top has the operand store and the linear lane's logic right of hbv_fmul and the pair store
# and the write-back paths above it. Without these regions the pin placer followed the new
# Legendre engines: it put most of mul_req_i at the left end of the top edge and leg_req_i on
# the right edge, and the top's global route overflowed in the channel right of hbv_fmul.
set_io_pin_constraint -pin_names [get_ports {mul_req_i* lin_req_i* lin_wb_o* store_o*}] -region right:*
set_io_pin_constraint -pin_names [get_ports {mul_wb_o* leg_req_i*}] -region top:*
