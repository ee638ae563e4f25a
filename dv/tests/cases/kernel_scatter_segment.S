// ============================================================================
// kernel_scatter_segment.S
// Scatters, indexed segments and segment fault-only-first loads
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x600
        csrs     mstatus, t0
        csrwi    vcsr, 0

// The page after the tail data is locked without permissions, so a
// fault-only-first load that reaches it trims vl
        la       t0, tail_end
        srli     t0, t0, 2
        ori      t0, t0, 0x1ff
        csrw     pmpaddr0, t0
        li       t0, 0x98
        csrw     pmpcfg0, t0

// Pairs of elements share an offset, so the odd element lands last
        li       a0, 16
        vsetvli  t1, a0, e32, m1, ta, ma
        vid.v    v4
        vsrl.vi  v4, v4, 1
        vsll.vi  v4, v4, 2
        vid.v    v8
        vadd.vi  v8, v8, 7
        la       a2, repeated_ordered
        vsoxei32.v v8, (a2), v4
        la       a2, repeated_unordered
        vsuxei32.v v8, (a2), v4

// 8-bit indices at EMUL 1/8 for 64-bit data, under a mask
        li       a0, 8
        vsetvli  t1, a0, e8, mf8, ta, ma
        vid.v    v5
        vrsub.vi v5, v5, 7
        vsll.vi  v5, v5, 3
        vsetvli  t1, a0, e64, m1, tu, mu
        li       t0, 0x6d
        vmv.s.x  v0, t0
        la       a1, words
        vle64.v  v12, (a1)
        la       a2, narrow_index
        vsuxei8.v v12, (a2), v5, v0.t
        vloxei8.v v13, (a1), v5, v0.t

// 64-bit indices at EMUL 8 for byte data
        li       a0, 64
        vsetvli  t1, a0, e64, m8, ta, ma
        vid.v    v16
        vrsub.vx v16, v16, a0
        vsetvli  t1, a0, e8, m1, ta, ma
        la       a1, bytes
        vle8.v   v1, (a1)
        la       a2, wide_index
        vsoxei64.v v1, (a2), v16

// Indexed segments of three 16-bit fields, segments in reverse order
        li       a0, 12
        vsetvli  t1, a0, e16, m1, ta, ma
        vid.v    v24
        vrsub.vi v24, v24, 11
        li       t0, 6
        vmul.vx  v24, v24, t0
        la       a1, halves
        vluxseg3ei16.v v25, (a1), v24
        la       a2, segments_out
        vsoxseg3ei16.v v25, (a2), v24

// Strided segment store with a negative stride, masked
        vsetvli  t1, a0, e16, m1, tu, mu
        li       t0, 0x0a5f
        vmv.s.x  v0, t0
        la       a2, strided_out_end
        li       a3, -8
        vssseg3e16.v v25, (a2), a3, v0.t

// Fault-only-first segments that reach the locked page: vl becomes 9, and
// 6 for the masked load, whose inactive segment 5 does not fault
        la       a1, tail_end
        addi     a1, a1, -36
        li       a0, 16
        vsetvli  t1, a0, e16, m1, ta, ma
        vlseg2e16ff.v v2, (a1)
        csrr     t2, vl
        la       t3, trimmed
        sd       t2, 0(t3)
        addi     a1, a1, -4
        vsetvli  t1, a0, e16, m1, ta, ma
        vlseg4e16ff.v v26, (a1), v0.t
        csrr     t2, vl
        sd       t2, 8(t3)

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
2:      sd       t0, 0(t1)
        j        2b

        .section .data
        .align   6
repeated_ordered:
        .zero    64
repeated_unordered:
        .zero    64
words:
        .set     i, 0
        .rept    8
        .dword   i * 0x0101010101010101 + 0x1000
        .set     i, i + 1
        .endr
narrow_index:
        .zero    64
bytes:
        .set     i, 0
        .rept    64
        .byte    (i * 29 + 7) % 256
        .set     i, i + 1
        .endr
wide_index:
        .zero    72
        .align   6
halves:
        .set     i, 0
        .rept    36
        .half    i * 1000 + 3
        .set     i, i + 1
        .endr
        .align   6
segments_out:
        .zero    72
        .align   6
strided_out:
        .zero    96
strided_out_end:
        .zero    8
trimmed:
        .dword   0
        .dword   0

// The tail data ends the image on a page boundary
        .section .data.tail, "aw", @progbits
        .balign  4096
        .skip    4096 - 64
tail:
        .set     i, 0
        .rept    32
        .half    i * 0x0102 + 0x0300
        .set     i, i + 1
        .endr
tail_end:

        .section .tohost, "aw", @progbits
        .align   6
        .globl   tohost
tohost:
        .dword   0
        .align   6
        .globl   fromhost
fromhost:
        .dword   0
