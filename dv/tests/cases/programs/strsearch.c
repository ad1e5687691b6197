/* Naive and Knuth-Morris-Pratt string search over generated text */
#include "workload.h"

#define TEXT_LENGTH 1600
#define PATTERNS 5
#define PATTERN_MAX 8

static char text[TEXT_LENGTH];

static const char patterns[PATTERNS][PATTERN_MAX] = {"abca", "dd", "abcab", "cacbd", "aaab"};

static int length_of(const char *string)
{
    int length = 0;
    while (string[length])
        length++;
    return length;
}

static int search_naive(const char *pattern, int length)
{
    int matches = 0;

    for (int start = 0; start + length <= TEXT_LENGTH; start++) {
        int i = 0;
        while (i < length && text[start + i] == pattern[i])
            i++;
        matches += i == length;
    }
    return matches;
}

static int search_kmp(const char *pattern, int length)
{
    int failure[PATTERN_MAX];
    int matches = 0;
    int matched = 0;

    failure[0] = 0;
    for (int i = 1, k = 0; i < length; i++) {
        while (k > 0 && pattern[i] != pattern[k])
            k = failure[k - 1];
        if (pattern[i] == pattern[k])
            k++;
        failure[i] = k;
    }

    for (int i = 0; i < TEXT_LENGTH; i++) {
        while (matched > 0 && text[i] != pattern[matched])
            matched = failure[matched - 1];
        if (text[i] == pattern[matched])
            matched++;
        if (matched == length) {
            matches++;
            matched = failure[matched - 1];
        }
    }
    return matches;
}

int main(void)
{
    uint32_t seed = 0x7e57da7au;
    int total = 0;

    /* Skewed alphabet so partial matches are common */
    for (int i = 0; i < TEXT_LENGTH; i++) {
        uint32_t random = next_random(&seed) & 7;
        text[i] = random < 3 ? 'a' : random < 5 ? 'b' : random < 7 ? 'c' : 'd';
    }

    for (int p = 0; p < PATTERNS; p++) {
        int length = length_of(patterns[p]);
        int naive = search_naive(patterns[p], length);
        if (naive != search_kmp(patterns[p], length))
            return 1;
        total += naive;
    }
    return total == 0;
}
