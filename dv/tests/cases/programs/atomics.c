// =============================================================================
// atomics.c : AMOs of both widths and LR/SC loops
// =============================================================================

#include "common.h"

#define SLOTS 16

static uint64_t doubles[SLOTS] __attribute__((aligned(64)));
static uint32_t words[SLOTS] __attribute__((aligned(64)));

#define AMO(insn, type, address, operand)                                     \
    ({                                                                        \
        type old;                                                             \
        __asm__ volatile(insn " %0, %2, (%1)" : "=r"(old)                      \
                         : "r"(address), "r"(operand) : "memory");            \
        old;                                                                  \
    })

static uint64_t add_lrsc(volatile uint64_t *address, uint64_t operand)
{
    uint64_t old;
    uint64_t failed;

    __asm__ volatile("1: lr.d %0, (%2)\n"
                     "   add  %1, %0, %3\n"
                     "   sc.d %1, %1, (%2)\n"
                     "   bnez %1, 1b"
                     : "=&r"(old), "=&r"(failed)
                     : "r"(address), "r"(operand)
                     : "memory");
    return old;
}

static uint32_t max_lrsc(volatile uint32_t *address, uint32_t operand)
{
    uint32_t old;
    uint32_t failed;

    __asm__ volatile("1: lr.w.aq %0, (%2)\n"
                     "   mv   %1, %0\n"
                     "   bgeu %0, %3, 2f\n"
                     "   mv   %1, %3\n"
                     "2: sc.w.rl %1, %1, (%2)\n"
                     "   bnez %1, 1b"
                     : "=&r"(old), "=&r"(failed)
                     : "r"(address), "r"(operand)
                     : "memory");
    return old;
}

int main(void)
{
    uint64_t state = 0x9216d5d98979fb1bull;
    uint64_t checksum = 0;
    uint64_t failure;

    for (int i = 0; i < SLOTS; i++) {
        doubles[i] = next_random(&state);
        words[i] = (uint32_t)next_random(&state);
    }

    for (int round = 0; round < 6; round++) {
        for (int i = 0; i < SLOTS; i++) {
            uint64_t operand = next_random(&state);
            checksum += AMO("amoadd.d", uint64_t, &doubles[i], operand);
            checksum += AMO("amoxor.w", uint32_t, &words[i], operand);
            checksum += AMO("amomax.d", uint64_t, &doubles[(i + 3) % SLOTS], operand);
            checksum += AMO("amominu.w", uint32_t, &words[(i + 5) % SLOTS], operand);
            checksum += AMO("amoswap.w.aqrl", uint32_t, &words[(i + 7) % SLOTS], operand);
            checksum += AMO("amoor.d.aq", uint64_t, &doubles[(i + 9) % SLOTS], operand);
            checksum += AMO("amoand.d.rl", uint64_t, &doubles[(i + 1) % SLOTS], ~operand);
            checksum += AMO("amomin.w", uint32_t, &words[(i + 2) % SLOTS], operand);
            checksum += AMO("amomaxu.d", uint64_t, &doubles[(i + 4) % SLOTS], operand >> 3);
            checksum += add_lrsc(&doubles[i], operand);
            checksum += max_lrsc(&words[i], (uint32_t)operand);
            checksum += doubles[(i + 6) % SLOTS] + words[(i + 11) % SLOTS];
        }
    }

    // An SC without a reservation must fail and leave memory alone
    __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(failure) : "r"(&doubles[0]), "r"(state) : "memory");
    return (int)(checksum ^ (checksum >> 32) ^ failure);
}
