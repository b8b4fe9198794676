# ============================================================================
# store_loop.S : mixed-size stores with partial overwrites
# ============================================================================

        .equ    BUFFER_SIZE, 512
        .equ    ROUNDS,      79
        .equ    STORES,      48
        .equ    SPAN,        504
        .equ    SYS_EXIT,    93

# ----------------------------------------------------------------------------
# Scattered stores, sizes 1 to 8
# ----------------------------------------------------------------------------
# Each store goes to the buffer at its own size and to the reference buffer
# as single bytes, so the two must agree after every round.
        .section .text.start, "ax"
        .globl  _start
_start:
        la      s0, buffer
        la      s1, reference
        li      s2, 0
        li      s3, 0
        li      s4, SPAN
        la      t0, golden
        ld      s5, 0(t0)
        li      s7, 1
        li      s8, ROUNDS

round:
        addi    s3, s3, STORES

scatter:
        mul     s7, s7, s5
        addi    s7, s7, 1
        srli    t0, s7, 33
        remu    t0, t0, s4
        addi    t1, s2, 1
        mul     t1, t1, s5
        andi    t2, s2, 3
        add     t3, s0, t0
        add     t4, s1, t0

        li      t5, 1
        beqz    t2, store_byte
        li      t5, 2
        li      t6, 1
        beq     t2, t6, store_half
        li      t5, 4
        li      t6, 2
        beq     t2, t6, store_word
        li      t5, 8
        sd      t1, 0(t3)
        j       reference_bytes
store_word:
        sw      t1, 0(t3)
        j       reference_bytes
store_half:
        sh      t1, 0(t3)
        j       reference_bytes
store_byte:
        sb      t1, 0(t3)

reference_bytes:
        sb      t1, 0(t4)
        srli    t1, t1, 8
        addi    t4, t4, 1
        addi    t5, t5, -1
        bnez    t5, reference_bytes

        addi    s2, s2, 1
        bne     s2, s3, scatter

# ----------------------------------------------------------------------------
# Compare both buffers
# ----------------------------------------------------------------------------
        mv      t3, s0
        mv      t4, s1
        li      t5, BUFFER_SIZE / 8
        li      a0, 1
compare:
        ld      t0, 0(t3)
        ld      t1, 0(t4)
        bne     t0, t1, exit
        addi    t3, t3, 8
        addi    t4, t4, 8
        addi    t5, t5, -1
        bnez    t5, compare

        addi    s8, s8, -1
        bnez    s8, round

# ----------------------------------------------------------------------------
# Loads over several older stores
# ----------------------------------------------------------------------------
        la      s6, straddle
        li      t0, 0x11223344
        li      t1, -0x2345679
        sw      t0, 0(s6)
        sw      t1, 4(s6)
        ld      t2, 0(s6)
        slli    t3, t1, 32
        slli    t4, t0, 32
        srli    t4, t4, 32
        or      t3, t3, t4
        li      a0, 2
        bne     t2, t3, exit

        # Line-crossing load over byte and half stores
        li      t0, 0x5a
        sb      t0, 61(s6)
        li      t0, -2
        sh      t0, 62(s6)
        li      t0, 0x7788
        sh      t0, 64(s6)
        lw      t1, 61(s6)
        li      t2, 0xffffffff88fffe5a
        li      a0, 3
        bne     t1, t2, exit
        lwu     t1, 62(s6)
        li      t2, 0x7788fffe
        li      a0, 4
        bne     t1, t2, exit

        # Dense line fill
        mv      t3, s0
        li      t5, BUFFER_SIZE / 8
        li      t1, -1
fill:
        sd      t1, 0(t3)
        addi    t1, t1, -3
        addi    t3, t3, 8
        addi    t5, t5, -1
        bnez    t5, fill
        ld      t0, -8(t3)
        li      a0, 5
        li      t2, -1 - 3 * (BUFFER_SIZE / 8 - 1)
        bne     t0, t2, exit

# ----------------------------------------------------------------------------
# Register spills through the stack pointer
# ----------------------------------------------------------------------------
        la      sp, frame_end
        addi    sp, sp, -48
        sd      s0, 0(sp)
        sd      s1, 8(sp)
        sd      s5, 16(sp)
        sw      s2, 24(sp)
        sw      s4, 28(sp)
        sd      s7, 40(sp)
        ld      a1, 0(sp)
        ld      a2, 8(sp)
        ld      a3, 16(sp)
        lw      a4, 24(sp)
        lw      a5, 28(sp)
        ld      a6, 40(sp)
        addi    sp, sp, 48
        li      a0, 6
        bne     a1, s0, exit
        bne     a2, s1, exit
        bne     a3, s5, exit
        bne     a4, s2, exit
        bne     a5, s4, exit
        bne     a6, s7, exit

        li      a0, 0
exit:
        li      a7, SYS_EXIT
        ecall

# ----------------------------------------------------------------------------
# Data
# ----------------------------------------------------------------------------
        .section .rodata
        .balign 8
golden:
        .dword  0x9e3779b97f4a7c15

        .bss
        .balign 64
buffer:
        .skip   BUFFER_SIZE
reference:
        .skip   BUFFER_SIZE
straddle:
        .skip   128
frame:
        .skip   64
frame_end:
