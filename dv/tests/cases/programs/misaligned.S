# Misaligned loads and stores within a doubleword, across doublewords and across lines

    .text
    .globl main
main:
    la t0, buffer
    la t1, results

    # Fill two lines with a known pattern
    li t2, 0x0706050403020100
    li t3, 0x0808080808080808
    li t4, 16
1:  sd t2, 0(t0)
    add t2, t2, t3
    addi t0, t0, 8
    addi t4, t4, -1
    bnez t4, 1b
    la t0, buffer

    # Loads inside one doubleword
    lh a0, 1(t0)
    lhu a1, 3(t0)
    lw a2, 2(t0)
    lwu a3, 9(t0)
    sd a0, 0(t1)
    sd a1, 8(t1)
    sd a2, 16(t1)
    sd a3, 24(t1)

    # Loads across a doubleword boundary
    lh a0, 7(t0)
    lw a1, 13(t0)
    ld a2, 3(t0)
    ld a3, 21(t0)
    sd a0, 32(t1)
    sd a1, 40(t1)
    sd a2, 48(t1)
    sd a3, 56(t1)

    # Loads across the line boundary
    lhu a0, 63(t0)
    lw a1, 61(t0)
    ld a2, 57(t0)
    ld a3, 59(t0)
    sd a0, 64(t1)
    sd a1, 72(t1)
    sd a2, 80(t1)
    sd a3, 88(t1)

    # Stores across doublewords and lines, each read back at once
    li a4, 0x1122334455667788
    sh a4, 15(t0)
    lhu a0, 15(t0)
    sw a4, 30(t0)
    lw a1, 30(t0)
    sd a4, 44(t0)
    ld a2, 44(t0)
    sd a4, 62(t0)
    ld a3, 62(t0)
    sd a0, 96(t1)
    sd a1, 104(t1)
    sd a2, 112(t1)
    sd a3, 120(t1)

    # Narrow reads of what the misaligned stores left
    ld a0, 40(t0)
    ld a1, 48(t0)
    ld a2, 56(t0)
    ld a3, 64(t0)
    lbu a5, 63(t0)
    sd a0, 128(t1)
    sd a1, 136(t1)
    sd a2, 144(t1)
    sd a3, 152(t1)
    sd a5, 160(t1)

    # Walk an odd stride over both lines with every size
    li t4, 0
2:  add t5, t0, t4
    lh a0, 0(t5)
    lw a1, 0(t5)
    ld a2, 0(t5)
    add a0, a0, a1
    add a0, a0, a2
    sd a0, 168(t1)
    sw a0, 1(t5)
    addi t4, t4, 7
    li t6, 112
    blt t4, t6, 2b

    li a0, 0
    ret

    .data
    .balign 64
buffer:
    .zero 192
results:
    .zero 176
