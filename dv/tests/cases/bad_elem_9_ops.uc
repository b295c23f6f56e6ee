# =============================================================================
# bad_elem_9_ops.uc : element of nine operations
# =============================================================================

EXPECT LONG_ELEM
ELEM up col          # 0 up(w0)
WRITE 0
ELEM down col        # 1 nine operations
READ 0
WRITE 1
READ 1
WRITE 0
READ 0
WRITE 1
READ 1
WRITE 0
READ 0               # ninth: LONG_ELEM
END
