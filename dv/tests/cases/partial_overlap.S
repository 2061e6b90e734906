/* ========================================================================== */
/* partial_overlap.S : loads that stores cover partly or fully                */
/* ========================================================================== */

#define ITERATIONS 90

        .text
        .globl  main
main:
        la      a0, area
        li      s0, 0x6a09e667f3bcc908
        li      s1, 0x5851f42d4c957f2d
        li      s2, 0
        li      a2, ITERATIONS
        li      a3, 0
.Lloop:
        mul     s0, s0, s1
        addi    s0, s0, 1
        srli    s3, s0, 29
        add     a1, a0, a3

/* Word into the upper half of a doubleword, then the doubleword */
        sd      s0, 0(a1)
        sw      s3, 4(a1)
        ld      t0, 0(a1)

/* Byte into a word, then the word */
        sw      s3, 8(a1)
        sb      s0, 9(a1)
        lw      t1, 8(a1)

/* Half into a doubleword, then the word around it */
        sd      s3, 16(a1)
        sh      s0, 18(a1)
        lwu     t2, 16(a1)

/* Loads that one doubleword store contains */
        sd      s0, 24(a1)
        lw      t3, 28(a1)
        lhu     t4, 30(a1)
        lb      t5, 25(a1)

/* Eight byte stores, then the doubleword */
        sb      s0, 32(a1)
        srli    t6, s0, 8
        sb      t6, 33(a1)
        srli    t6, s0, 16
        sb      t6, 34(a1)
        srli    t6, s0, 24
        sb      t6, 35(a1)
        srli    t6, s0, 32
        sb      t6, 36(a1)
        srli    t6, s0, 40
        sb      t6, 37(a1)
        srli    t6, s0, 48
        sb      t6, 38(a1)
        srli    t6, s0, 56
        sb      t6, 39(a1)
        ld      t6, 32(a1)

/* Halves of one word store */
        sw      s0, 40(a1)
        lh      a4, 40(a1)
        lh      a5, 42(a1)

/* Half into an older doubleword, then the doubleword */
        sd      s3, 48(a1)
        sh      s0, 52(a1)
        ld      a6, 48(a1)

/* Two word stores that together cover the doubleword */
        sw      s0, 56(a1)
        sw      s3, 60(a1)
        ld      a7, 56(a1)

        add     s2, s2, t0
        add     s2, s2, t1
        add     s2, s2, t2
        add     s2, s2, t3
        add     s2, s2, t4
        add     s2, s2, t5
        add     s2, s2, t6
        add     s2, s2, a4
        add     s2, s2, a5
        add     s2, s2, a6
        add     s2, s2, a7
        addi    a3, a3, 64
        andi    a3, a3, 255
        addi    a2, a2, -1
        bnez    a2, .Lloop
        ret

        .bss
        .balign 64
area:
        .space  256
