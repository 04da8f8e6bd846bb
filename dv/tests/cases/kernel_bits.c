#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 1200
#endif

#define SEED 0x8CB92BA72F3D8DD7ULL

static uint64_t words[INPUT_SIZE];
static uint8_t nibble_count[16] = { 0, 1, 1, 2, 1, 2, 2, 3, 1, 2, 2, 3, 2, 3, 3, 4 };

// POPULATION COUNT, THREE WAYS
static int popcount_parallel(uint64_t x)
{
    x = x - ((x >> 1) & 0x5555555555555555ULL);
    x = (x & 0x3333333333333333ULL) + ((x >> 2) & 0x3333333333333333ULL);
    x = (x + (x >> 4)) & 0x0F0F0F0F0F0F0F0FULL;
    return (int)((x * 0x0101010101010101ULL) >> 56);
}

static int popcount_sparse(uint64_t x)
{
    int count = 0;

    while (x) {
        x &= x - 1;
        count++;
    }
    return count;
}

static int popcount_table(uint64_t x)
{
    int count = 0;

    for (; x; x >>= 4)
        count += nibble_count[x & 15];
    return count;
}

// SCANS AND PERMUTATIONS
static int trailing_zeros(uint64_t x)
{
    int n = 0;

    if (!x)
        return 64;
    if (!(x & 0xFFFFFFFFULL)) {
        n += 32;
        x >>= 32;
    }
    if (!(x & 0xFFFF)) {
        n += 16;
        x >>= 16;
    }
    if (!(x & 0xFF)) {
        n += 8;
        x >>= 8;
    }
    if (!(x & 0xF)) {
        n += 4;
        x >>= 4;
    }
    if (!(x & 0x3)) {
        n += 2;
        x >>= 2;
    }
    return n + !(x & 1);
}

static int leading_zeros(uint64_t x)
{
    int n = 0;

    if (!x)
        return 64;
    while (!(x & 0x8000000000000000ULL)) {
        x <<= 1;
        n++;
    }
    return n;
}

static uint64_t reverse_bits(uint64_t x)
{
    x = ((x >> 1) & 0x5555555555555555ULL) | ((x & 0x5555555555555555ULL) << 1);
    x = ((x >> 2) & 0x3333333333333333ULL) | ((x & 0x3333333333333333ULL) << 2);
    x = ((x >> 4) & 0x0F0F0F0F0F0F0F0FULL) | ((x & 0x0F0F0F0F0F0F0F0FULL) << 4);
    x = ((x >> 8) & 0x00FF00FF00FF00FFULL) | ((x & 0x00FF00FF00FF00FFULL) << 8);
    x = ((x >> 16) & 0x0000FFFF0000FFFFULL) | ((x & 0x0000FFFF0000FFFFULL) << 16);
    return (x >> 32) | (x << 32);
}

static uint64_t next_power_of_two(uint64_t x)
{
    x--;
    x |= x >> 1;
    x |= x >> 2;
    x |= x >> 4;
    x |= x >> 8;
    x |= x >> 16;
    x |= x >> 32;
    return x + 1;
}

static int parity(uint64_t x)
{
    x ^= x >> 32;
    x ^= x >> 16;
    x ^= x >> 8;
    x ^= x >> 4;
    return (0x6996 >> (x & 15)) & 1;
}

static uint64_t gray_decode(uint64_t g)
{
    uint64_t x = g;

    while (g >>= 1)
        x ^= g;
    return x;
}

int main(void)
{
    uint64_t state = SEED;
    uint64_t check = 0;
    int mismatches = 0;
    int i;

    // words of mixed density, as masks and bitmaps carry
    for (i = 0; i < INPUT_SIZE; i++) {
        uint64_t x = random_next(&state);

        switch (random_below(&state, 4)) {
        case 0:
            x &= random_next(&state);
            break;
        case 1:
            x |= random_next(&state);
            break;
        case 2:
            x >>= random_below(&state, 64);
            break;
        default:
            break;
        }
        words[i] = x;
    }

    for (i = 0; i < INPUT_SIZE; i++) {
        uint64_t x = words[i];
        int count = popcount_parallel(x);

        mismatches += count != popcount_sparse(x);
        mismatches += count != popcount_table(x);
        mismatches += reverse_bits(reverse_bits(x)) != x;
        mismatches += trailing_zeros(x) != leading_zeros(reverse_bits(x));
        mismatches += gray_decode(x ^ (x >> 1)) != x;
        mismatches += parity(x) != (count & 1);
        check = check * 31 + count + (trailing_zeros(x) << 8) + (leading_zeros(x) << 16);
        check ^= next_power_of_two(x >> 8);
    }

    kernel_result = check;
    return mismatches != 0;
}
