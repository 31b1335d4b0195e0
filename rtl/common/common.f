// common
rtl/common/hbv_fifo.sv
rtl/common/hbv_rst_sync.sv
rtl/common/hbv_ram_1r1w.sv
rtl/common/hbv_sha256_round.sv
