# =============================================================================
# bad_read_first.uc : READ before the first ELEM
# =============================================================================

EXPECT EMPTY_ELEM
READ 0               # 0 no element open: EMPTY_ELEM
ELEM up col
WRITE 0
END
