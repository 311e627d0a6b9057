# =============================================================================
# tests.mk : codeword buffer tests
# =============================================================================

TESTS += cwbuf_random
cwbuf_random_FILES := dv/cwbuf/tb_lsh_cwbuf.f
cwbuf_random_TOP   := tb_lsh_cwbuf
cwbuf_random_ARGS  := +seed=1

TESTS += cwbuf_random_s2
cwbuf_random_s2_FILES := dv/cwbuf/tb_lsh_cwbuf.f
cwbuf_random_s2_TOP   := tb_lsh_cwbuf
cwbuf_random_s2_ARGS  := +seed=2
