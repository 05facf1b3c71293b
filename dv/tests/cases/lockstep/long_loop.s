# =============================================================================
# long_loop.s : a long mixed loop for repeated and permanent faults
# =============================================================================

.org CODE_BASE
    lui   r13, 0
    li    tvec, HANDLER
    li    r8, DEVICE_BASE
    li    r9, DATA_BASE
    li    r20, 0x13579bdf
    addi  r11, r13, 60
spin:
    mulw  r22, r20, r11
    add   r20, r20, r22
    andi  r24, r11, 0x3c
    add   r25, r9, r24
    sw    r20, 0(r25)
    lw    r26, 4(r25)
    xor   r20, r20, r26
    ori   status, status, 0x40
    xori  status, status, 0x40
    sw    r20, DEV_SCRATCH(r8)
    lw    r27, DEV_COUNTER(r8)
    add   r20, r20, r27
    addi  r11, r11, -1
    bne   r11, r13, spin
    sw    r20, DEV_LOG(r8)
    halt

.org HANDLER
    sw    cause, DEV_LOG(r8)
    ret
