# =============================================================================
# bad_pause_in_elem.uc : pause element followed by a WRITE
# =============================================================================

EXPECT PAUSE_IN_ELEM
ELEM up col          # 0 up(w0)
WRITE 0
ELEM up col pause    # 2 pause
WRITE 1              # 3 PAUSE_IN_ELEM
END
