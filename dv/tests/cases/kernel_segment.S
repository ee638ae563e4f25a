// ============================================================================
// kernel_segment.S
// Segment loads and stores of RGB pixels
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x600
        csrs     mstatus, t0
        csrwi    vcsr, 0

// De-interleave 48 pixels, swap red and blue, interleave again
        la       a1, pixels
        la       a2, swapped
        li       a0, 48
        vsetvli  t1, a0, e8, m1, ta, ma
        vlseg3e8.v v4, (a1)
        vmv.v.v  v1, v6
        vmv.v.v  v2, v5
        vmv.v.v  v3, v4
        vsseg3e8.v v1, (a2)

// Two 16-bit fields at LMUL 2
        la       a1, pairs
        li       a0, 20
        vsetvli  t1, a0, e16, m2, tu, mu
        vlseg2e16.v v8, (a1)
        vadd.vv  v12, v8, v10
        la       a2, sums
        vse16.v  v12, (a2)

// Every third pair with a strided segment load, written back in reverse
// order with an indexed segment store, then read with an ordered one
        la       a1, pairs
        li       a3, 12
        li       a0, 10
        vsetvli  t1, a0, e16, m1, ta, ma
        vlsseg2e16.v v16, (a1), a3
        vid.v    v20
        vrsub.vi v20, v20, 9
        vsll.vi  v20, v20, 2
        la       a2, reversed
        vsuxseg2ei16.v v16, (a2), v20
        vloxseg2ei16.v v22, (a2), v20
        vadd.vv  v24, v22, v23
        la       a2, reversed_sums
        vse16.v  v24, (a2)

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
2:      sd       t0, 0(t1)
        j        2b

        .section .data
        .align   6
pixels:
        .set     i, 0
        .rept    144
        .byte    (i * 29 + 7) % 256
        .set     i, i + 1
        .endr
        .align   6
swapped:
        .zero    144
        .align   6
pairs:
        .set     i, 0
        .rept    40
        .half    i * 1000 + 3
        .set     i, i + 1
        .endr
        .align   6
sums:
        .zero    64
        .align   6
reversed:
        .zero    64
reversed_sums:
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
