# =============================================================================
# smoke.s : ALU, memory, device and branch basics
# =============================================================================

.org CODE_BASE
    lui   r13, 0
    li    tvec, HANDLER
    li    r8, DEVICE_BASE
    li    r9, DATA_BASE

# arithmetic
    li    r20, 0x89abcdef
    li    r21, 0x01234567
    add   r22, r20, r21
    sub   r23, r20, r21
    xor   r24, r22, r23
    srai  r25, r20, 7
    mul   r26, r20, r21

# memory, with a read of a word just written
    sw    r22, 0(r9)
    sw    r23, 4(r9)
    lw    r27, 0(r9)
    sb    r24, 5(r9)
    lw    r28, 4(r9)
    lhu   r29, 6(r9)

# device writes and reads with side effects
    sw    r26, DEV_SCRATCH(r8)
    lw    r30, DEV_COUNTER(r8)
    lw    r30, DEV_COUNTER(r8)
    sw    r27, DEV_FIFO(r8)
    sw    r28, DEV_FIFO(r8)
    lw    r31, DEV_FIFO(r8)
    lw    r15, DEV_LEVEL(r8)
    lw    r16, DEV_SCRATCH(r8)

# a counted loop
    addi  r11, r13, 5
loop:
    add   r17, r17, r11
    sw    r17, 8(r9)
    addi  r11, r11, -1
    bne   r11, r13, loop

    sw    r17, DEV_LOG(r8)
    halt

.org HANDLER
    sw    cause, DEV_LOG(r8)
    ret
