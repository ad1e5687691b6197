/* Bitwise CRC-32 over a generated buffer */
#include "workload.h"

#define LENGTH 1536

static uint8_t buffer[LENGTH];

static uint32_t crc32(const uint8_t *data, int length)
{
    uint32_t crc = 0xffffffffu;

    for (int i = 0; i < length; i++) {
        crc ^= data[i];
        for (int bit = 0; bit < 8; bit++) {
            if (crc & 1)
                crc = (crc >> 1) ^ 0xedb88320u;
            else
                crc >>= 1;
        }
    }
    return ~crc;
}

int main(void)
{
    static const uint8_t check[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
    uint32_t seed = 0xc0ffee01u;
    uint32_t crc;

    if (crc32(check, 9) != 0xcbf43926u)
        return 1;

    for (int i = 0; i < LENGTH; i++)
        buffer[i] = (uint8_t)next_random(&seed);
    crc = crc32(buffer, LENGTH);

    /* Appending the CRC little-endian must leave the fixed residue */
    uint8_t tail[4] = {(uint8_t)crc, (uint8_t)(crc >> 8), (uint8_t)(crc >> 16), (uint8_t)(crc >> 24)};
    uint32_t state = 0xffffffffu;
    for (int i = 0; i < LENGTH + 4; i++) {
        state ^= i < LENGTH ? buffer[i] : tail[i - LENGTH];
        for (int bit = 0; bit < 8; bit++)
            state = (state >> 1) ^ (0xedb88320u & -(state & 1));
    }
    return state != 0xdebb20e3u;
}
