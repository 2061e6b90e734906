/* ========================================================================== */
/* rmw_loop.S : load, add and store on one location                           */
/* ========================================================================== */

#define SINGLE_ITERATIONS 800
#define PAIR_ITERATIONS   300

        .text
        .globl  main
main:

/* One counter */
        la      a1, counters
        li      t0, 0x7ffffffffffffff0
        sd      t0, 0(a1)
        li      a2, SINGLE_ITERATIONS
.Lsingle:
        ld      t0, 0(a1)
        addi    t0, t0, 3
        sd      t0, 0(a1)
        addi    a2, a2, -1
        bnez    a2, .Lsingle

/* Two counters in neighbouring words of one line */
        li      t0, -5
        sd      t0, 8(a1)
        li      t1, 0x123456789
        sd      t1, 16(a1)
        li      a2, PAIR_ITERATIONS
.Lpair:
        ld      t0, 8(a1)
        ld      t1, 16(a1)
        addi    t0, t0, 1
        addi    t1, t1, -7
        sd      t0, 8(a1)
        sd      t1, 16(a1)
        addi    a2, a2, -1
        bnez    a2, .Lpair
        ret

        .bss
        .balign 64
counters:
        .space  64
