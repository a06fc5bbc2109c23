// Deep recursion that spills and refills the stack

#include "programs.h"

static uint64_t results[6];

NOINLINE static void scramble(uint64_t *frame, unsigned n, uint64_t seed)
{
    for (unsigned i = 0; i < n; i++)
        frame[i] = seed * (i + 3) ^ (frame[i] >> 3);
}

// Keep many values live across the call, so the callee-saved registers spill
NOINLINE static uint64_t descend(unsigned depth, uint64_t a, uint64_t b)
{
    uint64_t frame[5];
    for (unsigned i = 0; i < 5; i++)
        frame[i] = a + i;
    scramble(frame, 5, b);
    uint64_t c = a * 3 + b;
    uint64_t d = a ^ (b << 7);
    uint64_t e = frame[0] + frame[4];
    uint64_t f = frame[2] - b;
    uint64_t g = c * d;
    uint64_t h = e ^ f;
    uint64_t below = depth == 0 ? frame[1] : descend(depth - 1, c + frame[3], d ^ e);
    return below + c + d * 5 + e * 7 + f * 11 + g * 13 + h * 17 + frame[1] + frame[2] + frame[3];
}

NOINLINE static int is_even(unsigned n);

NOINLINE static int is_odd(unsigned n)
{
    return n == 0 ? 0 : is_even(n - 1);
}

NOINLINE static int is_even(unsigned n)
{
    return n == 0 ? 1 : is_odd(n - 1);
}

NOINLINE static uint64_t ackermann(uint64_t m, uint64_t n)
{
    if (m == 0)
        return n + 1;
    if (n == 0)
        return ackermann(m - 1, 1);
    return ackermann(m - 1, ackermann(m, n - 1));
}

int main(void)
{
    int errors = 0;

    results[0] = descend(180, 1, 2);
    results[1] = descend(60, 5, 9);
    results[2] = is_even(301);
    results[3] = is_odd(301);
    results[4] = ackermann(2, 9);
    results[5] = descend(180, 1, 2);
    errors += results[0] != results[5];
    errors += results[2] != 0 || results[3] != 1;
    errors += results[4] != 21;
    return errors;
}
