# ============================================================================
# atomic_counter.S : counters under LR/SC and AMOs
# ============================================================================

        .equ    ROUNDS,      200
        .equ    STEP,        3
        .equ    SYS_EXIT,    93

# ----------------------------------------------------------------------------
# Counter rounds
# ----------------------------------------------------------------------------
        .section .text.start, "ax"
        .globl  _start
_start:
        la      s0, counter_word
        la      s1, counter_double
        la      s2, tally
        li      s3, ROUNDS
        li      s4, STEP

round:
        # Word increment by LR/SC
retry_word:
        lr.w    t0, (s0)
        addi    t0, t0, 1
        sc.w    t1, t0, (s0)
        bnez    t1, retry_word

        # Double increment by LR/SC with ordering bits
retry_double:
        lr.d.aq t0, (s1)
        addi    t0, t0, 1
        sc.d.rl t1, t0, (s1)
        bnez    t1, retry_double

        # AMO adds in each ordering flavour
        amoadd.d      t2, s4, (s1)
        amoadd.d.aq   t2, s4, (s1)
        amoadd.d.rl   t2, s4, (s1)
        amoadd.d.aqrl t2, s4, (s1)
        amoadd.w.aqrl t3, s4, (s2)

        # Plain loads see the atomic results
        lw      t4, 0(s0)
        ld      t5, 0(s1)
        lh      t6, 0(s2)

        addi    s3, s3, -1
        bnez    s3, round

# ----------------------------------------------------------------------------
# Final counts
# ----------------------------------------------------------------------------
        li      a0, 1
        li      t0, ROUNDS
        bne     t4, t0, exit
        li      a0, 2
        li      t0, ROUNDS * (1 + 4 * STEP)
        bne     t5, t0, exit
        li      a0, 3
        lw      t0, 0(s2)
        li      t1, ROUNDS * STEP - 1000
        bne     t0, t1, exit

# ----------------------------------------------------------------------------
# Other AMO functions
# ----------------------------------------------------------------------------
        la      s5, scratch
        li      t0, -5
        amoswap.w   t1, t0, (s5)
        li      t0, 0x00ff
        amoor.w     t1, t0, (s5)
        li      t0, 0x0f0f
        amoand.w    t1, t0, (s5)
        li      t0, 0x3c
        amoxor.w    t1, t0, (s5)
        li      t0, -7
        amomin.w    t1, t0, (s5)
        li      t0, 100
        amomax.w    t1, t0, (s5)
        li      t0, -1
        amominu.w   t1, t0, (s5)
        li      t0, -2
        amomaxu.w   t2, t0, (s5)
        li      a0, 4
        li      t3, 100
        bne     t2, t3, exit
        lwu     t1, 0(s5)
        li      t3, 0xfffffffe
        bne     t1, t3, exit

        addi    s7, s5, 8
        li      t0, 0x8000000000000000
        amomaxu.d   t1, t0, (s7)
        amomin.d    t1, t0, (s7)
        li      t0, 0x123456789
        amoxor.d    t1, t0, (s7)
        amoswap.d   t2, t0, (s7)
        li      a0, 5
        li      t3, 0x8000000123456789
        bne     t2, t3, exit

# ----------------------------------------------------------------------------
# Failing store-conditionals
# ----------------------------------------------------------------------------
        # A second SC has no reservation left
        lr.d    t0, (s7)
        sc.d    t1, t0, (s7)
        sc.d    t2, zero, (s7)
        li      a0, 6
        bnez    t1, exit
        beqz    t2, exit

        # An SC to another line fails, because the reservation covers the LR's whole line
        la      s6, other_line
        lr.w    t0, (s5)
        sc.w    t1, zero, (s6)
        li      a0, 7
        beqz    t1, exit
        lw      t0, 0(s6)
        li      t1, 0x600d
        bne     t0, t1, exit

        li      a0, 0
exit:
        li      a7, SYS_EXIT
        ecall

# ----------------------------------------------------------------------------
# Data
# ----------------------------------------------------------------------------
        .data
        .balign 64
counter_word:
        .word   0
        .balign 8
counter_double:
        .dword  0
tally:
        .word   -1000
        .balign 64
scratch:
        .word   0x1234
        .word   0
        .dword  0x7fffffffffffffff
        .balign 64
other_line:
        .word   0x600d
