// ============================================================================
// kernel_daxpy.S
// DAXPY over 100 doubles with a strip-mined loop
// ============================================================================

        .section .text.init
        .globl   _start
_start:
        li       t0, 0x2600
        csrs     mstatus, t0
        csrwi    vcsr, 0
        csrwi    frm, 0

// x[i] = 0.5 i - 7.25 and y[i] = 3 - 0.125 i, built with scalar code
        la       a1, vec_x
        la       a2, vec_y
        la       t4, consts
        fld      ft1, 0(t4)
        fld      ft2, 8(t4)
        fld      ft3, 16(t4)
        fld      ft4, 24(t4)
        li       t0, 0
        li       t3, 100
3:      fcvt.d.l ft0, t0
        fmul.d   ft5, ft0, ft1
        fsub.d   ft5, ft5, ft2
        fsd      ft5, 0(a1)
        fmul.d   ft6, ft0, ft4
        fsub.d   ft6, ft3, ft6
        fsd      ft6, 0(a2)
        addi     a1, a1, 8
        addi     a2, a2, 8
        addi     t0, t0, 1
        blt      t0, t3, 3b

// y = a * x + y
        la       a1, vec_x
        la       a2, vec_y
        la       t0, alpha
        fld      fa0, 0(t0)
        li       a0, 100
1:      vsetvli  t1, a0, e64, m4, ta, ma
        vle64.v  v8, (a1)
        vle64.v  v16, (a2)
        vfmacc.vf v16, fa0, v8
        vse64.v  v16, (a2)
        sub      a0, a0, t1
        slli     t2, t1, 3
        add      a1, a1, t2
        add      a2, a2, t2
        bnez     a0, 1b

// Signal completion to the host
        li       t0, 1
        la       t1, tohost
2:      sd       t0, 0(t1)
        j        2b

        .section .data
        .align   6
alpha:
        .double  1.75
consts:
        .double  0.5
        .double  7.25
        .double  3.0
        .double  0.125
        .align   6
vec_x:
        .zero    800
        .align   6
vec_y:
        .zero    800

        .section .tohost, "aw", @progbits
        .align   6
        .globl   tohost
tohost:
        .dword   0
        .align   6
        .globl   fromhost
fromhost:
        .dword   0
