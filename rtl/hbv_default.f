// Default build: every feature.
-f rtl/top/top.f
-f rtl/g1/g1.f
-f rtl/pair/pair.f
-f rtl/drbg/drbg.f
