# LR/SC and AMO loops of both widths, with acquire and release

    .text
    .globl main
main:
    la s0, counters

    # Increment a word and a doubleword with LR/SC retry loops
    addi s3, s0, 8
    li t0, 40
1:  lr.w t1, (s0)
    addi t1, t1, 3
    sc.w t2, t1, (s0)
    bnez t2, 1b
2:  lr.d.aq t1, (s3)
    addi t1, t1, -5
    sc.d.rl t2, t1, (s3)
    bnez t2, 2b
    addi t0, t0, -1
    bnez t0, 1b

    # Each AMO on words and doublewords, results kept in a log
    la s1, log
    li t0, 12
    li t3, -7
3:  addi t5, s0, 16
    amoadd.w a0, t3, (t5)
    addi t5, s0, 20
    amoswap.w.aq a1, t0, (t5)
    addi t5, s0, 24
    amoxor.w.rl a2, t3, (t5)
    addi t5, s0, 32
    amoand.d a3, t3, (t5)
    addi t5, s0, 40
    amoor.d.aqrl a4, t0, (t5)
    addi t5, s0, 48
    amomin.w a5, t3, (t5)
    addi t5, s0, 56
    amomax.d a6, t3, (t5)
    addi t5, s0, 64
    amominu.d a7, t0, (t5)
    addi t5, s0, 52
    amomaxu.w t4, t3, (t5)
    sd a0, 0(s1)
    sd a1, 8(s1)
    sd a2, 16(s1)
    sd a3, 24(s1)
    sd a4, 32(s1)
    sd a5, 40(s1)
    sd a6, 48(s1)
    sd a7, 56(s1)
    sd t4, 64(s1)
    addi s1, s1, 72
    addi t3, t3, 5
    addi t0, t0, -1
    bnez t0, 3b

    # A spin lock taken with AMOSWAP.aq and released with a fence and a store
    la s2, lock
    li t0, 24
4:  li t1, 1
5:  amoswap.w.aq t2, t1, (s2)
    bnez t2, 5b
    lw t3, 4(s2)
    addi t3, t3, 1
    sw t3, 4(s2)
    fence rw, w
    sw zero, 0(s2)
    addi t0, t0, -1
    bnez t0, 4b

    # Plain loads and stores around fences of each kind
    ld t1, 0(s0)
    fence r, r
    sd t1, 72(s0)
    fence w, w
    ld t2, 72(s0)
    fence.tso
    sd t2, 80(s0)
    fence rw, rw
    ld t3, 80(s0)
    sub a0, t3, t1
    ret

    .data
    .balign 64
counters:
    .dword 100, 1000, 0x7fffffff80000001, 0x00ff00ff00ff00ff, 0xf0f0f0f0f0f0f0f0
    .dword 0x8000000000000000, 5, -1, 0, 0, 0, 0
lock:
    .word 0, 0
    .balign 64
log:
    .zero 72 * 12
