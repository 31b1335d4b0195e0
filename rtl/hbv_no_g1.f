// Build without key aggregation.
-Irtl/pkg
+define+HBV_TOP_CFG=hbv_pkg::HBV_CFG_NO_G1
-f rtl/hbv_default.f
