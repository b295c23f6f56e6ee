# =============================================================================
# retention_pause.uc : pause elements between writes and reads for retention
# =============================================================================

EXPECT OK
ELEM up col          # 0 up(w1)
WRITE 1
ELEM up col pause    # 1 pause
ELEM up col          # 2 up(r1,w0)
READ 1
WRITE 0
ELEM down col pause  # 3 pause
ELEM down row        # 4 down/row(r0)
READ 0
END
