// Units of every build and the top; each build list adds its optional units.
-Irtl/pkg
rtl/pkg/hbv_pkg.sv
-f rtl/common/common.f
-f rtl/fmul/fmul.f
-f rtl/orf/orf.f
-f rtl/sched/sched.f
-f rtl/seq/seq.f
-f rtl/map/map.f
-f rtl/g2/g2.f
-f rtl/csr/csr.f
-f rtl/dma/dma.f
-f rtl/jobs/jobs.f
-f rtl/parse/parse.f
-f rtl/xmd/xmd.f
rtl/top/hbv_top.sv
