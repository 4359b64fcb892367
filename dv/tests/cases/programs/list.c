// =============================================================================
// list.c : linked-list walks that update, unlink and insert nodes
// =============================================================================

#include "common.h"

#define NODES  96
#define ROUNDS 6

struct node {
    struct node *next;
    int32_t key;
    uint16_t visits;
    uint8_t flag;
    int8_t delta;
};

static struct node pool[NODES];
static uint8_t order[NODES];

int main(void)
{
    uint64_t state = 0x082efa98ec4e6c89ull;
    struct node *head = 0;
    uint64_t checksum = 0;

    // Link the pool in a shuffled order so the walk jumps between lines
    for (int i = 0; i < NODES; i++)
        order[i] = (uint8_t)i;
    for (int i = NODES - 1; i > 0; i--) {
        int j = (int)(next_random(&state) % (uint64_t)(i + 1));
        uint8_t swap = order[i];
        order[i] = order[j];
        order[j] = swap;
    }
    for (int i = 0; i < NODES; i++) {
        struct node *item = &pool[order[i]];
        uint64_t pick = next_random(&state);
        item->key = (int32_t)pick;
        item->delta = (int8_t)(pick >> 40);
        item->visits = 0;
        item->flag = 0;
        item->next = head;
        head = item;
    }

    for (int round = 0; round < ROUNDS; round++) {
        struct node **link = &head;
        int position = 0;

        while (*link) {
            struct node *item = *link;
            item->visits++;
            item->key += item->delta;
            if ((position++ % 7) == round && item->flag == 0) {
                // Unlink, then put it back at the head
                *link = item->next;
                item->flag = 1;
                item->next = head;
                head = item;
                continue;
            }
            item->flag = 0;
            link = &item->next;
        }
    }

    for (struct node *item = head; item; item = item->next)
        checksum = checksum * 131 + (uint64_t)(int64_t)item->key + item->visits;
    return (int)(checksum ^ (checksum >> 32));
}
