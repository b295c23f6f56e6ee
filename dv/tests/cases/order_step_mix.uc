# =============================================================================
# order_step_mix.uc : order and stepping changing from element to element
# =============================================================================

EXPECT OK
ELEM down row        # 0 down/row(w1)
WRITE 1
ELEM up row          # 1 up/row(r1,w0,r0)
READ 1
WRITE 0
READ 0
ELEM down col        # 2 down/col(r0,w1)
READ 0
WRITE 1
ELEM up col          # 3 up/col(r1,w0,w1,r1)
READ 1
WRITE 0
WRITE 1
READ 1
ELEM down row        # 4 down/row(r1,w0)
READ 1
WRITE 0
ELEM up row          # 5 up/row(r0)
READ 0
END
