# =============================================================================
# interrupts.s : interrupt entry and return through the device lines
# =============================================================================

# A line is raised by a device write and made visible by a device read before
# STATUS.IE is set, so the interrupt is taken after exactly that instruction.

.org CODE_BASE
    lui   r13, 0
    li    tvec, HANDLER
    li    r8, DEVICE_BASE
    li    r9, DATA_BASE
    lui   r12, 0x80000

    li    r20, 0x0005
    sw    r20, DEV_IRQ_SET(r8)
    lw    r21, DEV_IRQ_STATE(r8)
    rdin  r22, irq
    mv    imask, r20
    or    status, status, r12
    xor   status, status, r12
    sw    r22, DEV_LOG(r8)

    li    r20, 0x8000
    sw    r20, DEV_IRQ_SET(r8)
    lw    r21, DEV_IRQ_STATE(r8)
    or    status, status, r12
    sw    r21, DEV_LOG(r8)
    li    imask, 0x8000
    addi  r23, r23, 1
    xor   status, status, r12
    sw    r23, DEV_LOG(r8)
    halt

.org HANDLER
    sw    cause, DEV_LOG(r8)
    sw    epc, DEV_LOG(r8)
    lui   r6, 0x80000
    and   r7, cause, r6
    beq   r7, r6, handler_irq
    ret
handler_irq:
    andi  r7, cause, 0x1f
    addi  r6, r13, 1
    sll   r6, r6, r7
    sw    r6, DEV_IRQ_CLR(r8)
    lw    r7, DEV_IRQ_STATE(r8)
    ret
