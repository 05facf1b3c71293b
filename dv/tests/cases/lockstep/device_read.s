# =============================================================================
# device_read.s : device reads with long system latency
# =============================================================================

# The counter reads are slowed down by the testbench, so a flag raised while
# one is released and awaiting its answer is fatal (DEVICE_READ).

.org CODE_BASE
    lui   r13, 0
    li    r8, DEVICE_BASE
    li    r9, DATA_BASE
    addi  r11, r13, 6
again:
    addi  r20, r20, 3
    sw    r20, 0(r9)
    lw    r21, DEV_COUNTER(r8)
    add   r22, r22, r21
    sw    r22, DEV_LOG(r8)
    addi  r11, r11, -1
    bne   r11, r13, again
    halt
