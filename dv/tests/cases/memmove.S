# ============================================================================
# memmove.S : overlapping block moves with misaligned words
# ============================================================================

        .equ    AREA_SIZE, 320
        .equ    PASSES,    5
        .equ    SYS_EXIT,  93

# ----------------------------------------------------------------------------
# Test loop
# ----------------------------------------------------------------------------
        .section .text.start, "ax"
        .globl  _start
_start:
        li      s5, 1
        li      s6, PASSES

# Each pass starts from the area that the last one left
next_pass:
        la      s0, cases
        la      s1, cases_end

next_case:
        bgeu    s0, s1, pass_done
        lhu     s2, 0(s0)
        lhu     s3, 2(s0)
        lhu     s4, 4(s0)
        addi    s0, s0, 6

        # Word move in the area
        la      t6, area
        add     a0, t6, s2
        add     a1, t6, s3
        mv      a2, s4
        jal     ra, memmove

        # Byte move in the mirror
        la      t6, mirror
        add     a0, t6, s2
        add     a1, t6, s3
        mv      a2, s4
        jal     ra, bytemove

        # Compare area and mirror
        la      t2, area
        la      t3, mirror
        li      t4, AREA_SIZE / 8
compare:
        ld      t0, 0(t2)
        ld      t1, 0(t3)
        bne     t0, t1, fail
        addi    t2, t2, 8
        addi    t3, t3, 8
        addi    t4, t4, -1
        bnez    t4, compare

        addi    s5, s5, 1
        j       next_case

pass_done:
        addi    s6, s6, -1
        bnez    s6, next_pass

        li      a0, 0
        j       exit
fail:
        mv      a0, s5
exit:
        li      a7, SYS_EXIT
        ecall

# ----------------------------------------------------------------------------
# Word move (a0 destination, a1 source, a2 length)
# ----------------------------------------------------------------------------
memmove:
        beq     a0, a1, move_done
        bltu    a1, a0, move_backward

        # Forward, widest first
        li      t1, 8
forward_double:
        bltu    a2, t1, forward_word
        ld      t0, 0(a1)
        sd      t0, 0(a0)
        addi    a1, a1, 8
        addi    a0, a0, 8
        addi    a2, a2, -8
        j       forward_double
forward_word:
        li      t1, 4
        bltu    a2, t1, forward_half
        lw      t0, 0(a1)
        sw      t0, 0(a0)
        addi    a1, a1, 4
        addi    a0, a0, 4
        addi    a2, a2, -4
forward_half:
        li      t1, 2
        bltu    a2, t1, forward_byte
        lh      t0, 0(a1)
        sh      t0, 0(a0)
        addi    a1, a1, 2
        addi    a0, a0, 2
        addi    a2, a2, -2
forward_byte:
        beqz    a2, move_done
        lbu     t0, 0(a1)
        sb      t0, 0(a0)
        ret

        # Backward from the end
move_backward:
        add     a0, a0, a2
        add     a1, a1, a2
        li      t1, 8
backward_double:
        bltu    a2, t1, backward_word
        addi    a1, a1, -8
        addi    a0, a0, -8
        ld      t0, 0(a1)
        sd      t0, 0(a0)
        addi    a2, a2, -8
        j       backward_double
backward_word:
        li      t1, 4
        bltu    a2, t1, backward_half
        addi    a1, a1, -4
        addi    a0, a0, -4
        lwu     t0, 0(a1)
        sw      t0, 0(a0)
        addi    a2, a2, -4
backward_half:
        li      t1, 2
        bltu    a2, t1, backward_byte
        addi    a1, a1, -2
        addi    a0, a0, -2
        lhu     t0, 0(a1)
        sh      t0, 0(a0)
        addi    a2, a2, -2
backward_byte:
        beqz    a2, move_done
        lb      t0, -1(a1)
        sb      t0, -1(a0)
move_done:
        ret

# ----------------------------------------------------------------------------
# Byte move (a0 destination, a1 source, a2 length)
# ----------------------------------------------------------------------------
bytemove:
        bltu    a1, a0, byte_backward
byte_forward:
        beqz    a2, byte_done
        lbu     t0, 0(a1)
        sb      t0, 0(a0)
        addi    a1, a1, 1
        addi    a0, a0, 1
        addi    a2, a2, -1
        j       byte_forward
byte_backward:
        add     a0, a0, a2
        add     a1, a1, a2
byte_backward_loop:
        beqz    a2, byte_done
        addi    a1, a1, -1
        addi    a0, a0, -1
        lbu     t0, 0(a1)
        sb      t0, 0(a0)
        addi    a2, a2, -1
        j       byte_backward_loop
byte_done:
        ret

# ----------------------------------------------------------------------------
# Moves (destination offset, source offset, length)
# ----------------------------------------------------------------------------
        .section .rodata
        .balign 2
cases:
        .half   3,   61,  150
        .half   70,  5,   180
        .half   129, 131, 100
        .half   200, 197, 90
        .half   8,   16,  64
        .half   40,  33,  7
        .half   250, 10,  64
        .half   1,   0,   319
        .half   0,   1,   319
        .half   155, 150, 13
        .half   61,  62,  3
cases_end:

# ----------------------------------------------------------------------------
# Area and mirror
# ----------------------------------------------------------------------------
# The area is placed 160 bytes below a page boundary to make the moves cross
# pages as well as lines.
        .data
        .balign 4096
        .skip   4096 - 160
area:
        .set    i, 0
        .rept   AREA_SIZE
        .byte   (i * 37 + 11) & 0xff
        .set    i, i + 1
        .endr

        .balign 64
mirror:
        .set    i, 0
        .rept   AREA_SIZE
        .byte   (i * 37 + 11) & 0xff
        .set    i, i + 1
        .endr
