// String length and comparison, bytewise and a word at a time

#include "programs.h"

static char text[2048];
static uint16_t lengths[64];
static int8_t orders[64];

NOINLINE static size_t length_bytes(const char *s)
{
    const char *p = s;
    while (*p != 0)
        p++;
    return (size_t)(p - s);
}

// Scan aligned doublewords for a zero byte after the unaligned head
NOINLINE static size_t length_words(const char *s)
{
    const char *p = s;
    while (((uintptr_t)p & 7) != 0) {
        if (*p == 0)
            return (size_t)(p - s);
        p++;
    }
    const uint64_t *word = (const uint64_t *)p;
    for (;;) {
        uint64_t w = *word;
        if (((w - 0x0101010101010101ULL) & ~w & 0x8080808080808080ULL) != 0)
            break;
        word++;
    }
    p = (const char *)word;
    while (*p != 0)
        p++;
    return (size_t)(p - s);
}

NOINLINE static int compare(const char *a, const char *b)
{
    while (*a != 0 && *a == *b) {
        a++;
        b++;
    }
    return (int)(uint8_t)*a - (int)(uint8_t)*b;
}

int main(void)
{
    uint64_t state = 41;
    char *starts[32];
    size_t used = 0;
    int errors = 0;

    // Lay out strings of odd lengths at odd offsets, some sharing a prefix
    for (unsigned k = 0; k < 32; k++) {
        used += 1 + (k & 3);
        size_t n = (k & 1) ? 3 + next_random(&state) % 40 : 17 + 4 * k;
        starts[k] = text + used;
        for (size_t i = 0; i < n; i++)
            text[used + i] = (char)('a' + (k & 4 ? i % 7 : (next_random(&state) % 26)));
        text[used + n] = 0;
        used += n + 1;
        if (length_bytes(starts[k]) != n || length_words(starts[k]) != n)
            errors++;
        lengths[k] = (uint16_t)n;
    }

    // Compare neighbours and each string with itself
    for (unsigned k = 0; k < 31; k++) {
        int order = compare(starts[k], starts[k + 1]);
        int back = compare(starts[k + 1], starts[k]);
        orders[2 * k] = (int8_t)(order > 0 ? 1 : (order < 0 ? -1 : 0));
        orders[2 * k + 1] = (int8_t)(back > 0 ? 1 : (back < 0 ? -1 : 0));
        errors += (order > 0) != (back < 0);
        errors += compare(starts[k], starts[k]) != 0;
    }
    return errors;
}
