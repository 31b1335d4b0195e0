// macro simulation models
rtl/common/sim/fakeregfile_128x64.sv
