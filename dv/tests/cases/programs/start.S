# Start code of the test programs

    .section .text.start
    .globl _start
_start:
#ifndef QEMU_USER
    # Send every trap to the exit path
    la t0, trap_exit
    csrw mtvec, t0
#endif
    la sp, __stack_top
    call main

#ifdef QEMU_USER
    mv s0, a0

    # Write the data region to standard output
    li a0, 1
    la a1, __data_start
    la a2, __data_end
    sub a2, a2, a1
    li a7, 64
    ecall

    # Exit with the result of main
    mv a0, s0
    li a7, 93
    ecall
#else
    # Report the result of main through HTIF, where 1 means a result of 0
    slli a0, a0, 1
    ori a0, a0, 1
exit:
    la t0, tohost
    sd a0, 0(t0)
1:  j 1b

    # Report a trap as 0x100 plus its cause
    .align 2
trap_exit:
    csrr a0, mcause
    addi a0, a0, 0x100
    slli a0, a0, 1
    ori a0, a0, 1
    j exit
#endif

    # Host interface words that Spike polls
    .section .tohost, "aw", @progbits
    .align 6
    .globl tohost
tohost:
    .dword 0
    .align 6
    .globl fromhost
fromhost:
    .dword 0
