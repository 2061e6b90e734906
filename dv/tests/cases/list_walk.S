/* ========================================================================== */
/* list_walk.S : linked-list walks that update every node                     */
/* ========================================================================== */

#define NODE_BYTES    16
#define SHORT_NODES   8
#define SHORT_STEPS   200
#define LONG_NODES    40
#define LONG_STEPS    200
#define CHAIN_NODES   8
#define CHAIN_PASSES  30

        .text
        .globl  main
main:
        addi    sp, sp, -16
        sd      ra, 8(sp)

/* Short ring: a node comes back every eight stores */
        la      a0, short_nodes
        li      a1, SHORT_NODES
        li      a2, 3
        call    build_ring
        la      a0, short_nodes
        li      a1, SHORT_STEPS
        call    walk

/* Long ring: a node comes back after forty stores */
        la      a0, long_nodes
        li      a1, LONG_NODES
        li      a2, 17
        call    build_ring
        la      a0, long_nodes
        li      a1, LONG_STEPS
        call    walk

/* Chain reversed in place, so each next pointer is read from a recent store */
        la      a0, chain_nodes
        li      a1, CHAIN_NODES
        li      a2, 1
        call    build_ring
        la      a0, chain_nodes
        sd      zero, (CHAIN_NODES - 1) * NODE_BYTES(a0)
        li      s0, CHAIN_PASSES
.Lpasses:
        call    reverse
        addi    s0, s0, -1
        bnez    s0, .Lpasses

        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

/* Ring of a1 nodes at a0, node i linked to node (i + a2) mod a1 */
build_ring:
        li      t0, 0
        li      t4, 0x0123456789abcdef
.Lbuild:
        add     t1, t0, a2
        blt     t1, a1, .Lin_range
        sub     t1, t1, a1
.Lin_range:
        slli    t1, t1, 4
        add     t1, t1, a0
        slli    t2, t0, 4
        add     t2, t2, a0
        sd      t1, 0(t2)
        mul     t3, t0, t4
        sd      t3, 8(t2)
        addi    t0, t0, 1
        blt     t0, a1, .Lbuild
        ret

/* Walk a1 steps from a0, adding one to each value */
walk:
        ld      t1, 0(a0)
        ld      t0, 8(a0)
        addi    t0, t0, 1
        sd      t0, 8(a0)
        mv      a0, t1
        addi    a1, a1, -1
        bnez    a1, walk
        ret

/* Reverse the null-terminated list at a0 and return its new head */
reverse:
        li      t2, 0
.Lreverse:
        beqz    a0, .Lreversed
        ld      t1, 0(a0)
        ld      t0, 8(a0)
        addi    t0, t0, 1
        sd      t0, 8(a0)
        sd      t2, 0(a0)
        mv      t2, a0
        mv      a0, t1
        j       .Lreverse
.Lreversed:
        mv      a0, t2
        ret

        .bss
        .balign 64
short_nodes:
        .space  SHORT_NODES * NODE_BYTES
long_nodes:
        .space  LONG_NODES * NODE_BYTES
chain_nodes:
        .space  CHAIN_NODES * NODE_BYTES
