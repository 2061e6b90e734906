/* ========================================================================== */
/* late_data.S : stores whose data or address ends a long chain               */
/* ========================================================================== */

#define ITERATIONS 250

        .text
        .globl  main
main:
        la      a1, slots
        la      a4, late_slots
        li      s0, 0x243f6a8885a308d3
        li      s1, 0x5851f42d4c957f2d
        li      s2, 0
        li      a2, ITERATIONS
        li      a3, 0
        sd      zero, 0(a4)
        sd      zero, 8(a4)
        sd      zero, 16(a4)
        sd      zero, 24(a4)
.Lloop:

/* Multiply chain feeding the data */
        mul     t0, s0, s1
        mul     t0, t0, s1
        addi    t0, t0, 13
        mul     t0, t0, s1
        xor     t0, t0, s2
        mul     t0, t0, s1
        mul     t0, t0, s1
        srli    t1, t0, 17
        xor     t0, t0, t1
        mul     t0, t0, s1

/* Doubleword store and load of the same address */
        add     t2, a1, a3
        sd      t0, 0(t2)
        ld      t3, 0(t2)

/* Word, half and byte pairs, each behind its own chain */
        mul     t4, t3, s1
        mul     t4, t4, s1
        srai    t4, t4, 3
        sw      t4, 8(t2)
        lw      t5, 8(t2)
        mul     t6, t5, s1
        mul     t6, t6, s1
        sh      t6, 12(t2)
        lhu     a5, 12(t2)
        mul     a6, a5, s1
        srli    a6, a6, 11
        sb      a6, 14(t2)
        lb      a7, 14(t2)

/* Store address at the end of the chain, load address known early */
        andi    t1, t0, 0x18
        add     t1, a4, t1
        sd      t3, 0(t1)
        ld      t1, 8(a4)

        add     s0, t3, t5
        add     s0, s0, a5
        add     s2, s2, a7
        add     s2, s2, t1
        addi    a3, a3, 16
        andi    a3, a3, 63
        addi    a2, a2, -1
        bnez    a2, .Lloop
        ret

        .bss
        .balign 64
slots:
        .space  64
late_slots:
        .space  32
