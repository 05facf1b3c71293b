# =============================================================================
# store_burst.s : back-to-back stores and device reads
# =============================================================================

# Stores and device reads come as densely as the core can present them, so a
# flag raised at almost any cycle finds one in the flag cycle or just after.

.org CODE_BASE
    lui   r13, 0
    li    tvec, HANDLER
    li    r8, DEVICE_BASE
    li    r9, DATA_BASE
    li    r20, 0x11110000
    addi  r11, r13, 12
burst:
    sw    r20, 0(r9)
    sw    r20, DEV_SCRATCH(r8)
    sw    r11, 4(r9)
    sw    r20, DEV_FIFO(r8)
    sw    r11, 8(r9)
    sw    r20, 12(r9)
    lw    r21, DEV_COUNTER(r8)
    sw    r21, 16(r9)
    lw    r22, DEV_FIFO(r8)
    sw    r22, DEV_LOG(r8)
    lw    r23, DEV_LFSR(r8)
    sw    r23, 20(r9)
    addi  r20, r20, 0x101
    addi  r11, r11, -1
    bne   r11, r13, burst
    halt

.org HANDLER
    sw    cause, DEV_LOG(r8)
    ret
