/* LZ77-style compression of generated text, checked by decompression */
#include "workload.h"

#define TEXT_LENGTH 2400
#define WORDS 12
#define HASH_BITS 9
#define MIN_MATCH 3
#define MAX_MATCH 34
#define WINDOW 1024
#define CHAIN 8

static const char *const words[WORDS] = {
    "the", "branch", "is", "taken", "not", "a", "loop", "exit",
    "history", "table", "predicts", "of",
};

static uint8_t text[TEXT_LENGTH];
static uint8_t packed[2 * TEXT_LENGTH];
static uint8_t unpacked[TEXT_LENGTH];
static int16_t head[1 << HASH_BITS];
static int16_t previous[WINDOW];

static unsigned hash3(const uint8_t *at)
{
    return ((at[0] << 6) ^ (at[1] << 3) ^ at[2]) & ((1 << HASH_BITS) - 1);
}

static int generate(uint32_t *seed)
{
    int length = 0;
    for (;;) {
        const char *word = words[next_random(seed) % WORDS];
        int size = 0;
        while (word[size])
            size++;
        if (length + size + 1 > TEXT_LENGTH)
            return length;
        for (int i = 0; i < size; i++)
            text[length++] = (uint8_t)word[i];
        text[length++] = (next_random(seed) & 15) == 0 ? '.' : ' ';
    }
}

/* Tokens: a byte below 0x80 is a literal, otherwise length - MIN_MATCH
   in the low bits and a two-byte distance after it */
static int compress(int length)
{
    int out = 0;
    int at = 0;

    for (int i = 0; i < (1 << HASH_BITS); i++)
        head[i] = -1;

    while (at < length) {
        int best = 0;
        int distance = 0;

        if (at + MIN_MATCH <= length) {
            unsigned hash = hash3(&text[at]);
            int candidate = head[hash];
            int limit = length - at < MAX_MATCH ? length - at : MAX_MATCH;
            head[hash] = (int16_t)at;
            previous[at & (WINDOW - 1)] = (int16_t)candidate;

            /* Longest match along the chain, the nearest one on a tie */
            for (int step = 0; step < CHAIN && candidate >= 0 && at - candidate < WINDOW; step++) {
                int match = 0;
                while (match < limit && text[candidate + match] == text[at + match])
                    match++;
                if (match > best) {
                    best = match;
                    distance = at - candidate;
                }
                candidate = previous[candidate & (WINDOW - 1)];
            }
        }

        if (best >= MIN_MATCH) {
            packed[out++] = (uint8_t)(0x80 | (best - MIN_MATCH));
            packed[out++] = (uint8_t)(distance & 0xff);
            packed[out++] = (uint8_t)(distance >> 8);
            at += best;
        } else {
            packed[out++] = text[at++];
        }
    }
    return out;
}

static int decompress(int size)
{
    int out = 0;
    int in = 0;
    while (in < size) {
        uint8_t token = packed[in++];
        if (token < 0x80) {
            unpacked[out++] = token;
        } else {
            int count = (token & 0x7f) + MIN_MATCH;
            int distance = packed[in] | (packed[in + 1] << 8);
            in += 2;
            while (count--) {
                unpacked[out] = unpacked[out - distance];
                out++;
            }
        }
    }
    return out;
}

int main(void)
{
    uint32_t seed = 0x1e7fe57u;
    int length = generate(&seed);
    int size = compress(length);

    if (size >= length || decompress(size) != length)
        return 1;
    for (int i = 0; i < length; i++)
        if (unpacked[i] != text[i])
            return 2;
    return 0;
}
