# ============================================================================
# page_streams.S : doubleword streams through three separate pages
# ============================================================================

        .equ    PAGE_SIZE, 4096
        .equ    WORDS,     512
        .equ    ROUNDS,    10
        .equ    SYS_EXIT,  93

# ----------------------------------------------------------------------------
# Test loop
# ----------------------------------------------------------------------------
        .section .text.start, "ax"
        .globl  _start
_start:
        li      s6, ROUNDS
        li      s7, 0
        li      s8, -1

next_round:
        la      s0, page_a
        la      s1, page_b
        la      s2, page_c
        li      s3, WORDS

        # Copy from page A to page B
copy:
        ld      t0, 0(s0)
        sd      t0, 0(s1)
        addi    s0, s0, 8
        addi    s1, s1, 8
        addi    s3, s3, -1
        bnez    s3, copy

        # Stores to pages B and C, then a load from page A
        la      s0, page_a
        la      s1, page_b
        la      s2, page_c
        li      s3, WORDS
stores:
        sd      s3, 0(s1)
        sd      s8, 0(s2)
        ld      t0, 0(s0)
        add     s7, s7, t0
        addi    s0, s0, 8
        addi    s1, s1, 8
        addi    s2, s2, 8
        addi    s3, s3, -1
        bnez    s3, stores

        addi    s6, s6, -1
        bnez    s6, next_round

        # Sum of page A over every round, and the last words written
        li      t1, ROUNDS * (WORDS * (WORDS - 1) / 2)
        li      a0, 1
        bne     s7, t1, exit
        la      s1, page_b
        ld      t0, 0(s1)
        li      t1, WORDS
        li      a0, 2
        bne     t0, t1, exit
        la      s2, page_c + 8 * (WORDS - 1)
        ld      t0, 0(s2)
        li      a0, 3
        bne     t0, s8, exit
        li      a0, 0
exit:
        li      a7, SYS_EXIT
        ecall

# ----------------------------------------------------------------------------
# Data, one page each
# ----------------------------------------------------------------------------
        .data
        .balign PAGE_SIZE
page_a:
        .set    value, 0
        .rept   WORDS
        .dword  value
        .set    value, value + 1
        .endr

        .bss
        .balign PAGE_SIZE
page_b:
        .zero   PAGE_SIZE
page_c:
        .zero   PAGE_SIZE
