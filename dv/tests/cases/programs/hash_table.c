// Open-addressing hash table with deletes and reinserts

#include "programs.h"

#define SLOTS 256

enum { EMPTY, USED, DELETED };

struct slot {
    uint64_t key;
    uint32_t value;
    uint8_t state;
};

static struct slot table[SLOTS];
static uint64_t keys[200];
static uint32_t found[4];

static unsigned hash(uint64_t key)
{
    key ^= key >> 31;
    key *= 0x7FB5D329728EA185ULL;
    key ^= key >> 27;
    return (unsigned)key & (SLOTS - 1);
}

NOINLINE static int put(uint64_t key, uint32_t value)
{
    unsigned i = hash(key);
    int reuse = -1;
    for (unsigned probes = 0; probes < SLOTS; probes++, i = (i + 1) & (SLOTS - 1)) {
        if (table[i].state == USED && table[i].key == key) {
            table[i].value = value;
            return 1;
        }
        if (table[i].state == DELETED && reuse < 0)
            reuse = (int)i;
        if (table[i].state == EMPTY) {
            if (reuse >= 0)
                i = (unsigned)reuse;
            table[i].key = key;
            table[i].value = value;
            table[i].state = USED;
            return 1;
        }
    }
    return 0;
}

NOINLINE static struct slot *get(uint64_t key)
{
    unsigned i = hash(key);
    for (unsigned probes = 0; probes < SLOTS; probes++, i = (i + 1) & (SLOTS - 1)) {
        if (table[i].state == EMPTY)
            return NULL;
        if (table[i].state == USED && table[i].key == key)
            return &table[i];
    }
    return NULL;
}

NOINLINE static void drop(uint64_t key)
{
    struct slot *s = get(key);
    if (s != NULL)
        s->state = DELETED;
}

int main(void)
{
    uint64_t state = 77;
    int errors = 0;

    for (unsigned i = 0; i < 200; i++) {
        keys[i] = next_random(&state) | ((uint64_t)i << 40);
        errors += !put(keys[i], i);
    }

    // Delete every third key, look all up, then put the deleted ones back
    for (unsigned i = 0; i < 200; i += 3)
        drop(keys[i]);
    for (unsigned i = 0; i < 200; i++) {
        struct slot *s = get(keys[i]);
        if (i % 3 == 0)
            errors += s != NULL;
        else
            errors += s == NULL || s->value != i;
        found[0] += s != NULL;
    }
    for (unsigned i = 0; i < 200; i += 3)
        errors += !put(keys[i], i + 1000);
    for (unsigned i = 0; i < 200; i++) {
        struct slot *s = get(keys[i]);
        errors += s == NULL;
        found[1] += s != NULL ? s->value : 0;
    }
    found[2] = get(0x1234) != NULL;
    found[3] = (uint32_t)errors;
    return errors;
}
