// Hash-and-check build without the pairing.
-Irtl/pkg
+define+HBV_TOP_CFG=hbv_pkg::HBV_CFG_NO_PAIRING
-f rtl/hbv_default.f
