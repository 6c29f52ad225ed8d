    .section .text.init, "ax"
    .globl _start
_start:
    # no compressed code before gp is set
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop
    la      sp, __stack_top
    la      t0, trap_entry
    csrw    mtvec, t0

    # FP unit on
    li      t0, 0x2000
    csrs    mstatus, t0
    csrwi   fcsr, 0

    # clear bss
    la      t0, __bss_start
    la      t1, __bss_end
1:
    bgeu    t0, t1, 2f
    sd      zero, 0(t0)
    addi    t0, t0, 8
    j       1b
2:
    call    main

    # exit code to the host
    slli    a0, a0, 1
    ori     a0, a0, 1
    la      t0, tohost
    sd      a0, 0(t0)
3:
    j       3b

    # any trap exits with code 127
    .align  2
trap_entry:
    li      a0, 255
    la      t0, tohost
    sd      a0, 0(t0)
4:
    j       4b

    .section .tohost, "aw", @progbits
    .align  6
    .globl  tohost
tohost:
    .dword  0
    .align  6
    .globl  fromhost
fromhost:
    .dword  0
