// =============================================================================
// misaligned.c : accesses across 8-byte, line and page boundaries
// =============================================================================

#include "common.h"

static uint8_t page[3 * 4096] __attribute__((aligned(4096)));

// Start offsets around an 8-byte boundary, a line boundary and a page boundary
static const uint16_t corners[] = {0x0f8, 0x03c, 0x7f8, 0x1ff8};

int main(void)
{
    uint64_t state = 0x3f84d5b5b5470917ull;
    uint64_t checksum = 0;

    for (unsigned c = 0; c < sizeof(corners) / sizeof(corners[0]); c++) {
        uint8_t *base = &page[corners[c]];

        for (int offset = 0; offset < 16; offset++)
            store_d(base + offset - (offset & 7), next_random(&state));

        for (int offset = 1; offset < 8; offset++) {
            uint8_t *address = base + offset;
            store_d(address, next_random(&state));
            checksum = checksum * 5 + load_d(address);
            checksum = checksum * 5 + (uint64_t)load_w(address + 2);
            checksum = checksum * 5 + load_wu(address + 3);
            checksum = checksum * 5 + (uint64_t)load_h(address + 6);
            checksum = checksum * 5 + load_hu(address + 1);

            // Overlapping partial stores, then loads that need several of them
            store_w(address + 1, next_random(&state));
            store_h(address + 3, next_random(&state));
            store_b(address + 6, next_random(&state));
            checksum = checksum * 5 + load_d(address);
            checksum = checksum * 5 + load_d(address + 2);
            checksum = checksum * 5 + (uint64_t)load_w(address + 4);
        }
    }
    return (int)(checksum ^ (checksum >> 32));
}
