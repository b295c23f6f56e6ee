# =============================================================================
# after_end_ignored.uc : malformed words after END are not checked
# =============================================================================

EXPECT OK
ELEM up col          # 0 up(w0)
WRITE 0
ELEM up col          # 2 up(r0)
READ 0
END                  # 4
READ 1               # ignored
ELEM up col
ELEM up col
