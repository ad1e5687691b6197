/* Edit distance between generated strings and mutated copies of them */
#include "workload.h"

#define PAIRS 5
#define LENGTH_MAX 40
#define EDITS_MAX 10

static char first[LENGTH_MAX + 1];
static char second[LENGTH_MAX + EDITS_MAX + 1];
static int row[LENGTH_MAX + EDITS_MAX + 1];

static int distance(const char *a, int a_length, const char *b, int b_length, int step)
{
    for (int j = 0; j <= b_length; j++)
        row[j] = j;

    for (int i = 1; i <= a_length; i++) {
        int diagonal = row[0];
        char letter = a[step > 0 ? i - 1 : a_length - i];
        row[0] = i;
        for (int j = 1; j <= b_length; j++) {
            int best = diagonal + (letter != b[step > 0 ? j - 1 : b_length - j]);
            if (row[j] + 1 < best)
                best = row[j] + 1;
            if (row[j - 1] + 1 < best)
                best = row[j - 1] + 1;
            diagonal = row[j];
            row[j] = best;
        }
    }
    return row[b_length];
}

int main(void)
{
    uint32_t seed = 0xed17d157u;

    for (int pair = 0; pair < PAIRS; pair++) {
        int length = 20 + (int)(next_random(&seed) % (LENGTH_MAX - 19));
        int edits = 1 + (int)(next_random(&seed) % EDITS_MAX);
        int size = 0;

        for (int i = 0; i < length; i++)
            first[i] = (char)('a' + (next_random(&seed) & 3));

        /* Copy with substitutions, insertions and deletions */
        int made = 0;
        for (int i = 0; i < length; i++) {
            uint32_t choice = next_random(&seed) % 64;
            if (made < edits && choice == 0) {
                made++;
            } else if (made < edits && choice == 1) {
                second[size++] = (char)('a' + (next_random(&seed) & 3));
                second[size++] = first[i];
                made++;
            } else if (made < edits && choice == 2) {
                second[size++] = (char)('a' + ((first[i] - 'a' + 1) & 3));
                made++;
            } else {
                second[size++] = first[i];
            }
        }

        /* Forward and reversed strings must agree, within the edits made */
        int forward = distance(first, length, second, size, 1);
        int backward = distance(first, length, second, size, -1);
        if (forward != backward || forward > made)
            return 1;
        if (distance(second, size, first, length, 1) != forward)
            return 2;
    }
    return 0;
}
