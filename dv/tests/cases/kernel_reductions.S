// ============================================================================
// kernel_reductions.S
// Integer reductions, widening sum and min and max
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x600
        csrs     mstatus, t0
        csrwi    vcsr, 0

        la       a1, values
        la       a2, results
        li       a0, 100
        vsetvli  t1, a0, e16, m4, ta, ma
        vle16.v  v8, (a1)
        vmv.s.x  v1, zero
        li       t2, 0x7fff
        vmv.s.x  v2, t2

// The widening sum reads its seed at 32 bits, so it gets a seed written at
// that width rather than the agnostic tail of v1
        vsetvli  t3, a0, e32, m1, ta, ma
        vmv.s.x  v16, zero
        vsetvli  t1, a0, e16, m4, ta, ma

// Sum, widening sum, minimum, maximum, xor
        vredsum.vs v4, v8, v1
        vwredsum.vs v5, v8, v16
        vredmin.vs v6, v8, v2
        vredmaxu.vs v7, v8, v1
        vredxor.vs v3, v8, v1
        vmv.x.s  t0, v4
        sd       t0, 0(a2)
        vsetvli  t1, a0, e32, m1, ta, ma
        vmv.x.s  t0, v5
        sd       t0, 8(a2)
        vsetvli  t1, a0, e16, m4, ta, ma
        vmv.x.s  t0, v6
        sd       t0, 16(a2)
        vmv.x.s  t0, v7
        sd       t0, 24(a2)
        vmv.x.s  t0, v3
        sd       t0, 32(a2)

// Masked sum of the odd elements
        li       t2, 0x5555
        vsetvli  t1, a0, e16, m4, ta, ma
        vid.v    v12
        vand.vi  v12, v12, 1
        vmseq.vi v0, v12, 1
        vredsum.vs v4, v8, v1, v0.t
        vmv.x.s  t0, v4
        sd       t0, 40(a2)

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
2:      sd       t0, 0(t1)
        j        2b

        .section .data
        .align   6
values:
        .set     i, 0
        .rept    100
        .half    (i * 7919 + 123) % 65536
        .set     i, i + 1
        .endr
        .align   6
results:
        .zero    64

        .section .tohost, "aw", @progbits
        .align   6
        .globl   tohost
tohost:
        .dword   0
        .align   6
        .globl   fromhost
fromhost:
        .dword   0
