-f rtl/common/common.f
-f rtl/gen/gen.f
-f rtl/front/front.f
-f rtl/intake/intake.f
-f rtl/raterec/raterec.f
-f rtl/harq/harq.f
-f rtl/store/store.f
-f rtl/seq/seq.f
-f rtl/shift/shift.f
-f rtl/np/np.f
-f rtl/out/out.f
-f rtl/test/test.f
-f rtl/top/top.f
