// Overlapping moves of odd sizes

#include "programs.h"

static uint8_t buffer[1024];
static uint8_t shadow[1024];
static uint32_t marks[64];

// Copy forward when the target is below the source, backward otherwise
NOINLINE static void move_bytes(uint8_t *dst, const uint8_t *src, size_t n)
{
    if (dst == src || n == 0)
        return;
    if (dst < src) {
        if ((((uintptr_t)dst ^ (uintptr_t)src) & 7) == 0) {
            while (n > 0 && ((uintptr_t)dst & 7) != 0) {
                *dst++ = *src++;
                n--;
            }
            for (; n >= 8; n -= 8, dst += 8, src += 8)
                *(uint64_t *)dst = *(const uint64_t *)src;
        }
        while (n-- > 0)
            *dst++ = *src++;
    } else {
        dst += n;
        src += n;
        if ((((uintptr_t)dst ^ (uintptr_t)src) & 3) == 0) {
            while (n > 0 && ((uintptr_t)dst & 3) != 0) {
                *--dst = *--src;
                n--;
            }
            for (; n >= 4; n -= 4) {
                dst -= 4;
                src -= 4;
                *(uint32_t *)dst = *(const uint32_t *)src;
            }
        }
        while (n-- > 0)
            *--dst = *--src;
    }
}

// Reference move through a second buffer, byte by byte
NOINLINE static void move_reference(uint8_t *base, size_t dst, size_t src, size_t n)
{
    for (size_t i = 0; i < n; i++)
        shadow[i] = base[src + i];
    for (size_t i = 0; i < n; i++)
        base[dst + i] = shadow[i];
}

int main(void)
{
    static uint8_t expect[1024];
    static const int16_t shifts[] = {1, -1, 3, -5, 8, -8, 13, -24, 4, -4, 63, -65};
    uint64_t state = 99;
    int errors = 0;

    for (size_t i = 0; i < sizeof buffer; i++) {
        buffer[i] = (uint8_t)next_random(&state);
        expect[i] = buffer[i];
    }

    // Move odd-sized windows by small and large distances both ways
    for (unsigned k = 0; k < sizeof shifts / sizeof shifts[0]; k++) {
        size_t n = 37 + 22 * k;
        size_t src = 200 + 7 * k;
        size_t dst = (size_t)((long)src + shifts[k]);
        move_bytes(buffer + dst, buffer + src, n);
        move_reference(expect, dst, src, n);
        size_t low = (dst < src ? dst : src) - 8;
        size_t high = (dst < src ? src : dst) + n + 8;
        uint32_t mismatches = 0;
        for (size_t i = low; i < high; i++)
            mismatches += buffer[i] != expect[i];
        marks[k] = mismatches;
        errors += mismatches != 0;
    }
    return errors;
}
