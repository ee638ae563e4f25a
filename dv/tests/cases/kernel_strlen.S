// ============================================================================
// kernel_strlen.S
// String length with fault-only-first byte loads
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x600
        csrs     mstatus, t0
        csrwi    vcsr, 0

// The page after the string is locked without permissions, so the scan
// that reaches it trims vl instead of trapping
        la       t0, text_end
        srli     t0, t0, 2
        ori      t0, t0, 0x1ff
        csrw     pmpaddr0, t0
        li       t0, 0x98
        csrw     pmpcfg0, t0

// Scan until the first zero byte
        la       a0, text
        mv       a3, a0
1:      vsetvli  t1, zero, e8, m2, ta, ma
        vle8ff.v v8, (a3)
        csrr     t1, vl
        vmseq.vi v0, v8, 0
        vfirst.m t2, v0
        add      a3, a3, t1
        bltz     t2, 1b
        sub      a3, a3, t1
        add      a3, a3, t2
        sub      a4, a3, a0
        la       t3, length
        sd       a4, 0(t3)

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
2:      sd       t0, 0(t1)
        j        2b

        .section .data
        .align   6
length:
        .dword   0

// The string and its terminator end the image on a page boundary
        .section .data.tail, "aw", @progbits
        .balign  4096
        .skip    4096 - 226
text:
        .rept    5
        .ascii   "the quick brown fox jumps over the lazy dog, "
        .endr
        .byte    0
text_end:

        .section .tohost, "aw", @progbits
        .align   6
        .globl   tohost
tohost:
        .dword   0
        .align   6
        .globl   fromhost
fromhost:
        .dword   0
