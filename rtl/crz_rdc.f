-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/common/common.f
-f rtl/control/control.f
-f rtl/modcode/modcode.f
-f rtl/write/write.f
-f rtl/frontend/frontend.f
-f rtl/equalizer/equalizer.f
-f rtl/fdts/fdts.f
-f rtl/loops/loops.f
-f rtl/soft/soft.f
-f rtl/format/format.f
-f rtl/manager/manager.f
-f rtl/ldpc/ldpc.f
-f rtl/output/output.f
-f rtl/top/top.f
