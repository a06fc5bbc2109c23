# Start code of the test programs

    .section .text.start
    .globl _start
_start:
    la sp, __stack_top
    call main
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
