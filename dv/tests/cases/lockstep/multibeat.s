# =============================================================================
# multibeat.s : instructions of two, three and four retire beats
# =============================================================================

# Each multi-beat instruction writes values that the rest of the program
# sends out, so a beat lost to a partial checkpoint shows on the bus.

.org CODE_BASE
    lui   r13, 0
    li    tvec, HANDLER
    li    r8, DEVICE_BASE
    li    r9, DATA_BASE
    li    r20, 0x7fff1234
    li    r21, 0x00054321

    mulw  r22, r20, r21
    sw    r22, DEV_LOG(r8)
    sw    r23, DEV_LOG(r8)

    xchg  r20, r21
    sw    r20, DEV_LOG(r8)
    sw    r21, DEV_LOG(r8)

    zero3 r24
    add   r27, r24, r25
    add   r27, r27, r26
    sw    r27, DEV_LOG(r8)

    addi  r10, r9, 16
    sw    r22, 16(r9)
    sw    r23, 20(r9)
    lwp   r28, (r10), 4
    lwp   r29, (r10), 4
    sw    r10, DEV_LOG(r8)
    sw    r29, DEV_LOG(r8)

    scall 0x21
    sw    epc, DEV_LOG(r8)
    scall 0x42
    sw    tval, DEV_LOG(r8)

    mulw  r22, r22, r21
    xchg  r22, r23
    sw    r22, DEV_LOG(r8)
    sw    r23, DEV_LOG(r8)
    halt

.org HANDLER
    sw    cause, DEV_LOG(r8)
    ret
