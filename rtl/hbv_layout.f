// Layout build: every feature at four contexts.
+define+HBV_TOP_CFG=hbv_pkg::HBV_CFG_LAYOUT
-f rtl/top/top.f
-f rtl/g1/g1.f
-f rtl/pair/pair.f
-f rtl/drbg/drbg.f
