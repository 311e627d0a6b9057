-f rtl/common/common.f
-f rtl/assembler/assembler.f
