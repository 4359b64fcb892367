// =============================================================================
// memset.c : fills of unaligned lengths and start addresses
// =============================================================================

#include "common.h"

#define BUFFER_BYTES 768
#define CASES        40

static uint8_t buffer[BUFFER_BYTES + 16] __attribute__((aligned(64)));

static void fill(uint8_t *dst, uint8_t value, size_t length)
{
    uint64_t pattern = value * 0x0101010101010101ull;

    while (length != 0 && ((uintptr_t)dst & 7) != 0) {
        *dst++ = value;
        length--;
    }
    for (; length >= 8; length -= 8, dst += 8)
        *(uint64_t *)dst = pattern;
    if (length >= 4) {
        *(uint32_t *)dst = (uint32_t)pattern;
        dst += 4;
        length -= 4;
    }
    if (length >= 2) {
        *(uint16_t *)dst = (uint16_t)pattern;
        dst += 2;
        length -= 2;
    }
    if (length != 0)
        *dst = value;
}

int main(void)
{
    uint64_t state = 0x13198a2e03707344ull;
    uint64_t checksum = 0;

    for (int test = 0; test < CASES; test++) {
        uint64_t pick = next_random(&state);
        size_t start = 1 + (pick & 255);
        size_t length = (pick >> 8) % 301;
        uint8_t value = (uint8_t)(pick >> 24);

        fill(&buffer[start], value, length);

        // Edges and a sparse sample of the body
        checksum = checksum * 33 + load_bu(&buffer[start - 1]);
        checksum = checksum * 33 + load_bu(&buffer[start + length]);
        for (size_t i = 0; i < length; i += 7)
            checksum = checksum * 33 + load_b(&buffer[start + i]);
        if (length >= 16)
            checksum += load_d(&buffer[(start + 8) & ~(size_t)7]);
    }
    return (int)(checksum ^ (checksum >> 32));
}
