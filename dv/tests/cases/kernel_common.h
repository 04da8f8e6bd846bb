#include <stddef.h>
#include <stdint.h>

volatile uint64_t kernel_result;

// xorshift64, never seeded with zero
static inline uint64_t random_next(uint64_t *state)
{
    uint64_t x = *state;

    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    *state = x;
    return x;
}

// uniform in [0, bound) by multiply and shift, to avoid a divide
static inline uint32_t random_below(uint64_t *state, uint32_t bound)
{
    return (uint32_t)(((random_next(state) >> 32) * bound) >> 32);
}
