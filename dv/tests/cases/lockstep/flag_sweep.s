# =============================================================================
# flag_sweep.s : dense stores with a sparse device read, for flags at any cycle
# =============================================================================

# Ten stores separate the device reads, so a flag that finds a device read
# being presented finds no older one still waiting for its compare.

.org CODE_BASE
    lui   r13, 0
    li    r8, DEVICE_BASE
    li    r9, DATA_BASE
    li    r20, 0x22220000
    addi  r11, r13, 8
sweep:
    sw    r20, 0(r9)
    sw    r11, DEV_SCRATCH(r8)
    sw    r20, 4(r9)
    sw    r11, 8(r9)
    sw    r20, DEV_FIFO(r8)
    lw    r21, DEV_COUNTER(r8)
    sw    r21, 12(r9)
    sw    r20, 16(r9)
    sw    r21, DEV_LOG(r8)
    sw    r20, 20(r9)
    sw    r11, 24(r9)
    sw    r20, 28(r9)
    sw    r21, 32(r9)
    addi  r20, r20, 0x111
    addi  r11, r11, -1
    bne   r11, r13, sweep
    halt
