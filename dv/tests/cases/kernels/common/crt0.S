/*
 * crt0 for the Ronda-LSU kernels (bare metal, machine mode, no libc).
 *
 *  - sets gp, sp (stack in the image's own RAM, see link.ld) and mtvec,
 *  - zeroes .bss with doubleword stores,
 *  - calls main(); main returns 0 for pass or a non-zero failure code,
 *  - reports through the HTIF tohost word: 1 means pass, (code << 1) | 1
 *    means fail with that code (Spike then exits with status "code").
 *
 * Any trap ends the run with failure code 0x400 + mcause.
 */
        .section .text.init, "ax", @progbits
        .globl  _start
        .type   _start, @function
_start:
        .option push
        .option norelax
        la      gp, __global_pointer$
        .option pop
        la      sp, __stack_top
        la      t0, trap_entry
        csrw    mtvec, t0

        /* zero .bss (link.ld aligns both ends to 8 bytes) */
        la      t0, __bss_start
        la      t1, __bss_end
1:      bgeu    t0, t1, 2f
        sd      zero, 0(t0)
        addi    t0, t0, 8
        j       1b
2:
        call    main
        /* fall through with a0 = exit code */
        .globl  kernel_exit
        .type   kernel_exit, @function
kernel_exit:
        slli    a0, a0, 1
        ori     a0, a0, 1
        la      t0, tohost
        sd      a0, 0(t0)
3:      j       3b

        .align  2
trap_entry:
        csrr    a0, mcause
        addi    a0, a0, 0x400
        j       kernel_exit

        /* HTIF mailbox; Spike polls tohost. */
        .section .tohost, "aw", @progbits
        .align  6
        .globl  tohost
tohost: .dword  0
        .align  6
        .globl  fromhost
fromhost:
        .dword  0
