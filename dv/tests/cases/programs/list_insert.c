// Sorted linked list built by inserts, walked and pruned

#include "programs.h"

struct node {
    struct node *next;
    uint32_t key;
    uint16_t count;
    uint8_t tag;
};

static struct node pool[128];
static struct node *head;
static uint64_t walks[8];

NOINLINE static void insert(struct node *item)
{
    struct node **link = &head;
    while (*link != NULL && (*link)->key < item->key)
        link = &(*link)->next;
    if (*link != NULL && (*link)->key == item->key) {
        (*link)->count++;
        return;
    }
    item->next = *link;
    *link = item;
}

NOINLINE static uint64_t walk(unsigned *length)
{
    uint64_t sum = 0;
    unsigned n = 0;
    uint32_t last = 0;
    for (struct node *p = head; p != NULL; p = p->next) {
        if (p->key < last)
            return 0;
        last = p->key;
        sum = sum * 3 + p->key + p->count + p->tag;
        n++;
    }
    *length = n;
    return sum;
}

// Unlink every node whose tag has the given bit set
NOINLINE static void prune(uint8_t bit)
{
    struct node **link = &head;
    while (*link != NULL) {
        if ((*link)->tag & bit)
            *link = (*link)->next;
        else
            link = &(*link)->next;
    }
}

int main(void)
{
    uint64_t state = 1234;
    unsigned length = 0;
    int errors = 0;

    for (unsigned i = 0; i < sizeof pool / sizeof pool[0]; i++) {
        pool[i].key = (uint32_t)(next_random(&state) % 500);
        pool[i].count = 1;
        pool[i].tag = (uint8_t)i;
        insert(&pool[i]);
        if ((i & 31) == 31) {
            walks[i / 32] = walk(&length);
            errors += walks[i / 32] == 0;
        }
    }
    prune(1);
    walks[5] = walk(&length);
    prune(4);
    walks[6] = walk(&length);
    walks[7] = length;
    return errors;
}
