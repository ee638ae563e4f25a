// ============================================================================
// kernel_gather_sum.S
// Indexed gather of a table and a sum reduction
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x600
        csrs     mstatus, t0
        csrwi    vcsr, 0

// sum += table[index[i]] for 40 indices
        la       a1, index
        la       a2, table
        li       a0, 40
        vsetvli  t1, a0, e64, m8, ta, ma
        vmv.s.x  v0, zero
        vle64.v  v8, (a1)
        vsll.vi  v8, v8, 3
        vluxei64.v v16, (a2), v8
        vredsum.vs v24, v16, v0
        vmv.x.s  a3, v24
        la       t2, result
        sd       a3, 0(t2)

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
2:      sd       t0, 0(t1)
        j        2b

        .section .data
        .align   6
index:
        .set     i, 0
        .rept    40
        .dword   (i * 37 + 11) % 256
        .set     i, i + 1
        .endr
        .align   6
table:
        .set     i, 0
        .rept    256
        .dword   i * i * 3 + 0x100000001
        .set     i, i + 1
        .endr
result:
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
