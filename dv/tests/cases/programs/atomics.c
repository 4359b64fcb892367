// =============================================================================
// atomics.c : AMOs of both widths, LR/SC loops and fences
// =============================================================================

#include "common.h"

#define SLOTS 16
#define ROUNDS 2
#define PASSES 3

static uint64_t doubles[SLOTS] __attribute__((aligned(64)));
static uint32_t words[SLOTS] __attribute__((aligned(64)));
static uint64_t shared[SLOTS] __attribute__((aligned(64)));
static uint32_t lock __attribute__((aligned(64)));
static uint64_t counter __attribute__((aligned(64)));
static uint64_t flag __attribute__((aligned(64)));

#define AMO(insn, type, address, operand)                                     \
    ({                                                                        \
        type old;                                                             \
        __asm__ volatile(insn " %0, %2, (%1)" : "=r"(old)                      \
                         : "r"(address), "r"(operand) : "memory");            \
        old;                                                                  \
    })

#define FENCE(sets) __asm__ volatile("fence " sets ::: "memory")

// ============================================================================
// LR/SC loops
// ============================================================================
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

static uint64_t increment_lrsc(volatile uint64_t *address)
{
    uint64_t old;
    uint64_t failed;

    __asm__ volatile("1: lr.d.aqrl %0, (%2)\n"
                     "   addi %1, %0, 1\n"
                     "   sc.d.aqrl %1, %1, (%2)\n"
                     "   bnez %1, 1b"
                     : "=&r"(old), "=&r"(failed)
                     : "r"(address)
                     : "memory");
    return old;
}

// Test-and-set lock taken with LR/SC and released by a store after a fence
static void lock_acquire(volatile uint32_t *address)
{
    uint32_t seen;
    uint32_t failed;

    __asm__ volatile("1: lr.w.aq %0, (%2)\n"
                     "   bnez %0, 1b\n"
                     "   li   %1, 1\n"
                     "   sc.w %1, %1, (%2)\n"
                     "   bnez %1, 1b"
                     : "=&r"(seen), "=&r"(failed)
                     : "r"(address)
                     : "memory");
}

static void lock_release(volatile uint32_t *address)
{
    FENCE("rw, w");
    store_w((volatile void *)address, 0);
}

// The same lock taken with amoswap.w.aq and released with amoswap.w.rl
static void swap_acquire(volatile uint32_t *address)
{
    while (AMO("amoswap.w.aq", uint32_t, address, 1u) != 0)
        ;
}

static void swap_release(volatile uint32_t *address)
{
    (void)AMO("amoswap.w.rl", uint32_t, address, 0u);
}

// ============================================================================
// Every AMO at both widths
// ============================================================================
static uint64_t all_amos(int i, uint64_t operand)
{
    uint64_t sum = 0;
    volatile uint64_t *d = &doubles[i];
    volatile uint32_t *w = &words[(i + 5) % SLOTS];

    sum += AMO("amoswap.d", uint64_t, d, operand);
    sum += AMO("amoswap.w", uint32_t, w, (uint32_t)operand);
    sum += AMO("amoadd.d.aq", uint64_t, d, operand);
    sum += AMO("amoadd.w", uint32_t, w, (uint32_t)(operand >> 17));
    sum += AMO("amoxor.d", uint64_t, d, operand << 3);
    sum += AMO("amoxor.w.rl", uint32_t, w, (uint32_t)(operand >> 5));
    sum += AMO("amoand.d.rl", uint64_t, d, ~operand);
    sum += AMO("amoand.w.aq", uint32_t, w, ~(uint32_t)operand);
    sum += AMO("amoor.d.aqrl", uint64_t, d, operand >> 9);
    sum += AMO("amoor.w", uint32_t, w, (uint32_t)(operand >> 40));
    sum += AMO("amomin.d", uint64_t, d, operand ^ 0x8000000000000000ull);
    sum += AMO("amomin.w.aqrl", uint32_t, w, (uint32_t)(operand >> 7));
    sum += AMO("amomax.d.aq", uint64_t, d, operand >> 1);
    sum += AMO("amomax.w", uint32_t, w, (uint32_t)(operand >> 23) | 0x80000000u);
    sum += AMO("amominu.d", uint64_t, d, operand >> 2);
    sum += AMO("amominu.w.rl", uint32_t, w, (uint32_t)operand);
    sum += AMO("amomaxu.d.rl", uint64_t, d, operand >> 4);
    sum += AMO("amomaxu.w.aq", uint32_t, w, (uint32_t)(operand >> 31));
    return sum;
}

int main(void)
{
    uint64_t state = 0x9216d5d98979fb1bull;
    uint64_t checksum = 0;
    uint64_t failure;
    uint64_t value;

    for (int i = 0; i < SLOTS; i++) {
        doubles[i] = next_random(&state);
        words[i] = (uint32_t)next_random(&state);
        shared[i] = 0;
    }
    FENCE("w, rw");

    for (int round = 0; round < ROUNDS; round++) {
        for (int pass = 0; pass < PASSES; pass++) {
            int i = (round * 7 + pass * 5) % SLOTS;
            uint64_t operand = next_random(&state);

            checksum += all_amos(i, operand);
            checksum += add_lrsc(&doubles[(i + 3) % SLOTS], operand);
            checksum += max_lrsc(&words[i], (uint32_t)operand);
            checksum += increment_lrsc(&counter);

            // Critical sections with plain accesses under both locks
            lock_acquire(&lock);
            shared[i] += operand;
            shared[(i + 1) % SLOTS] ^= shared[i] >> 3;
            lock_release(&lock);
            swap_acquire(&lock);
            shared[(i + 7) % SLOTS] += load_wu(&words[i]);
            swap_release(&lock);

            checksum += doubles[(i + 6) % SLOTS] + words[(i + 11) % SLOTS];
        }

        // Message passing on one hart, with each fence kind between the halves
        store_d(&shared[round], checksum);
        FENCE("w, w");
        store_d(&flag, round + 1);
        FENCE("r, r");
        checksum += load_d(&flag) + load_d(&shared[round]);
        FENCE("rw, rw");
        __asm__ volatile("fence.tso" ::: "memory");
        FENCE("r, rw");
        FENCE("iorw, iorw");
        __asm__ volatile("fence.i" ::: "memory");
    }

    // An SC without a reservation, an SC to another word than the LR's and a
    // second SC after one LR must all fail and leave memory alone
    __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(failure) : "r"(&doubles[0]), "r"(state) : "memory");
    checksum += failure;
    __asm__ volatile("lr.d %0, (%1)" : "=r"(value) : "r"(&doubles[1]) : "memory");
    __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(failure) : "r"(&doubles[2]), "r"(state) : "memory");
    checksum += value + failure;
    __asm__ volatile("lr.w %0, (%1)" : "=r"(value) : "r"(&words[3]) : "memory");
    __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(failure) : "r"(&words[3]), "r"(state) : "memory");
    checksum += value + failure;
    __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(failure) : "r"(&words[3]), "r"(state >> 8) : "memory");
    checksum += failure;

    for (int i = 0; i < SLOTS; i++)
        checksum ^= shared[i] + counter;
    return (int)(checksum ^ (checksum >> 32));
}
