# =============================================================================
# march_c_minus_fast_row.uc : March C- with fast-row stepping in every element
# =============================================================================

EXPECT OK
ELEM up row          # 0 up(w0)
WRITE 0
ELEM up row          # 1 up(r0,w1)
READ 0
WRITE 1
ELEM up row          # 2 up(r1,w0)
READ 1
WRITE 0
ELEM down row        # 3 down(r0,w1)
READ 0
WRITE 1
ELEM down row        # 4 down(r1,w0)
READ 1
WRITE 0
ELEM up row          # 5 up(r0)
READ 0
END
