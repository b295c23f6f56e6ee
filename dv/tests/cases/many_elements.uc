# =============================================================================
# many_elements.uc : 33 elements: element numbers past 31
# =============================================================================

EXPECT OK
ELEM up col          # 0 up(w1)
WRITE 1
ELEM up col pause    # 1 pause
ELEM up col pause    # 2 pause
ELEM up col pause    # 3 pause
ELEM up col pause    # 4 pause
ELEM up col pause    # 5 pause
ELEM up col pause    # 6 pause
ELEM up col pause    # 7 pause
ELEM up col pause    # 8 pause
ELEM up col pause    # 9 pause
ELEM up col pause    # 10 pause
ELEM up col pause    # 11 pause
ELEM up col pause    # 12 pause
ELEM up col pause    # 13 pause
ELEM up col pause    # 14 pause
ELEM up col pause    # 15 pause
ELEM up col pause    # 16 pause
ELEM up col pause    # 17 pause
ELEM up col pause    # 18 pause
ELEM up col pause    # 19 pause
ELEM up col pause    # 20 pause
ELEM up col pause    # 21 pause
ELEM up col pause    # 22 pause
ELEM up col pause    # 23 pause
ELEM up col pause    # 24 pause
ELEM up col pause    # 25 pause
ELEM up col pause    # 26 pause
ELEM up col pause    # 27 pause
ELEM up col pause    # 28 pause
ELEM up col pause    # 29 pause
ELEM up col pause    # 30 pause
ELEM up col pause    # 31 pause
ELEM down row        # 32 down/row(r1)
READ 1
END
