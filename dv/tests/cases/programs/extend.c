// =============================================================================
// extend.c : byte, half, word and double accesses with both extensions
// =============================================================================

#include "common.h"

#define BYTES 512

static uint8_t area[BYTES] __attribute__((aligned(64)));
static uint64_t results[64];

int main(void)
{
    uint64_t state = 0x452821e638d01377ull;
    uint64_t checksum = 0;

    // Values with the top bit of each width set and clear
    for (int i = 0; i < BYTES; i += 8)
        store_d(&area[i], next_random(&state) | 0x8000800080008080ull);
    for (int i = 0; i < BYTES; i += 24) {
        store_b(&area[i + 1], 0x7f);
        store_h(&area[i + 2], 0x7fff);
        store_w(&area[i + 4], 0x7fffffff);
        store_b(&area[i + 9], 0x80);
        store_h(&area[i + 10], 0x8000);
        store_w(&area[i + 12], 0x80000000);
    }

    for (int i = 0; i < BYTES; i += 8) {
        int64_t sum = 0;
        sum += load_b(&area[i + 1]);
        sum += (int64_t)load_bu(&area[i + 1]);
        sum += load_h(&area[i + 2]);
        sum += (int64_t)load_hu(&area[i + 2]);
        sum += load_w(&area[i + 4]);
        sum += (int64_t)load_wu(&area[i + 4]);
        sum ^= (int64_t)load_d(&area[i]);
        checksum = checksum * 17 + (uint64_t)sum;
        results[(i / 8) & 63] = (uint64_t)sum;
    }

    // Narrow stores into a loaded doubleword, then reload it whole
    for (int i = 0; i < BYTES; i += 16) {
        store_b(&area[i + 3], (uint64_t)load_b(&area[i + 7]));
        store_h(&area[i + 6], (uint64_t)load_hu(&area[i]));
        store_w(&area[i + 8], (uint64_t)load_w(&area[i + 12]));
        checksum += load_d(&area[i]) ^ load_d(&area[i + 8]);
    }
    return (int)(checksum ^ (checksum >> 32) ^ results[5]);
}
