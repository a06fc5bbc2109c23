# Rounds of doubleword stores to 24 new lines, each round closed by an acquire AMO

    .text
    .globl main
main:
    la s0, lines
    la s1, counter
    li t0, 8

    # Store to 24 lines that no earlier round touched, more than the store buffer holds
1:  li t2, 24
2:  sd t0, 0(s0)
    sd t2, 8(s0)
    addi s0, s0, 64
    addi t2, t2, -1
    bnez t2, 2b

    # Close odd rounds with AMOADD.aq and even rounds with AMOOR.aqrl
    andi t3, t0, 1
    beqz t3, 3f
    amoadd.d.aq a0, t0, (s1)
    j 4f
3:  amoor.d.aqrl a0, t0, (s1)
4:  sd a0, 8(s1)
    addi s1, s1, 16
    addi t0, t0, -1
    bnez t0, 1b

    li a0, 0
    ret

    .data
    .balign 64
counter:
    .dword 3, 0, 5, 0, 7, 0, 9, 0, 11, 0, 13, 0, 15, 0, 17, 0
    .bss
    .balign 64
lines:
    .zero 64 * 24 * 8
