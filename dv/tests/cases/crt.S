/* ========================================================================== */
/* crt.S : start-up and exit of the reference programs                        */
/* ========================================================================== */

/* Entry */
        .section .text.init
        .globl  _start
_start:
        la      sp, stack_top
        call    main

/* Exit through the host interface */
        li      t0, 1
        la      t1, tohost
        sd      t0, 0(t1)
1:      j       1b

/* Host interface words */
        .section .tohost, "aw", @progbits
        .balign 64
        .globl  tohost
tohost:
        .dword  0
        .balign 64
        .globl  fromhost
fromhost:
        .dword  0

/* Stack */
        .bss
        .balign 16
        .space  8192
stack_top:
