# ============================================================================
# producer_consumer.S : ring buffer handoff ordered by fences
# ============================================================================

        .equ    SLOTS,       8
        .equ    SLOT_SIZE,   12
        .equ    ROUNDS,      504
        .equ    SYS_EXIT,    93

        # Slot fields
        .equ    PAYLOAD,     0
        .equ    SEQUENCE,    8

# ----------------------------------------------------------------------------
# Rounds of one producer batch then one consumer batch
# ----------------------------------------------------------------------------
# One hart plays both sides. The fences stand where a producer and a consumer
# on two harts would need them.
        .section .text.start, "ax"
        .globl  _start
_start:
        la      s0, ring
        la      s1, tail_index
        la      s2, head_index
        li      s3, 0
        li      s4, 0
        li      s5, 0
        li      s6, 0
        la      t0, multiplier
        ld      s7, 0(t0)
        li      s8, SLOT_SIZE
        li      s9, 0

round:
        andi    s10, s9, SLOTS - 1
        addi    s10, s10, 1

# ----------------------------------------------------------------------------
# Producer
# ----------------------------------------------------------------------------
produce:
        lw      t0, 0(s1)
        andi    t1, t0, SLOTS - 1
        mul     t1, t1, s8
        add     t1, t1, s0
        addi    s3, s3, 1
        mul     t2, s3, s7
        sd      t2, PAYLOAD(t1)
        sw      s3, SEQUENCE(t1)
        add     s5, s5, t2
        fence   w, w
        addi    t0, t0, 1
        sw      t0, 0(s1)
        addi    s10, s10, -1
        bnez    s10, produce

        fence.tso

# ----------------------------------------------------------------------------
# Consumer
# ----------------------------------------------------------------------------
        lw      t3, 0(s1)
        fence   r, r
consume:
        lw      t0, 0(s2)
        beq     t0, t3, consumed
        andi    t1, t0, SLOTS - 1
        mul     t1, t1, s8
        add     t1, t1, s0
        ld      t2, PAYLOAD(t1)
        lw      t4, SEQUENCE(t1)
        addi    s4, s4, 1
        li      a0, 1
        bne     t4, s4, exit
        add     s6, s6, t2
        fence   r, rw
        addi    t0, t0, 1
        sw      t0, 0(s2)
        j       consume

consumed:
        fence   rw, rw
        addi    s9, s9, 1
        li      t0, ROUNDS
        bne     s9, t0, round

# ----------------------------------------------------------------------------
# Sums of both sides
# ----------------------------------------------------------------------------
        fence   iorw, iorw
        li      a0, 2
        bne     s5, s6, exit
        li      a0, 3
        bne     s3, s4, exit
        li      a0, 0
exit:
        li      a7, SYS_EXIT
        ecall

# ----------------------------------------------------------------------------
# Data
# ----------------------------------------------------------------------------
        .section .rodata
        .balign 8
multiplier:
        .dword  0xd6e8feb86659fd93

        .bss
        .balign 64
tail_index:
        .word   0
        .balign 64
head_index:
        .word   0
        .balign 64
ring:
        .skip   SLOTS * SLOT_SIZE
