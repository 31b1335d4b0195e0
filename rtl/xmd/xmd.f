// xmd
rtl/xmd/hbv_xmd_stream.sv
rtl/xmd/hbv_xmd_dst.sv
rtl/xmd/hbv_xmd.sv
