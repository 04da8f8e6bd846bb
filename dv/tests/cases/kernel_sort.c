#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 5000
#endif

#define SEED             0xA0761D6478BD642FULL
#define INSERTION_CUTOFF 16

static uint32_t keys[INPUT_SIZE];

static void insertion_sort(uint32_t *base, int count)
{
    int i, j;

    for (i = 1; i < count; i++) {
        uint32_t key = base[i];

        for (j = i; j > 0 && base[j - 1] > key; j--)
            base[j] = base[j - 1];
        base[j] = key;
    }
}

static void swap(uint32_t *x, uint32_t *y)
{
    uint32_t t = *x;

    *x = *y;
    *y = t;
}

// quicksort with median of three, recursing into the smaller side
static void quick_sort(uint32_t *base, int count)
{
    while (count > INSERTION_CUTOFF) {
        int middle = count / 2;
        int last = count - 1;
        uint32_t pivot;
        int i, j;

        if (base[middle] < base[0])
            swap(&base[middle], &base[0]);
        if (base[last] < base[0])
            swap(&base[last], &base[0]);
        if (base[last] < base[middle])
            swap(&base[last], &base[middle]);
        pivot = base[middle];

        i = 0;
        j = last;
        for (;;) {
            while (base[i] < pivot)
                i++;
            while (base[j] > pivot)
                j--;
            if (i >= j)
                break;
            swap(&base[i], &base[j]);
            i++;
            j--;
        }

        if (j + 1 < count - j - 1) {
            quick_sort(base, j + 1);
            base += j + 1;
            count -= j + 1;
        } else {
            quick_sort(base + j + 1, count - j - 1);
            count = j + 1;
        }
    }
    insertion_sort(base, count);
}

int main(void)
{
    uint64_t state = SEED;
    uint64_t sum = 0;
    uint64_t sorted_sum = 0;
    int i;

    for (i = 0; i < INPUT_SIZE; i++) {
        keys[i] = (uint32_t)(random_next(&state) >> 32);
        sum += keys[i];
    }

    quick_sort(keys, INPUT_SIZE);

    for (i = 0; i < INPUT_SIZE; i++) {
        if (i && keys[i - 1] > keys[i])
            return 1;
        sorted_sum += keys[i];
    }
    kernel_result = sorted_sum;
    return sum != sorted_sum;
}
