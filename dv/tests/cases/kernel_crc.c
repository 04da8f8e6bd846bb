#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 10240
#endif

#define SEED       0xD1B54A32D192ED03ULL
#define POLYNOMIAL 0xEDB88320u

static uint8_t buffer[INPUT_SIZE];

// reflected CRC-32 of IEEE 802.3, one bit per step
static uint32_t crc32_update(uint32_t crc, const uint8_t *data, size_t length)
{
    size_t i;
    int bit;

    for (i = 0; i < length; i++) {
        crc ^= data[i];
        for (bit = 0; bit < 8; bit++) {
            if (crc & 1)
                crc = (crc >> 1) ^ POLYNOMIAL;
            else
                crc >>= 1;
        }
    }
    return crc;
}

static uint32_t crc32(const uint8_t *data, size_t length)
{
    return ~crc32_update(0xFFFFFFFFu, data, length);
}

int main(void)
{
    static const uint8_t check_input[] = "123456789";
    uint64_t state = SEED;
    uint64_t sum = 0;
    size_t offset = 0;
    size_t i;

    for (i = 0; i < INPUT_SIZE; i++)
        buffer[i] = (uint8_t)random_next(&state);

    // FRAMES OF 64 TO 1518 BYTES
    while (offset < INPUT_SIZE) {
        size_t length = 64 + random_below(&state, 1518 - 64 + 1);

        if (length > INPUT_SIZE - offset)
            length = INPUT_SIZE - offset;
        sum = (sum << 1) ^ crc32(buffer + offset, length);
        offset += length;
    }

    kernel_result = sum;
    return crc32(check_input, 9) != 0xCBF43926u;
}
