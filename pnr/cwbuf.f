-f rtl/common/common.f
-f rtl/cwbuf/cwbuf.f
