# =============================================================================
# only_pause.uc : one pause element and no operation
# =============================================================================

EXPECT OK
ELEM up col pause    # 0 pause
END
