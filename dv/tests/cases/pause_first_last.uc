# =============================================================================
# pause_first_last.uc : pause elements at the start and end of the program
# =============================================================================

EXPECT OK
ELEM up col pause    # 0 pause
ELEM up col          # 1 up(w0)
WRITE 0
ELEM up col pause    # 2 pause
ELEM up col pause    # 3 pause
ELEM down col        # 4 down(r0,w1)
READ 0
WRITE 1
ELEM up row          # 5 up/row(r1)
READ 1
ELEM up col pause    # 6 pause
END
