/* Kernel start-up code */
        .section .text.init, "ax", @progbits
        .globl  _start
        .type   _start, @function
_start:
        /* Set gp, sp and the trap vector */
        .option push
        .option norelax
        la      gp, __global_pointer$
        .option pop
        la      sp, __stack_top
        la      t0, trap_entry
        csrw    mtvec, t0

        /* Zero .bss, whose ends link.ld aligns to 8 bytes */
        la      t0, __bss_start
        la      t1, __bss_end
1:      bgeu    t0, t1, 2f
        sd      zero, 0(t0)
        addi    t0, t0, 8
        j       1b
2:
        call    main

        /* Report (code << 1) | 1 through tohost, 1 being a pass */
        .globl  kernel_exit
        .type   kernel_exit, @function
kernel_exit:
        slli    a0, a0, 1
        ori     a0, a0, 1
        la      t0, tohost
        sd      a0, 0(t0)
3:      j       3b

        /* End any trap with failure code 0x400 + mcause. */
        .align  2
trap_entry:
        csrr    a0, mcause
        addi    a0, a0, 0x400
        j       kernel_exit

        /* Place the HTIF mailbox that Spike polls */
        .section .tohost, "aw", @progbits
        .align  6
        .globl  tohost
tohost: .dword  0
        .align  6
        .globl  fromhost
fromhost:
        .dword  0
