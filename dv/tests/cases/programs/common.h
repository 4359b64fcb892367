// =============================================================================
// common.h : helpers shared by the trace programs
// =============================================================================

#ifndef COMMON_H
#define COMMON_H

#include <stddef.h>
#include <stdint.h>

static inline uint64_t next_random(uint64_t *state)
{
    uint64_t x = *state;

    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    *state = x;
    return x * 0x2545f4914f6cdd1dull;
}

// Each helper is one instruction, so the compiler can neither merge nor widen it
#define LOAD_HELPER(name, insn, type)                                         \
    static inline type name(const volatile void *address)                    \
    {                                                                         \
        type value;                                                           \
        __asm__ volatile(insn " %0, 0(%1)" : "=r"(value) : "r"(address)       \
                         : "memory");                                         \
        return value;                                                         \
    }

#define STORE_HELPER(name, insn)                                              \
    static inline void name(volatile void *address, uint64_t value)          \
    {                                                                         \
        __asm__ volatile(insn " %0, 0(%1)" : : "r"(value), "r"(address)       \
                         : "memory");                                         \
    }

LOAD_HELPER(load_b, "lb", int64_t)
LOAD_HELPER(load_bu, "lbu", uint64_t)
LOAD_HELPER(load_h, "lh", int64_t)
LOAD_HELPER(load_hu, "lhu", uint64_t)
LOAD_HELPER(load_w, "lw", int64_t)
LOAD_HELPER(load_wu, "lwu", uint64_t)
LOAD_HELPER(load_d, "ld", uint64_t)

STORE_HELPER(store_b, "sb")
STORE_HELPER(store_h, "sh")
STORE_HELPER(store_w, "sw")
STORE_HELPER(store_d, "sd")

#endif
