# =============================================================================
# double_read.uc : two and three reads of one address in one element
# =============================================================================

EXPECT OK
ELEM up col          # 0 up(w0)
WRITE 0
ELEM up col          # 1 up(r0,r0,w1)
READ 0
READ 0
WRITE 1
ELEM down row        # 2 down/row(r1,w0,r0,r0)
READ 1
WRITE 0
READ 0
READ 0
END
