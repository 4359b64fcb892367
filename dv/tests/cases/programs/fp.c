// =============================================================================
// fp.c : single and double FP accesses, including raw NaN patterns
// =============================================================================

#include "common.h"

#define ITEMS 96

static float single_x[ITEMS];
static float single_y[ITEMS];
static double double_x[ITEMS];
static double double_y[ITEMS];
static uint8_t raw[256] __attribute__((aligned(64)));

static inline void copy_single(volatile void *dst, const volatile void *src)
{
    float value;
    __asm__ volatile("flw %0, 0(%1)" : "=f"(value) : "r"(src) : "memory");
    __asm__ volatile("fsw %0, 0(%1)" : : "f"(value), "r"(dst) : "memory");
}

static inline void copy_double(volatile void *dst, const volatile void *src)
{
    double value;
    __asm__ volatile("fld %0, 0(%1)" : "=f"(value) : "r"(src) : "memory");
    __asm__ volatile("fsd %0, 0(%1)" : : "f"(value), "r"(dst) : "memory");
}

int main(void)
{
    uint64_t state = 0xbe5466cf34e90c6cull;
    uint64_t checksum = 0;

    for (int i = 0; i < ITEMS; i++) {
        uint64_t pick = next_random(&state);
        single_x[i] = (float)(int32_t)pick * 0.25f;
        single_y[i] = (float)(int16_t)(pick >> 32);
        double_x[i] = (double)(int64_t)pick * 0.125;
        double_y[i] = (double)(int32_t)(pick >> 24);
    }

    for (int i = 0; i < ITEMS; i++) {
        single_y[i] = 1.5f * single_x[i] + single_y[i];
        double_y[i] = -0.75 * double_x[i] + double_y[i];
    }

    // Raw bit patterns (signalling and quiet NaNs, infinities, denormals)
    // moved through the FP registers, aligned and misaligned
    for (int i = 0; i < 256; i += 8)
        store_d(&raw[i], next_random(&state));
    store_w(&raw[0], 0x7f800001);
    store_w(&raw[4], 0xffc00000);
    store_w(&raw[8], 0x00000001);
    store_d(&raw[16], 0x7ff0000000000001ull);
    for (int i = 0; i < 96; i += 4)
        copy_single(&raw[128 + i], &raw[i]);
    for (int i = 1; i < 64; i += 9)
        copy_single(&raw[224 + (i & 15)], &raw[i]);
    for (int i = 0; i < 64; i += 8)
        copy_double(&raw[160 + i], &raw[i]);
    copy_double(&raw[3], &raw[197]);

    for (int i = 0; i < ITEMS; i++) {
        union {
            float f;
            uint32_t u;
        } single = {single_y[i]};
        union {
            double d;
            uint64_t u;
        } twice = {double_y[i]};
        checksum = checksum * 3 + single.u + twice.u;
    }
    for (int i = 0; i < 256; i += 8)
        checksum ^= load_d(&raw[i]) << (i & 31);
    return (int)(checksum ^ (checksum >> 32));
}
