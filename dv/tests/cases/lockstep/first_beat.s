# =============================================================================
# first_beat.s : the first instructions use the reset values of the state
# =============================================================================

# Nothing is written before it is read: the outcome depends on STATE_RESET,
# so a restore from any other values changes what reaches the bus.

.org CODE_BASE
    add   r20, r20, r21
    xor   r22, r22, r20
    mulw  r24, r22, r21
    lui   r8, 0x40000
    sw    r20, DEV_LOG(r8)
    sw    r22, DEV_LOG(r8)
    sw    r24, DEV_LOG(r8)
    sw    r25, DEV_LOG(r8)
    sw    status, DEV_LOG(r8)
    sw    tvec, DEV_LOG(r8)
    sw    r26, DEV_LOG(r8)
    sw    r27, DEV_LOG(r8)
    halt
