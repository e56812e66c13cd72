-f rtl/common/common.f
-f rtl/gen/gen.f
-f rtl/intake/intake.f
-f rtl/raterec/raterec.f
-f rtl/seq/seq.f
