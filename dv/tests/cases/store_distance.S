/* ========================================================================== */
/* store_distance.S : loads of stores older than the store queue              */
/* ========================================================================== */

#define REPEATS      4
#define NEAR_PASSES  4
#define FILLER_BYTES 1024

/* Store to the target, distance - 1 filler stores, then load the target */
.macro distance_block distance
        li      a4, REPEATS
1:
        mul     s0, s0, s1
        addi    s0, s0, 1
        sd      s0, 0(a1)
        li      t2, \distance - 1
        beqz    t2, 3f
2:
        add     t6, a2, t4
        sd      t3, 0(t6)
        addi    t3, t3, 1
        addi    t4, t4, 8
        andi    t4, t4, FILLER_BYTES - 1
        addi    t2, t2, -1
        bnez    t2, 2b
3:
        ld      t5, 0(a1)
        add     s2, s2, t5
        addi    a4, a4, -1
        bnez    a4, 1b
.endm

        .text
        .globl  main
main:
        la      a1, target
        la      a2, filler
        li      s0, 0x3c6ef372fe94f82b
        li      s1, 0x5851f42d4c957f2d
        li      s2, 0
        li      t3, 0x1000
        li      t4, 0

/* Distances within the store queue, run again so that their loads warm up */
        li      s3, NEAR_PASSES
.Lnear:
        distance_block 1
        distance_block 8
        distance_block 35
        distance_block 36
        addi    s3, s3, -1
        bnez    s3, .Lnear

/* Distances beyond it, once */
        distance_block 37
        distance_block 40
        distance_block 47
        distance_block 48
        distance_block 49
        distance_block 63
        distance_block 64
        distance_block 65
        distance_block 80
        ret

        .bss
        .balign 64
target:
        .space  64
filler:
        .space  FILLER_BYTES
