# ============================================================================
# list_walk.S : linked-list walk over misaligned nodes
# ============================================================================

        .equ    NODES,       48
        .equ    NODE_SIZE,   21
        .equ    PASSES,      21
        .equ    SYS_EXIT,    93

        # Node fields
        .equ    NEXT,        0
        .equ    VALUE,       8
        .equ    WEIGHT,      12
        .equ    TAG,         14
        .equ    COUNT,       15
        .equ    LAST_PASS,   19

# ----------------------------------------------------------------------------
# Link the nodes in permuted order
# ----------------------------------------------------------------------------
        .section .text.start, "ax"
        .globl  _start
_start:
        la      s0, nodes
        la      s1, order
        li      s2, NODE_SIZE
        li      s3, NODES - 1

        lbu     t0, 0(s1)
        mul     t0, t0, s2
        add     t0, t0, s0
        la      t1, head
        sd      t0, 0(t1)

link:
        lbu     t1, 1(s1)
        mul     t1, t1, s2
        add     t1, t1, s0
        sd      t1, NEXT(t0)
        mv      t0, t1
        addi    s1, s1, 1
        addi    s3, s3, -1
        bnez    s3, link
        sd      zero, NEXT(t0)

# ----------------------------------------------------------------------------
# Walk the list, counting visits
# ----------------------------------------------------------------------------
        li      s4, 1
walk_pass:
        la      t0, head
        ld      t0, 0(t0)
        li      s5, 0
        li      s6, 0
walk:
        lw      t1, VALUE(t0)
        add     s5, s5, t1
        lhu     t1, WEIGHT(t0)
        add     s5, s5, t1
        lb      t1, TAG(t0)
        add     s5, s5, t1
        lw      t1, COUNT(t0)
        addi    t1, t1, 1
        sw      t1, COUNT(t0)
        sh      s4, LAST_PASS(t0)
        addi    s6, s6, 1
        ld      t0, NEXT(t0)
        bnez    t0, walk

        li      a0, 1
        li      t1, NODES
        bne     s6, t1, exit

        # Sequential sum must match the walk
        la      t0, nodes
        li      t2, NODES
        li      s7, 0
sweep:
        lw      t1, VALUE(t0)
        add     s7, s7, t1
        lhu     t1, WEIGHT(t0)
        add     s7, s7, t1
        lb      t1, TAG(t0)
        add     s7, s7, t1
        li      a0, 3
        lw      t1, COUNT(t0)
        bne     t1, s4, exit
        lh      t1, LAST_PASS(t0)
        bne     t1, s4, exit
        addi    t0, t0, NODE_SIZE
        addi    t2, t2, -1
        bnez    t2, sweep

        li      a0, 2
        bne     s5, s7, exit

        addi    s4, s4, 1
        li      t1, PASSES
        ble     s4, t1, walk_pass

        li      a0, 0
exit:
        li      a7, SYS_EXIT
        ecall

# ----------------------------------------------------------------------------
# Visit order and nodes
# ----------------------------------------------------------------------------
        .section .rodata
order:
        .set    i, 0
        .rept   NODES
        .byte   (i * 29 + 5) % NODES
        .set    i, i + 1
        .endr

        .data
        .balign 8
head:
        .dword  0

# Nodes start three bytes past a line and have an odd size, so most fields
# are misaligned and some cross lines.
        .balign 64
        .skip   3
nodes:
        .set    i, 0
        .rept   NODES
        .dword  0
        .word   (i * 7919) - 160000
        .half   (i * 131) & 0xffff
        .byte   (i * 29 + 3) & 0xff
        .word   0
        .half   0
        .set    i, i + 1
        .endr
