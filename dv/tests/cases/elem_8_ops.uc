# =============================================================================
# elem_8_ops.uc : element of exactly eight operations
# =============================================================================

EXPECT OK
ELEM up col          # 0 up(w0)
WRITE 0
ELEM down col        # 1 down(r0,w1,r1,w0,r0,w1,r1,w0)
READ 0
WRITE 1
READ 1
WRITE 0
READ 0
WRITE 1
READ 1
WRITE 0
END
