# =============================================================================
# bad_long_elem.uc : LONG_ELEM in the first element
# =============================================================================

EXPECT LONG_ELEM
ELEM up col          # 0
WRITE 0
WRITE 1
WRITE 0
WRITE 1
WRITE 0
WRITE 1
WRITE 0
WRITE 1
WRITE 0              # 9 ninth operation
WRITE 1
END
