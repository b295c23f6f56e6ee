# =============================================================================
# bad_empty_elem_end.uc : ELEM without pause followed by END
# =============================================================================

EXPECT EMPTY_ELEM
ELEM up col          # 0 up(w0)
WRITE 0
ELEM up row          # 2 no operation
END                  # 3 EMPTY_ELEM found here
