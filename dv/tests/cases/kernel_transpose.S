// ============================================================================
// kernel_transpose.S
// 8 x 8 transpose of 32-bit words with strided loads
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x600
        csrs     mstatus, t0
        csrwi    vcsr, 0

// Column j of the source is row j of the destination
        la       a1, source
        la       a2, dest
        li       a3, 32
        li       a0, 8
        vsetvli  t1, a0, e32, m1, ta, ma
1:      vlse32.v v4, (a1), a3
        vse32.v  v4, (a2)
        addi     a1, a1, 4
        addi     a2, a2, 32
        addi     a0, a0, -1
        bnez     a0, 1b

// Strided store of one row back into a column
        la       a2, dest
        la       a1, column
        vle32.v  v5, (a2)
        vsse32.v v5, (a1), a3

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
2:      sd       t0, 0(t1)
        j        2b

        .section .data
        .align   6
source:
        .set     i, 0
        .rept    64
        .word    0x1000 * (i / 8) + (i % 8) + 0xa0000000
        .set     i, i + 1
        .endr
        .align   6
dest:
        .zero    256
column:
        .zero    256

        .section .tohost, "aw", @progbits
        .align   6
        .globl   tohost
tohost:
        .dword   0
        .align   6
        .globl   fromhost
fromhost:
        .dword   0
