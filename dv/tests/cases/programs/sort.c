// =============================================================================
// sort.c : quicksort of doublewords and shell sort of signed halfwords
// =============================================================================

#include "common.h"

#define WORDS  160
#define HALVES 128

static uint64_t words[WORDS];
static int16_t halves[HALVES];

static void quicksort(uint64_t *items, long low, long high)
{
    while (low < high) {
        uint64_t pivot = items[(low + high) / 2];
        long left = low;
        long right = high;

        while (left <= right) {
            while (items[left] < pivot)
                left++;
            while (items[right] > pivot)
                right--;
            if (left <= right) {
                uint64_t swap = items[left];
                items[left++] = items[right];
                items[right--] = swap;
            }
        }

        // Recurse on the smaller side to bound the stack
        if (right - low < high - left) {
            quicksort(items, low, right);
            low = left;
        } else {
            quicksort(items, left, high);
            high = right;
        }
    }
}

static void shell_sort(int16_t *items, int count)
{
    static const int gaps[] = {57, 23, 10, 4, 1};

    for (unsigned g = 0; g < sizeof(gaps) / sizeof(gaps[0]); g++) {
        int gap = gaps[g];
        for (int i = gap; i < count; i++) {
            int16_t value = items[i];
            int j = i;
            for (; j >= gap && items[j - gap] > value; j -= gap)
                items[j] = items[j - gap];
            items[j] = value;
        }
    }
}

int main(void)
{
    uint64_t state = 0xa4093822299f31d0ull;
    uint64_t checksum = 0;
    int disorder = 0;

    for (int i = 0; i < WORDS; i++)
        words[i] = next_random(&state) >> (i & 7);
    for (int i = 0; i < HALVES; i++)
        halves[i] = (int16_t)next_random(&state);

    quicksort(words, 0, WORDS - 1);
    shell_sort(halves, HALVES);

    for (int i = 1; i < WORDS; i++) {
        disorder += words[i - 1] > words[i];
        checksum += words[i] ^ (uint64_t)i;
    }
    for (int i = 1; i < HALVES; i++) {
        disorder += halves[i - 1] > halves[i];
        checksum = checksum * 7 + (uint64_t)(int64_t)halves[i];
    }
    return disorder ? -1 : (int)(checksum ^ (checksum >> 32));
}
