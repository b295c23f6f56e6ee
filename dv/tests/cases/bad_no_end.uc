# =============================================================================
# bad_no_end.uc : 64 words and no END
# =============================================================================

EXPECT NO_END
ELEM up col          # 0 up(w0,r0) repeated over the whole store
WRITE 0
READ 0
FILL ELEM up col pause   # 61 pause elements up to word 63
