# =============================================================================
# fault_analysis.uc : fault-analysis algorithm with two retention pauses
# =============================================================================

EXPECT OK
ELEM up col          # 0 up(w0)
WRITE 0
ELEM up col          # 1 up(r0,w1,r1)
READ 0
WRITE 1
READ 1
ELEM up col          # 2 up(r1,w0,r0)
READ 1
WRITE 0
READ 0
ELEM down col        # 3 down(r0,w1,r1)
READ 0
WRITE 1
READ 1
ELEM down col        # 4 down(r1,w0,r0)
READ 1
WRITE 0
READ 0
ELEM up col pause    # 5 pause
ELEM up col          # 6 up(r0,w1)
READ 0
WRITE 1
ELEM up col pause    # 7 pause
ELEM up col          # 8 up(r1)
READ 1
END
