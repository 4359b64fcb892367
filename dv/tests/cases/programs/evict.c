// =============================================================================
// evict.c : passes over 96 KiB that evict dirty lines
// =============================================================================

#include "common.h"

#define LINES       1536
#define LINE_WORDS  8

static uint64_t area[LINES][LINE_WORDS] __attribute__((aligned(64)));

int main(void)
{
    uint64_t state = 0xc0ac29b7c97c50ddull;
    uint64_t checksum = 0;

    for (int line = 0; line < LINES; line++)
        area[line][line & 7] = next_random(&state);

    // Lines 32 KiB apart meet in one set
    for (int step = 0; step < LINES; step++) {
        int line = (step * 512 + step / 3) % LINES;
        area[line][(line + 1) & 7] = area[line][line & 7] + (uint64_t)step;
    }

    for (int line = LINES - 1; line >= 0; line -= 3)
        checksum = checksum * 9 + area[line][(line + 1) & 7] + area[line][line & 7];
    return (int)(checksum ^ (checksum >> 32));
}
