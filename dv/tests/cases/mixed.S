/* ========================================================================== */
/* mixed.S : pseudo-random loads and stores on a small array                  */
/* ========================================================================== */

#define ITERATIONS  2000
#define ARRAY_BYTES 256

/* One table slot of four instructions, aligned to its size */
.macro slot insn, reg, align
        .balign 16
        andi    t2, t1, -\align
        \insn   \reg, 0(t2)
        j       .Ldone
        nop
.endm

        .text
        .globl  main
main:
        la      a0, array
        li      s0, 0x510e527fade682d1
        li      s1, 0x5851f42d4c957f2d
        li      s4, 0x14057b7ef767814f
        li      s2, 0

/* Fill the array */
        li      t0, 0
.Linit:
        add     t1, a0, t0
        mul     t2, t0, s1
        sd      t2, 0(t1)
        addi    t0, t0, 8
        li      t3, ARRAY_BYTES
        blt     t0, t3, .Linit

/* Random op and offset from the upper bits of a linear congruential state */
        li      a2, ITERATIONS
        la      a3, table
.Lloop:
        mul     s0, s0, s1
        add     s0, s0, s4
        srli    t0, s0, 33
        andi    t1, t0, ARRAY_BYTES - 1
        add     t1, t1, a0
        srli    t3, t0, 8
        andi    t3, t3, 15
        slli    t3, t3, 4
        add     t3, t3, a3
        jr      t3
.Ldone:
        xor     s2, s2, t5
        addi    a2, a2, -1
        bnez    a2, .Lloop
        mv      a0, s2
        ret

/* Op table */
        .balign 16
table:
        slot    sb,  s0, 1
        slot    sh,  s0, 2
        slot    sw,  s0, 4
        slot    sd,  s0, 8
        slot    lb,  t5, 1
        slot    lh,  t5, 2
        slot    lw,  t5, 4
        slot    ld,  t5, 8
        slot    lbu, t5, 1
        slot    lhu, t5, 2
        slot    lwu, t5, 4
        slot    sd,  s0, 8
        slot    ld,  t5, 8
        slot    sw,  s0, 4
        slot    lw,  t5, 4
        slot    ld,  t5, 8

        .bss
        .balign 64
array:
        .space  ARRAY_BYTES
