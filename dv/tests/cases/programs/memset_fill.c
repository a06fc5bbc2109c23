// Fills of odd sizes with byte, halfword and doubleword stores

#include "programs.h"

static uint8_t area[1536];
static uint64_t totals[40];

NOINLINE static void set_bytes(uint8_t *dst, uint8_t value, size_t n)
{
    uint64_t wide = value * 0x0101010101010101ULL;
    while (n > 0 && ((uintptr_t)dst & 7) != 0) {
        *dst++ = value;
        n--;
    }
    for (; n >= 32; n -= 32, dst += 32) {
        ((uint64_t *)dst)[0] = wide;
        ((uint64_t *)dst)[1] = wide;
        ((uint64_t *)dst)[2] = wide;
        ((uint64_t *)dst)[3] = wide;
    }
    for (; n >= 8; n -= 8, dst += 8)
        *(uint64_t *)dst = wide;
    if (n >= 4) {
        *(uint32_t *)dst = (uint32_t)wide;
        dst += 4;
        n -= 4;
    }
    if (n >= 2) {
        *(uint16_t *)dst = (uint16_t)wide;
        dst += 2;
        n -= 2;
    }
    if (n > 0)
        *dst = value;
}

NOINLINE static uint64_t total(const uint8_t *p, size_t n)
{
    uint64_t sum = 0;
    for (size_t i = 0; i < n; i++)
        sum += (uint64_t)p[i] << (i & 15);
    return sum;
}

int main(void)
{
    uint64_t state = 5;
    int errors = 0;

    for (unsigned k = 0; k < 40; k++) {
        size_t offset = next_random(&state) % 512;
        size_t n = 1 + next_random(&state) % 300;
        uint8_t value = (uint8_t)(0x11 * k + 3);
        set_bytes(area + offset, value, n);
        for (size_t i = 0; i < n; i++)
            errors += area[offset + i] != value;
        totals[k] = total(area + offset - (offset & 3), n + 8);
    }
    return errors;
}
