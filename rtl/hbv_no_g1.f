// Build without key aggregation.
+define+HBV_TOP_CFG=hbv_pkg::HBV_CFG_NO_G1
-f rtl/top/top.f
-f rtl/pair/pair.f
