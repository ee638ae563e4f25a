// ============================================================================
// kernel_unit_stride_add.S
// Unit-stride load, vadd.vv and store
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x600
        csrs     mstatus, t0
        csrwi    vcsr, 0

// Load two vectors, add, store
        la       a0, src_a
        la       a1, src_b
        la       a2, dst
        li       a3, 64
        vsetvli  t1, a3, e64, m8, ta, ma
        vle64.v  v8, (a0)
        vle64.v  v16, (a1)
        vadd.vv  v24, v8, v16
        vse64.v  v24, (a2)

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
1:      sd       t0, 0(t1)
        j        1b

        .section .data
        .align   6
src_a:
        .set     i, 0
        .rept    64
        .dword   0x0101010101010101 * (i + 1)
        .set     i, i + 1
        .endr
src_b:
        .set     i, 0
        .rept    64
        .dword   0x7f00000000000003 + i
        .set     i, i + 1
        .endr
dst:
        .zero    512

        .section .tohost, "aw", @progbits
        .align   6
        .globl   tohost
tohost:
        .dword   0
        .align   6
        .globl   fromhost
fromhost:
        .dword   0
