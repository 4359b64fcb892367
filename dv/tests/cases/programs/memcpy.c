// =============================================================================
// memcpy.c : copies of unaligned lengths between unaligned buffers
// =============================================================================

#include "common.h"

#define BUFFER_BYTES 1024
#define CASES        28

static uint8_t source[BUFFER_BYTES] __attribute__((aligned(64)));
static uint8_t target[BUFFER_BYTES + 64] __attribute__((aligned(64)));

// Byte head, then 8-byte stores. A source that is not aligned with the target
// is read with aligned 8-byte loads and shifted together.
static void copy(uint8_t *dst, const uint8_t *src, size_t length)
{
    while (length != 0 && ((uintptr_t)dst & 7) != 0) {
        *dst++ = *src++;
        length--;
    }

    unsigned shift = ((uintptr_t)src & 7) * 8;
    if (shift == 0) {
        for (; length >= 8; length -= 8, dst += 8, src += 8)
            *(uint64_t *)dst = *(const uint64_t *)src;
    } else if (length >= 16) {
        const uint64_t *word = (const uint64_t *)((uintptr_t)src & ~(uintptr_t)7);
        uint64_t low = *word++;
        for (; length >= 16; length -= 8, dst += 8, src += 8) {
            uint64_t high = *word++;
            *(uint64_t *)dst = (low >> shift) | (high << (64 - shift));
            low = high;
        }
    }

    while (length != 0) {
        *dst++ = *src++;
        length--;
    }
}

int main(void)
{
    uint64_t state = 0x243f6a8885a308d3ull;
    uint64_t checksum = 0;

    for (size_t i = 0; i < BUFFER_BYTES; i += 8)
        *(uint64_t *)&source[i] = next_random(&state);

    for (int test = 0; test < CASES; test++) {
        uint64_t pick = next_random(&state);
        size_t src_offset = pick & 63;
        size_t dst_offset = (pick >> 8) & 63;
        size_t length = 1 + ((pick >> 16) % 191);

        copy(&target[dst_offset], &source[src_offset], length);

        for (size_t i = 0; i < length; i += 1 + (i & 3))
            checksum = checksum * 31 + (target[dst_offset + i] ^ source[src_offset + i]);
        checksum += target[dst_offset + length];
    }
    return (int)(checksum ^ (checksum >> 32));
}
