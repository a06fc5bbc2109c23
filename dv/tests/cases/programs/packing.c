// Byte and halfword packing, with narrow and wide accesses to the same bytes

#include "programs.h"

struct record {
    uint8_t kind;
    int8_t delta;
    uint16_t length;
    int16_t offset;
    uint8_t flags;
    uint8_t spare;
    uint32_t id;
    uint32_t bits;
};

static struct record records[48] __attribute__((aligned(8)));
static uint64_t packed[48];
static uint8_t bytes[256] __attribute__((aligned(64)));
static int64_t signs[64];

// Store the fields one by one, then read the record back as doublewords
NOINLINE static uint64_t pack(struct record *r, unsigned i)
{
    volatile struct record *v = r;
    v->kind = (uint8_t)(i * 37);
    v->delta = (int8_t)(100 - 9 * (int)i);
    v->length = (uint16_t)(i * 1031);
    v->offset = (int16_t)(-300 * (int)i);
    v->flags = (uint8_t)(0x80 | i);
    v->spare = 0;
    v->id = 0xA5000000u + i * 0x10001u;
    v->bits = (i << 27) | (i << 9) | (i & 7);
    volatile uint64_t *words = (volatile uint64_t *)r;
    return words[0] ^ (words[1] << 1);
}

// Insert and extract bit fields with read-modify-write of halfwords
NOINLINE static void set_field(volatile uint16_t *h, unsigned shift, unsigned width, unsigned value)
{
    uint16_t mask = (uint16_t)(((1u << width) - 1) << shift);
    *h = (uint16_t)((*h & ~mask) | ((value << shift) & mask));
}

int main(void)
{
    volatile uint8_t *b = bytes;
    volatile uint16_t *h = (volatile uint16_t *)bytes;
    volatile uint32_t *w = (volatile uint32_t *)bytes;
    volatile uint64_t *d = (volatile uint64_t *)bytes;
    int errors = 0;

    for (unsigned i = 0; i < 48; i++)
        packed[i] = pack(&records[i], i);

    // Fill with bytes, read back as halfwords, words and doublewords
    for (unsigned i = 0; i < 64; i++)
        b[i] = (uint8_t)(0xF1 + 13 * i);
    for (unsigned i = 0; i < 8; i++) {
        uint64_t built = 0;
        for (unsigned k = 0; k < 8; k++)
            built |= (uint64_t)(uint8_t)(0xF1 + 13 * (8 * i + k)) << (8 * k);
        errors += d[i] != built;
        errors += w[2 * i + 1] != (uint32_t)(built >> 32);
        errors += h[4 * i + 2] != (uint16_t)(built >> 32);
    }

    // Sign and zero extension of every narrow width
    for (unsigned i = 0; i < 16; i++) {
        signs[4 * i] = ((volatile int8_t *)bytes)[i * 3];
        signs[4 * i + 1] = ((volatile int16_t *)bytes)[i + 1];
        signs[4 * i + 2] = ((volatile int32_t *)bytes)[i / 2];
        signs[4 * i + 3] = (int64_t)(w[i] + h[i] + b[i]);
    }

    // Halfword fields over a word written just before
    for (unsigned i = 0; i < 32; i++) {
        w[16 + i] = 0x12345678u * (i + 1);
        set_field(&h[32 + 2 * i], 3, 5, i);
        set_field(&h[33 + 2 * i], 10, 6, 63 - i);
        b[64 + 4 * i + 1] ^= 0xFF;
    }

    // Wide stores overwritten in part by narrow ones, then read wide
    for (unsigned i = 0; i < 8; i++) {
        d[24 + i] = 0x0123456789ABCDEFULL ^ i;
        b[8 * (24 + i) + (i & 7)] = 0xEE;
        h[4 * (24 + i) + 3 - (i & 3)] = 0xBEEF;
        signs[i] ^= d[24 + i];
    }
    return errors;
}
