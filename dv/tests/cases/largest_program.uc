# =============================================================================
# largest_program.uc : 64 words: seven elements of eight operations, END at word 63
# =============================================================================

EXPECT OK
ELEM up col          # 0 up(w0,w0,w1,w1,w0,w1,w0,w0)
WRITE 0
WRITE 0
WRITE 1
WRITE 1
WRITE 0
WRITE 1
WRITE 0
WRITE 0
ELEM up row          # 1 up/row(r0,w1,r1,r1,w0,r0,w1,r1)
READ 0
WRITE 1
READ 1
READ 1
WRITE 0
READ 0
WRITE 1
READ 1
ELEM down col        # 2 down(r1,r1,r1,r1,r1,r1,r1,w0)
READ 1
READ 1
READ 1
READ 1
READ 1
READ 1
READ 1
WRITE 0
ELEM down row        # 3 down/row(r0,r0,r0,r0,r0,r0,r0,r0)
READ 0
READ 0
READ 0
READ 0
READ 0
READ 0
READ 0
READ 0
ELEM up col          # 4 up(r0,w1,w0,w1,r1,w0,w1,r1)
READ 0
WRITE 1
WRITE 0
WRITE 1
READ 1
WRITE 0
WRITE 1
READ 1
ELEM down col        # 5 down(r1,w0,r0,w1,r1,w0,r0,w1)
READ 1
WRITE 0
READ 0
WRITE 1
READ 1
WRITE 0
READ 0
WRITE 1
ELEM up row          # 6 up/row(r1,r1,w0,r0,r0,w1,r1,w0)
READ 1
READ 1
WRITE 0
READ 0
READ 0
WRITE 1
READ 1
WRITE 0
END                  # word 63
