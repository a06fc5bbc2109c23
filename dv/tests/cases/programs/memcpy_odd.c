// Copies of odd sizes and alignments

#include "programs.h"

static uint8_t source[600];
static uint8_t target[640];
static uint64_t sums[48];

// Align the destination, then move the widest units the source alignment allows
NOINLINE static void copy_bytes(uint8_t *dst, const uint8_t *src, size_t n)
{
    while (n > 0 && ((uintptr_t)dst & 7) != 0) {
        *dst++ = *src++;
        n--;
    }
    if (((uintptr_t)src & 7) == 0) {
        for (; n >= 8; n -= 8, dst += 8, src += 8)
            *(uint64_t *)dst = *(const uint64_t *)src;
    } else if (((uintptr_t)src & 3) == 0) {
        for (; n >= 4; n -= 4, dst += 4, src += 4)
            *(uint32_t *)dst = *(const uint32_t *)src;
    } else if (((uintptr_t)src & 1) == 0) {
        for (; n >= 2; n -= 2, dst += 2, src += 2)
            *(uint16_t *)dst = *(const uint16_t *)src;
    }
    while (n-- > 0)
        *dst++ = *src++;
}

// Read aligned source doublewords and merge neighbours with shifts
NOINLINE static void copy_shifted(uint8_t *dst, const uint8_t *src, size_t n)
{
    while (n > 0 && ((uintptr_t)dst & 7) != 0) {
        *dst++ = *src++;
        n--;
    }
    unsigned shift = ((uintptr_t)src & 7) * 8;
    if (shift != 0 && n >= 16) {
        const uint64_t *word = (const uint64_t *)((uintptr_t)src & ~(uintptr_t)7);
        uint64_t low = *word++;
        for (; n >= 16; n -= 8, dst += 8, src += 8) {
            uint64_t high = *word++;
            *(uint64_t *)dst = (low >> shift) | (high << (64 - shift));
            low = high;
        }
    }
    while (n-- > 0)
        *dst++ = *src++;
}

NOINLINE static uint64_t sum_bytes(const uint8_t *p, size_t n)
{
    uint64_t sum = 0;
    for (size_t i = 0; i < n; i++)
        sum = sum * 31 + p[i];
    return sum;
}

int main(void)
{
    static const uint16_t sizes[] = {1, 3, 7, 9, 15, 17, 31, 33, 63, 65, 127, 255};
    uint64_t state = 7;
    int errors = 0;

    for (size_t i = 0; i < sizeof source; i++)
        source[i] = (uint8_t)next_random(&state);

    // Run each size at a spread of source and destination offsets
    for (unsigned k = 0; k < sizeof sizes / sizeof sizes[0]; k++) {
        for (unsigned variant = 0; variant < 4; variant++) {
            unsigned src_offset = (k * 3 + variant * 5) & 7;
            unsigned dst_offset = (k + variant * 3) & 7;
            size_t n = sizes[k];
            uint8_t *dst = target + 64 * (variant & 1) + dst_offset;
            const uint8_t *src = source + 8 * k + src_offset;
            if (variant & 2)
                copy_shifted(dst, src, n);
            else
                copy_bytes(dst, src, n);
            for (size_t i = 0; i < n; i++)
                errors += dst[i] != src[i];
            sums[4 * k + variant] = sum_bytes(dst, n);
        }
    }
    return errors;
}
