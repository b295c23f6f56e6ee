# =============================================================================
# bad_no_end_full_elem.uc : word 63 is an operation and no END
# =============================================================================

EXPECT NO_END
ELEM up col pause    # pause elements up to word 54
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause
ELEM up col pause    # 54
ELEM up col          # 55 eight operations in words 56 to 63
FILL WRITE 0
