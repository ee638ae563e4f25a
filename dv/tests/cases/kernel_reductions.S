// ============================================================================
// kernel_reductions.S
// Integer and FP reductions, ordered and unordered
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x6600
        csrs     mstatus, t0
        csrwi    vcsr, 0
        csrwi    frm, 0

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

// FP sums of halves and small integers. Every partial sum is exact, so the
// unordered sums equal Spike's in any addition order and are compared
// exactly. The sum with an infinity is infinite in any order.
        la       a3, fp64_values
        li       a0, 16
        vsetvli  t1, a0, e64, m2, ta, ma
        vle64.v  v16, (a3)
        fmv.d.x  ft0, zero
        vfmv.s.f v18, ft0
        vfredusum.vs v19, v16, v18
        vfredosum.vs v20, v16, v18
        vfmv.f.s fa0, v19
        fsd      fa0, 48(a2)
        vfmv.f.s fa0, v20
        fsd      fa0, 56(a2)

// Masked unordered and ordered sums of the odd elements
        vid.v    v12
        vand.vi  v12, v12, 1
        vmseq.vi v0, v12, 1
        vfredusum.vs v19, v16, v18, v0.t
        vfredosum.vs v20, v16, v18, v0.t
        vfmv.f.s fa0, v19
        fsd      fa0, 64(a2)
        vfmv.f.s fa0, v20
        fsd      fa0, 72(a2)

// FP32 sums and both widening sums, seeded with 0.5
        la       a3, fp32_values
        vsetvli  t1, a0, e32, m1, ta, ma
        vle32.v  v24, (a3)
        li       t2, 0x3f000000
        fmv.w.x  ft1, t2
        vfmv.s.f v25, ft1
        vfredusum.vs v26, v24, v25
        vfredosum.vs v27, v24, v25
        vfmv.f.s fa0, v26
        fsw      fa0, 80(a2)
        vfmv.f.s fa0, v27
        fsw      fa0, 84(a2)
        vsetvli  t1, a0, e64, m1, ta, ma
        li       t2, 0x3fe0000000000000
        fmv.d.x  ft2, t2
        vfmv.s.f v28, ft2
        vsetvli  t1, a0, e32, m1, ta, ma
        vfwredusum.vs v29, v24, v28
        vfwredosum.vs v30, v24, v28
        vsetvli  t1, a0, e64, m1, ta, ma
        vfmv.f.s fa0, v29
        fsd      fa0, 88(a2)
        vfmv.f.s fa0, v30
        fsd      fa0, 96(a2)

// Unordered sum with an infinity
        la       a3, fp64_infinite
        li       a0, 8
        vsetvli  t1, a0, e64, m1, ta, ma
        vle64.v  v16, (a3)
        vfredusum.vs v19, v16, v18
        vfmv.f.s fa0, v19
        fsd      fa0, 104(a2)

// Minimum and maximum over signed zeros, a quiet NaN and infinities, which
// give one value in any order
        la       a3, fp64_special
        vle64.v  v16, (a3)
        vfredmin.vs v19, v16, v18
        vfredmax.vs v20, v16, v18
        vfmv.f.s fa0, v19
        fsd      fa0, 112(a2)
        vfmv.f.s fa0, v20
        fsd      fa0, 120(a2)
        li       a0, 4
        vsetvli  t1, a0, e64, m1, ta, ma
        vfredmin.vs v19, v16, v18
        vfredmax.vs v20, v16, v18
        vfmv.f.s fa0, v19
        fsd      fa0, 128(a2)
        vfmv.f.s fa0, v20
        fsd      fa0, 136(a2)
        la       a3, fp32_special
        li       a0, 8
        vsetvli  t1, a0, e32, m1, ta, ma
        vle32.v  v24, (a3)
        vfredmin.vs v26, v24, v25
        vfredmax.vs v27, v24, v25
        vfmv.f.s fa0, v26
        fsw      fa0, 144(a2)
        vfmv.f.s fa0, v27
        fsw      fa0, 148(a2)

// Ordered sums of inexact FP32 tenths rounded down, in element order on
// both sides
        csrwi    frm, 2
        la       a3, fp32_tenths
        li       a0, 16
        vsetvli  t1, a0, e32, m1, ta, ma
        vle32.v  v24, (a3)
        vfredosum.vs v26, v24, v25
        vfwredosum.vs v29, v24, v28
        csrwi    frm, 0
        vfmv.f.s fa0, v26
        fsw      fa0, 152(a2)
        vsetvli  t1, a0, e64, m1, ta, ma
        vfmv.f.s fa0, v29
        fsd      fa0, 160(a2)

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
fp64_values:
        .double  -10.0, -8.5, -7.0, -5.5, -4.0, -2.5, -1.0, 0.5
        .double  2.0, 3.5, 5.0, 6.5, 8.0, 9.5, 11.0, 12.5
fp32_values:
        .float   3.0, -1.0, 7.0, 2.0, -5.0, 4.0, 9.0, -6.0
        .float   1.0, 8.0, -3.0, 10.0, 0.0, -2.0, 6.0, 5.0
fp32_tenths:
        .float   0.1, 0.2, 0.3, 0.4, 0.5, 0.6, 0.7, 0.8
        .float   0.9, 1.1, 1.3, 1.7, 1.9, 2.3, 2.9, 3.1
        .align   6
fp64_infinite:
        .double  1.0, 2.0, inf, 3.0, -4.0, 5.0, 6.0, -7.0
fp64_special:
        .double  -0.0, 0.0, nan, 2.5, -inf, 3.0, inf, -7.5
fp32_special:
        .float   0.0, -0.0, nan, -1.5, 4.0, nan, -0.0, 0.25
        .align   6
results:
        .zero    192

        .section .tohost, "aw", @progbits
        .align   6
        .globl   tohost
tohost:
        .dword   0
        .align   6
        .globl   fromhost
fromhost:
        .dword   0
