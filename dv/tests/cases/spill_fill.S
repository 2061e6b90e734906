/* ========================================================================== */
/* spill_fill.S : register spills and fills of a call chain                   */
/* ========================================================================== */

#define ITERATIONS 48

        .text
        .globl  main

/* Driver loop */
main:
        addi    sp, sp, -32
        sd      ra, 24(sp)
        sd      s0, 16(sp)
        sd      s1, 8(sp)
        sd      s2, 0(sp)
        li      s0, 0
        li      s1, ITERATIONS
        li      s2, 0
        li      t0, 0x9e3779b97f4a7c15
.Lmain_loop:
        mul     a0, s0, t0
        xor     a0, a0, s2
        call    frame_outer
        add     s2, s2, a0
        addi    s0, s0, 1
        blt     s0, s1, .Lmain_loop
        mv      a0, s2
        ld      s2, 0(sp)
        ld      s1, 8(sp)
        ld      s0, 16(sp)
        ld      ra, 24(sp)
        addi    sp, sp, 32
        ret

/* Outer frame with word, half and byte locals */
frame_outer:
        addi    sp, sp, -64
        sd      ra, 56(sp)
        sd      s0, 48(sp)
        sd      s1, 40(sp)
        sd      s2, 32(sp)
        sw      a0, 28(sp)
        sh      a0, 26(sp)
        sb      a0, 25(sp)
        srli    t1, a0, 32
        sw      t1, 20(sp)
        mv      s0, a0
        slli    s1, a0, 7
        xor     s1, s1, a0
        srai    s2, a0, 13
        mv      a0, s1
        call    frame_middle
        lw      t0, 28(sp)
        lh      t1, 26(sp)
        lbu     t2, 25(sp)
        lwu     t3, 20(sp)
        add     a0, a0, t0
        add     a0, a0, t1
        add     a0, a0, t2
        add     a0, a0, t3
        add     a0, a0, s2
        xor     a0, a0, s0
        ld      s2, 32(sp)
        ld      s1, 40(sp)
        ld      s0, 48(sp)
        ld      ra, 56(sp)
        addi    sp, sp, 64
        ret

/* Middle frame, two leaf calls between spill and fill */
frame_middle:
        addi    sp, sp, -48
        sd      ra, 40(sp)
        sd      s0, 32(sp)
        sd      s1, 24(sp)
        sd      a0, 16(sp)
        srai    t0, a0, 32
        sw      t0, 12(sp)
        sh      a0, 10(sp)
        sb      a0, 9(sp)
        srli    t1, a0, 8
        sb      t1, 8(sp)
        mv      s0, a0
        not     a1, a0
        call    leaf
        mv      s1, a0
        srli    a0, s0, 3
        addi    a1, s1, 77
        call    leaf
        ld      t0, 16(sp)
        lw      t1, 12(sp)
        lhu     t2, 10(sp)
        lb      t3, 9(sp)
        lbu     t4, 8(sp)
        add     a0, a0, t0
        add     a0, a0, t1
        add     a0, a0, t2
        add     a0, a0, t3
        add     a0, a0, t4
        add     a0, a0, s1
        ld      s1, 24(sp)
        ld      s0, 32(sp)
        ld      ra, 40(sp)
        addi    sp, sp, 48
        ret

/* Leaf that spills argument registers and fills them back in another order */
leaf:
        addi    sp, sp, -32
        slli    a2, a0, 5
        xor     a3, a1, a2
        sd      a0, 0(sp)
        sd      a1, 8(sp)
        sw      a2, 16(sp)
        sh      a3, 20(sp)
        sb      a3, 22(sp)
        sb      a2, 23(sp)
        sd      a3, 24(sp)
        li      a0, 0
        li      a1, 0
        li      a2, 0
        li      a3, 0
        ld      a3, 24(sp)
        lb      a2, 23(sp)
        lbu     a1, 22(sp)
        lh      a0, 20(sp)
        add     a3, a3, a2
        add     a3, a3, a1
        add     a3, a3, a0
        lw      a2, 16(sp)
        ld      a1, 8(sp)
        ld      a0, 0(sp)
        add     a0, a0, a1
        add     a0, a0, a2
        add     a0, a0, a3
        addi    sp, sp, 32
        ret
