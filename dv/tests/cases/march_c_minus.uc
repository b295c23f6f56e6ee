# =============================================================================
# march_c_minus.uc : March C- as a microcode program
# =============================================================================

EXPECT OK
ELEM up col          # 0 up(w0)
WRITE 0
ELEM up col          # 1 up(r0,w1)
READ 0
WRITE 1
ELEM up col          # 2 up(r1,w0)
READ 1
WRITE 0
ELEM down col        # 3 down(r0,w1)
READ 0
WRITE 1
ELEM down col        # 4 down(r1,w0)
READ 1
WRITE 0
ELEM up col          # 5 up(r0)
READ 0
END
