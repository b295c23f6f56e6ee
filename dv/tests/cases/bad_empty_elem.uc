# =============================================================================
# bad_empty_elem.uc : ELEM without pause followed by ELEM
# =============================================================================

EXPECT EMPTY_ELEM
ELEM up col          # 0 up(w0)
WRITE 0
ELEM down col        # 2 no operation
ELEM up col          # 3 EMPTY_ELEM found here
READ 0
END
