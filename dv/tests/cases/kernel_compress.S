// ============================================================================
// kernel_compress.S
// Compress of the elements above a threshold
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x600
        csrs     mstatus, t0
        csrwi    vcsr, 0

// Keep the elements greater than 50, count them
        la       a1, values
        li       a0, 64
        li       a3, 50
        vsetvli  t1, a0, e32, m4, ta, ma
        vle32.v  v8, (a1)
        vmsgt.vx v0, v8, a3
        vcompress.vm v16, v8, v0
        vcpop.m  a4, v0
        vsetvli  t1, a4, e32, m4, ta, ma
        la       a2, packed
        vse32.v  v16, (a2)
        la       t2, count
        sd       a4, 0(t2)

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
2:      sd       t0, 0(t1)
        j        2b

        .section .data
        .align   6
values:
        .set     i, 0
        .rept    64
        .word    (i * 41 + 13) % 100
        .set     i, i + 1
        .endr
        .align   6
packed:
        .zero    256
count:
        .dword   0

        .section .tohost, "aw", @progbits
        .align   6
        .globl   tohost
tohost:
        .dword   0
        .align   6
        .globl   fromhost
fromhost:
        .dword   0
