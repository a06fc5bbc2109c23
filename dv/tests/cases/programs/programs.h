// Helpers of the C test programs

#ifndef PROGRAMS_H
#define PROGRAMS_H

#include <stddef.h>
#include <stdint.h>

#define NOINLINE __attribute__((noinline))

// Step a 64-bit linear congruential generator
static inline uint64_t next_random(uint64_t *state)
{
    *state = *state * 6364136223846793005ULL + 1442695040888963407ULL;
    return *state >> 29;
}

#endif
