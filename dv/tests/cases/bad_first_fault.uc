# =============================================================================
# bad_first_fault.uc : two faults: the one at the lower word is reported
# =============================================================================

EXPECT PAUSE_IN_ELEM
ELEM up col          # 0 up(w0)
WRITE 0
ELEM up col pause    # 2 pause
READ 0               # 3 PAUSE_IN_ELEM, reported
ELEM up col          # 4 empty element, not reported
END
