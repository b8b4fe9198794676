# ============================================================================
# copy_align.S : block copies at alignments drawn per seed
# ============================================================================

# trace.py --seed draws these values and passes them to the preprocessor
# draw SRC_OFF  range  0 2047
# draw PAGED    choice 0 1
# draw FAR      choice 0x1080 -0x1080 0x1040 -0x10c0 0x1000 -0x1000 0x2000 -0x2008 0x808 -0x7f8
# draw NEAR     choice 1 -1 3 -5 8 -8 13 -24 40 -64 100 -200 384 -448
# draw SKEW     range  -7 7
# draw LEN      range  64 512

        .equ    SYS_EXIT,    93
        .equ    SRC_BASE,    0x2400
        .equ    BUF_SIZE,    0x5000
        .equ    GUARD,       8
        .equ    DIST,        PAGED * (FAR) + (1 - PAGED) * (NEAR)

# A round has at least ROUND_LOADS loads, and the rounds add up to 10,000 or more.
        .equ    ROUND_LOADS, 25 * LEN / 8 + 4 * GUARD
        .equ    ROUNDS,      (10000 + ROUND_LOADS - 1) / ROUND_LOADS

# ----------------------------------------------------------------------------
# Test sequence
# ----------------------------------------------------------------------------
        .section .text.start, "ax"
        .globl  _start
_start:
        la      s0, buffer
        li      s1, SRC_BASE + SRC_OFF
        li      s2, SRC_BASE + SRC_OFF + DIST + SKEW
        li      s3, LEN
        li      s4, 0x9e3779b97f4a7c15
        li      s8, ROUNDS

round:
        # Doubleword move
        jal     ra, fill_both
        add     a0, s0, s2
        add     a1, s0, s1
        mv      a2, s3
        jal     ra, double_move
        li      s5, 1
        jal     ra, check_copy

        # Byte move of the same blocks
        jal     ra, fill_both
        add     a0, s0, s2
        add     a1, s0, s1
        mv      a2, s3
        jal     ra, byte_move
        li      s5, 3
        jal     ra, check_copy

        # The key changes every round, so that a byte left over from an earlier
        # round cannot pass the check.
        li      t0, 0x6a09e667f3bcc908
        add     s4, s4, t0
        addi    s8, s8, -1
        bnez    s8, round

        li      a0, 0
exit:
        li      a7, SYS_EXIT
        ecall

# ----------------------------------------------------------------------------
# Pattern byte of buffer offset a0, returned in a0
# ----------------------------------------------------------------------------
pattern:
        mul     a0, a0, s4
        srli    a0, a0, 56
        ret

# ----------------------------------------------------------------------------
# Pattern over both blocks and their guard bytes
# ----------------------------------------------------------------------------
fill_both:
        mv      s6, ra
        addi    a3, s1, -GUARD
        addi    a4, s1, GUARD
        add     a4, a4, s3
        jal     ra, fill
        addi    a3, s2, -GUARD
        addi    a4, s2, GUARD
        add     a4, a4, s3
        jal     ra, fill
        mv      ra, s6
        ret

# Offsets a3 up to a4
fill:
        mv      s7, ra
fill_loop:
        bgeu    a3, a4, fill_done
        mv      a0, a3
        jal     ra, pattern
        add     t0, s0, a3
        sb      a0, 0(t0)
        addi    a3, a3, 1
        j       fill_loop
fill_done:
        mv      ra, s7
        ret

# ----------------------------------------------------------------------------
# Destination against the source pattern, guard bytes unchanged
# ----------------------------------------------------------------------------
check_copy:
        mv      s6, ra
        li      a3, -GUARD
        addi    a4, s3, GUARD
check_loop:
        bge     a3, a4, check_done
        add     t0, s2, a3
        add     t1, s0, t0
        lbu     t2, 0(t1)
        bltz    a3, check_guard
        bge     a3, s3, check_guard
        add     a0, s1, a3
        j       check_compare
check_guard:
        mv      a0, t0
check_compare:
        jal     ra, pattern
        bne     a0, t2, check_fail
        addi    a3, a3, 1
        j       check_loop
check_done:
        mv      ra, s6
        ret
check_fail:
        mv      a0, s5
        bltz    a3, check_fail_guard
        blt     a3, s3, exit
check_fail_guard:
        addi    a0, a0, 1
        j       exit

# ----------------------------------------------------------------------------
# Doubleword move (a0 destination, a1 source, a2 length)
# ----------------------------------------------------------------------------
# The destination is aligned by bytes first, so the source doublewords are
# misaligned whenever the distance is not a multiple of eight.
double_move:
        beq     a0, a1, double_done
        sub     t0, a0, a1
        bltu    t0, a2, double_backward
        li      t2, 8
forward_head:
        andi    t0, a0, 7
        beqz    t0, forward_double
        beqz    a2, double_done
        lbu     t1, 0(a1)
        sb      t1, 0(a0)
        addi    a0, a0, 1
        addi    a1, a1, 1
        addi    a2, a2, -1
        j       forward_head
forward_double:
        bltu    a2, t2, forward_tail
        ld      t1, 0(a1)
        sd      t1, 0(a0)
        addi    a0, a0, 8
        addi    a1, a1, 8
        addi    a2, a2, -8
        j       forward_double
forward_tail:
        beqz    a2, double_done
        lbu     t1, 0(a1)
        sb      t1, 0(a0)
        addi    a0, a0, 1
        addi    a1, a1, 1
        addi    a2, a2, -1
        j       forward_tail

        # From the end, when the destination overlaps the source from above
double_backward:
        add     a0, a0, a2
        add     a1, a1, a2
        li      t2, 8
backward_head:
        andi    t0, a0, 7
        beqz    t0, backward_double
        beqz    a2, double_done
        addi    a0, a0, -1
        addi    a1, a1, -1
        lbu     t1, 0(a1)
        sb      t1, 0(a0)
        addi    a2, a2, -1
        j       backward_head
backward_double:
        bltu    a2, t2, backward_tail
        addi    a0, a0, -8
        addi    a1, a1, -8
        ld      t1, 0(a1)
        sd      t1, 0(a0)
        addi    a2, a2, -8
        j       backward_double
backward_tail:
        beqz    a2, double_done
        addi    a0, a0, -1
        addi    a1, a1, -1
        lbu     t1, 0(a1)
        sb      t1, 0(a0)
        addi    a2, a2, -1
        j       backward_tail
double_done:
        ret

# ----------------------------------------------------------------------------
# Byte move (a0 destination, a1 source, a2 length)
# ----------------------------------------------------------------------------
byte_move:
        beq     a0, a1, byte_done
        sub     t0, a0, a1
        bltu    t0, a2, byte_backward
byte_forward:
        beqz    a2, byte_done
        lbu     t1, 0(a1)
        sb      t1, 0(a0)
        addi    a0, a0, 1
        addi    a1, a1, 1
        addi    a2, a2, -1
        j       byte_forward
byte_backward:
        add     a0, a0, a2
        add     a1, a1, a2
byte_backward_loop:
        beqz    a2, byte_done
        addi    a0, a0, -1
        addi    a1, a1, -1
        lbu     t1, 0(a1)
        sb      t1, 0(a0)
        addi    a2, a2, -1
        j       byte_backward_loop
byte_done:
        ret

# ----------------------------------------------------------------------------
# Data
# ----------------------------------------------------------------------------
        .section .bss
        .balign 4096
buffer:
        .skip   BUF_SIZE
