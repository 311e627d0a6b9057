-f rtl/common/common.f
-f rtl/engine/engine.f
