// Hash-and-check build without the pairing.
+define+HBV_TOP_CFG=hbv_pkg::HBV_CFG_NO_PAIRING
-f rtl/top/top.f
-f rtl/g1/g1.f
