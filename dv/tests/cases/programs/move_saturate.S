    .text
    .globl  main
main:
    addi    sp, sp, -112
    sd      s0, 0(sp)
    sd      s1, 8(sp)
    sd      s2, 16(sp)
    sd      s3, 24(sp)
    sd      s4, 32(sp)
    sd      s5, 40(sp)
    sd      s6, 48(sp)
    sd      s7, 56(sp)
    sd      s8, 64(sp)
    sd      s9, 72(sp)
    sd      s10, 80(sp)
    sd      s11, 88(sp)

    li      a7, 64                  # iterations
    li      a0, 3

loop:
    # fourteen live copies of a0
    slli    a0, a0, 1
    addi    a0, a0, 1
    mv      s0, a0
    mv      s1, a0
    mv      s2, a0
    mv      s3, a0
    mv      s4, a0
    mv      s5, a0
    mv      s6, a0
    mv      s7, s6
    mv      s8, s7
    mv      s9, s8
    mv      s10, s9
    mv      s11, a0
    mv      t0, s11
    mv      t1, a0

    # sum of every copy
    add     t2, s0, s1
    add     t2, t2, s2
    add     t2, t2, s3
    add     t2, t2, s4
    add     t2, t2, s5
    add     t2, t2, s6
    add     t2, t2, s7
    add     t2, t2, s8
    add     t2, t2, s9
    add     t2, t2, s10
    add     t2, t2, s11
    add     t2, t2, t0
    add     t2, t2, t1
    li      t3, 14
    mul     t3, t3, a0
    bne     t2, t3, fail

    # eleven live FP copies, then a three-source FMA on them
    fcvt.d.l fs0, a7
    fmv.d   fs1, fs0
    fmv.d   fs2, fs0
    fmv.d   fs3, fs0
    fmv.d   fs4, fs0
    fmv.d   fs5, fs0
    fmv.d   fs6, fs0
    fmv.d   fs7, fs6
    fmv.d   fs8, fs7
    fmv.d   fs9, fs0
    fmv.d   fs10, fs0
    fmv.d   fs11, fs10
    fmadd.d ft0, fs1, fs2, fs3
    fmadd.d ft0, fs4, fs5, ft0
    fmadd.d ft0, fs6, fs7, ft0
    fmadd.d ft0, fs8, fs9, ft0
    fadd.d  ft0, ft0, fs10
    fadd.d  ft0, ft0, fs11
    fadd.d  ft0, ft0, fs0
    fcvt.l.d t4, ft0, rtz
    mul     t5, a7, a7
    slli    t5, t5, 2
    add     t5, t5, a7
    add     t5, t5, a7
    add     t5, t5, a7
    add     t5, t5, a7
    bne     t4, t5, fail

    # keep a0 bounded
    andi    a0, a0, 0x3ff
    addi    a7, a7, -1
    bnez    a7, loop
    li      a0, 0
    j       done

fail:
    li      a0, 1

done:
    ld      s0, 0(sp)
    ld      s1, 8(sp)
    ld      s2, 16(sp)
    ld      s3, 24(sp)
    ld      s4, 32(sp)
    ld      s5, 40(sp)
    ld      s6, 48(sp)
    ld      s7, 56(sp)
    ld      s8, 64(sp)
    ld      s9, 72(sp)
    ld      s10, 80(sp)
    ld      s11, 88(sp)
    addi    sp, sp, 112
    ret
