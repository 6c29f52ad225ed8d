    .text
    .globl  main
main:
    li      a5, 0                   # failure code
    li      t6, 40                  # iterations
    li      a0, 0x1234
    fmv.d.x fa0, a0
    fcvt.d.l fa1, a0

loop:
    # integer moves, base and compressed forms
    addi    a0, a0, 37
    mv      a1, a0
    c.mv    a2, a1
    addi    a3, a2, 0
    or      a4, a3, zero
    add     s2, zero, a4
    xor     s3, s2, zero
    sub     s4, s3, zero
    bne     s4, a0, fail

    # chained moves with the source overwritten
    mv      s5, s4
    addi    s4, s4, 1
    mv      s6, s5
    sub     t0, s4, s6
    li      t1, 1
    bne     t0, t1, fail

    # move onto itself
    mv      s6, s6
    bne     s6, s5, fail

    # zero idioms
    li      t0, 0
    c.li    t1, 0
    xor     t2, a0, a0
    sub     t3, a1, a1
    and     t4, a2, zero
    andi    t5, a3, 0
    sltu    s7, a4, a4
    or      s8, t0, t1
    or      s8, s8, t2
    or      s8, s8, t3
    or      s8, s8, t4
    or      s8, s8, t5
    or      s8, s8, s7
    bnez    s8, fail

    # move of a zero idiom result
    mv      s9, t2
    add     s9, s9, a0
    bne     s9, a0, fail

    # FP moves
    fcvt.d.l fa2, a0
    fmv.d   fa3, fa2
    fsgnj.d fa4, fa3, fa3
    fmv.d   fa5, fa4
    fadd.d  fa6, fa5, fa3
    fadd.d  fa7, fa2, fa2
    feq.d   t0, fa6, fa7
    beqz    t0, fail

    # FP zero idioms
    fmv.d.x ft0, zero
    fcvt.d.l ft1, zero
    fmv.x.d t0, ft0
    fmv.x.d t1, ft1
    or      t0, t0, t1
    bnez    t0, fail

    # copies between the files
    fmv.x.d s10, fa5
    fmv.d.x ft2, s10
    feq.d   t0, ft2, fa2
    beqz    t0, fail

    # FMA on moved values
    fmadd.d ft3, fa3, fa4, fa5
    fmul.d  ft4, fa2, fa2
    fadd.d  ft4, ft4, fa2
    feq.d   t0, ft3, ft4
    beqz    t0, fail

    addi    t6, t6, -1
    bnez    t6, loop

    mv      a0, a5
    ret

fail:
    li      a0, 1
    ret
