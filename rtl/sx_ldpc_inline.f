-f rtl/common/common.f
-f rtl/gen/gen.f
-f rtl/seq/seq.f
