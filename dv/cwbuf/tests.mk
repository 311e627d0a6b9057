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

# first-pass lane: alone, starved beside both engines and the assembler,
# and with parity errors
TESTS += cwbuf_first_alone
cwbuf_first_alone_FILES := dv/cwbuf/tb_lsh_cwbuf.f
cwbuf_first_alone_TOP   := tb_lsh_cwbuf
cwbuf_first_alone_ARGS  := +seed=3 +first=1

TESTS += cwbuf_first_starved
cwbuf_first_starved_FILES := dv/cwbuf/tb_lsh_cwbuf.f
cwbuf_first_starved_TOP   := tb_lsh_cwbuf
cwbuf_first_starved_ARGS  := +seed=4 +first=2

TESTS += cwbuf_first_parity
cwbuf_first_parity_FILES := dv/cwbuf/tb_lsh_cwbuf.f
cwbuf_first_parity_TOP   := tb_lsh_cwbuf
cwbuf_first_parity_ARGS  := +seed=5 +first=3

# hold FSM of each engine lane upset in every state under random traffic
TESTS += cwbuf_hold_upset
cwbuf_hold_upset_FILES := dv/cwbuf/tb_lsh_cwbuf.f
cwbuf_hold_upset_TOP   := tb_lsh_cwbuf
cwbuf_hold_upset_ARGS  := +seed=6 +upset=1
